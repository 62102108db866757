// ----------------------------------------------------------------------------
// ovf_rfi.v: RFI excision with block delay buffer
// ----------------------------------------------------------------------------
module ovf_rfi #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    nst_valid,
    nst_ready,
    nst_mark,
    nst_cfg,
    nst_beam,
    nst_chan,
    nst_gap,
    nst_blank,
    nst_epoch,
    nst_x,
    nst_z,
    cfg_rfi_ctrl,
    cfg_rfi_spec,
    cfg_rfi_sk,
    cfg_mask_bank,
    win_wr_valid,
    win_wr_sel,
    win_wr_addr,
    win_wr_data,
    win_wr_bank,
    rfi_valid,
    rfi_ready,
    rfi_mark,
    rfi_cfg,
    rfi_beam,
    rfi_chan,
    rfi_gap,
    rfi_blank,
    rfi_epoch,
    rfi_z,
    rfi_masked,
    rfi_evt_masked,
    rfi_evt_spec_clip
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer WORD_CHANS = 32;
  localparam integer WORD_SEL_W = 5;
  localparam integer MASK_WORDS = N_BEAM * N_CHAN / WORD_CHANS;
  localparam integer MASK_ADDR_W = BEAM_W + CHAN_W - WORD_SEL_W;
  localparam integer FLAG_BANKS = 4;
  localparam integer FLAG_BANK_W = 2;
  localparam integer BLK_W = 4;
  localparam integer ENTRY_W = Z_W + 2;
  localparam integer BUF_SAMPLES = (RFI_BLOCK_MAX + 1) * N_BEAM * N_CHAN;
  localparam integer BUF_PAIRS = BUF_SAMPLES / 2;
  localparam integer PAIR_W = $clog2(BUF_PAIRS);
  localparam integer SAMPLES_W = $clog2(BUF_SAMPLES + 1);
  localparam integer DESC_DEPTH = (RFI_BLOCK_MAX + 2) * (N_BEAM + 1);
  localparam integer DESC_CNT_W = $clog2(DESC_DEPTH + 1);
  // The buffer and flag RAMs take one request stage, with one register copy
  // per group of macros, and one registered level of the read data mux.
  localparam integer RAM_IN_STAGES = 1;
  localparam integer RAM_OUT_STAGES = 1;
  localparam integer READ_LATENCY = 1 + RAM_IN_STAGES + RAM_OUT_STAGES;
  localparam integer OUT_DEPTH = 3 + READ_LATENCY;
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // At the chip size each flag RAM holds 4,096 bits and goes to a macro, which
  // is smaller than a flop array with its read mux and quicker to synthesize.
  localparam integer FLAG_FLOP_BITS = 1024;

  localparam integer CHAN_MAX = N_CHAN - 1;
  localparam integer WORD_MAX = WORD_CHANS - 1;
  localparam integer PAIR_MAX = BUF_PAIRS - 1;
  localparam integer AHEAD_MAX = FLAG_BANKS - 2;
  localparam integer AGE_MAX = 7;

  localparam [CHAN_W-1:0] CHAN_LAST = CHAN_MAX[CHAN_W-1:0];
  localparam [WORD_SEL_W-1:0] WORD_LAST = WORD_MAX[WORD_SEL_W-1:0];
  localparam [PAIR_W-1:0] PAIR_LAST = PAIR_MAX[PAIR_W-1:0];
  localparam [PAIR_W-1:0] PAIR_ONE = 1;
  localparam [SAMPLES_W-1:0] SAMPLES_FULL = BUF_SAMPLES[SAMPLES_W-1:0];
  localparam [SAMPLES_W-1:0] SAMPLES_ONE = 1;
  localparam [DESC_CNT_W-1:0] DESC_FULL = DESC_DEPTH[DESC_CNT_W-1:0];
  localparam [DESC_CNT_W-1:0] DESC_ONE = 1;
  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH[OUT_CNT_W-1:0];
  localparam [BLK_W-1:0] BLK_ONE = 1;
  localparam [BLK_W-1:0] BLK_AHEAD_MAX = AHEAD_MAX[BLK_W-1:0];
  localparam [BLK_W-1:0] BLK_AGE_MAX = AGE_MAX[BLK_W-1:0];

  // buffer entry fields
  localparam integer EN_CLIP = 0;
  localparam integer EN_STATIC = EN_CLIP + 1;
  localparam integer EN_Z = EN_STATIC + 1;

  // descriptor fields, one per spectrum or marker
  localparam integer DS_BLOCK = 0;
  localparam integer DS_SPEC = DS_BLOCK + BLK_W;
  localparam integer DS_EPOCH = DS_SPEC + 1;
  localparam integer DS_BLANK = DS_EPOCH + EPOCH_W;
  localparam integer DS_GAP = DS_BLANK + 1;
  localparam integer DS_BEAM = DS_GAP + 1;
  localparam integer DS_CLOSE = DS_BEAM + BEAM_W;
  localparam integer DS_CFG = DS_CLOSE + 1;
  localparam integer DS_MARK = DS_CFG + 1;
  localparam integer DESC_W = DS_MARK + 1;

  // output entry fields
  localparam integer OE_CLOSE = 0;
  localparam integer OE_SPEC = OE_CLOSE + 1;
  localparam integer OE_MASKED = OE_SPEC + 1;
  localparam integer OE_Z = OE_MASKED + 1;
  localparam integer OE_EPOCH = OE_Z + Z_W;
  localparam integer OE_BLANK = OE_EPOCH + EPOCH_W;
  localparam integer OE_GAP = OE_BLANK + 1;
  localparam integer OE_CHAN = OE_GAP + 1;
  localparam integer OE_BEAM = OE_CHAN + CHAN_W;
  localparam integer OE_CFG = OE_BEAM + BEAM_W;
  localparam integer OE_MARK = OE_CFG + 1;
  localparam integer OUT_W = OE_MARK + 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input nst_valid;
  output nst_ready;
  input nst_mark;
  input nst_cfg;
  input [BEAM_W-1:0] nst_beam;
  input [CHAN_W-1:0] nst_chan;
  input nst_gap;
  input nst_blank;
  input [EPOCH_W-1:0] nst_epoch;
  input [SAMPLE_W-1:0] nst_x;
  input [Z_W-1:0] nst_z;
  input [31:0] cfg_rfi_ctrl;
  input [31:0] cfg_rfi_spec;
  input [31:0] cfg_rfi_sk;
  input cfg_mask_bank;
  input win_wr_valid;
  input [2:0] win_wr_sel;
  input [15:0] win_wr_addr;
  input [31:0] win_wr_data;
  input win_wr_bank;
  output rfi_valid;
  input rfi_ready;
  output rfi_mark;
  output rfi_cfg;
  output [BEAM_W-1:0] rfi_beam;
  output [CHAN_W-1:0] rfi_chan;
  output rfi_gap;
  output rfi_blank;
  output [EPOCH_W-1:0] rfi_epoch;
  output [Z_W-1:0] rfi_z;
  output rfi_masked;
  output rfi_evt_masked;
  output rfi_evt_spec_clip;

  // ==========================================================================
  // Declarations shared across sections
  // ==========================================================================
  wire [ SAMPLES_W-1:0] buf_used;
  reg  [ SAMPLES_W-1:0] buf_in_total;
  reg  [ SAMPLES_W-1:0] buf_out_total;
  reg  [DESC_CNT_W-1:0] desc_used;
  wire [     BLK_W-1:0] blk_in;
  reg  [     BLK_W-1:0] blk_closed;
  reg  [     BLK_W-1:0] blk_retired;
  wire                  desc_pop;
  wire                  out_take;
  wire [     OUT_W-1:0] out_entry;

  // ==========================================================================
  // Input acceptance
  // ==========================================================================
  // Ready depends on registered occupancy only, never on the offered beat.
  // The block check keeps one block of margin because a closing marker in
  // stage 1 has not yet advanced blk_in.
  wire                  nst_take;
  wire                  nst_take_sample;
  wire                  nst_take_desc;
  wire                  mask_wr_conflict;
  wire [     BLK_W-1:0] blk_ahead;

  assign blk_ahead = blk_in - blk_retired;

  // The buffer occupancy is kept as two running totals, so that the late
  // take strobes only enable an increment and never feed an adder.
  assign buf_used  = buf_in_total - buf_out_total;

  // Out-of-reset flag
  wire rfi_live_q;

  ovf_live_flag u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (rfi_live_q)
  );

  assign nst_ready = rfi_live_q
                   & (buf_used < SAMPLES_FULL)
                   & (desc_used < DESC_FULL)
                   & (blk_ahead <= BLK_AHEAD_MAX)
                   & ~mask_wr_conflict;

  assign nst_take = nst_valid & nst_ready;
  assign nst_take_sample = nst_take & ~nst_mark;
  assign nst_take_desc = nst_take & (nst_mark | (nst_chan == CHAN_LAST));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_in_total <= {SAMPLES_W{1'b0}};
      buf_out_total <= {SAMPLES_W{1'b0}};
      desc_used <= {DESC_CNT_W{1'b0}};
    end else begin
      if (nst_take_sample) buf_in_total <= buf_in_total + SAMPLES_ONE;
      if (out_take & ~out_entry[OE_MARK]) buf_out_total <= buf_out_total + SAMPLES_ONE;
      case ({
        nst_take_desc, desc_pop
      })
        2'b10:   desc_used <= desc_used + DESC_ONE;
        2'b01:   desc_used <= desc_used - DESC_ONE;
        default: desc_used <= desc_used;
      endcase
    end
  end

  // ==========================================================================
  // Stages 1 to 7: configuration, masks, clip and flags
  // ==========================================================================
  wire               s7_valid;
  wire               s7_mark;
  wire               s7_cfg;
  wire               s7_close;
  wire [  BLK_W-1:0] s7_block;
  wire [ BEAM_W-1:0] s7_beam;
  wire [ CHAN_W-1:0] s7_chan;
  wire               s7_gap;
  wire               s7_blank;
  wire [EPOCH_W-1:0] s7_epoch;
  wire [    Z_W-1:0] s7_z;
  wire               s7_static;
  wire               s7_clip;
  wire               sk_flag_s7;
  wire               spec_flag_s7;

  ovf_rfi_front #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_front (
      .clk             (clk),
      .rst_n           (rst_n),
      .nst_take        (nst_take),
      .nst_mark        (nst_mark),
      .nst_cfg         (nst_cfg),
      .nst_beam        (nst_beam),
      .nst_chan        (nst_chan),
      .nst_gap         (nst_gap),
      .nst_blank       (nst_blank),
      .nst_epoch       (nst_epoch),
      .nst_x           (nst_x),
      .nst_z           (nst_z),
      .cfg_rfi_ctrl    (cfg_rfi_ctrl),
      .cfg_rfi_spec    (cfg_rfi_spec),
      .cfg_rfi_sk      (cfg_rfi_sk),
      .cfg_mask_bank   (cfg_mask_bank),
      .win_wr_valid    (win_wr_valid),
      .win_wr_sel      (win_wr_sel),
      .win_wr_addr     (win_wr_addr),
      .win_wr_data     (win_wr_data),
      .win_wr_bank     (win_wr_bank),
      .mask_wr_conflict(mask_wr_conflict),
      .blk_in          (blk_in),
      .s7_valid        (s7_valid),
      .s7_mark         (s7_mark),
      .s7_cfg          (s7_cfg),
      .s7_close        (s7_close),
      .s7_block        (s7_block),
      .s7_beam         (s7_beam),
      .s7_chan         (s7_chan),
      .s7_gap          (s7_gap),
      .s7_blank        (s7_blank),
      .s7_epoch        (s7_epoch),
      .s7_z            (s7_z),
      .s7_static       (s7_static),
      .s7_clip         (s7_clip),
      .sk_flag_s7      (sk_flag_s7),
      .spec_flag_s7    (spec_flag_s7)
  );

  // ==========================================================================
  // Stage 7: buffer, flag and descriptor writes
  // ==========================================================================
  wire               s7_sample;
  wire               s7_last;
  wire [ENTRY_W-1:0] s7_entry;

  assign s7_sample = s7_valid & ~s7_mark;
  assign s7_last   = s7_chan == CHAN_LAST;
  assign s7_entry  = {s7_z, s7_static, s7_clip};

  // Sample buffer: two samples per word, one read and one write per pair.
  // Reads come from the output side and are never in consecutive cycles, so
  // a write that meets a read waits exactly one cycle in the hold register.
  reg  [  ENTRY_W-1:0] buf_even_q;
  reg  [   PAIR_W-1:0] buf_wr_ptr;
  reg                  buf_hold_valid;
  reg  [   PAIR_W-1:0] buf_hold_addr;
  reg  [2*ENTRY_W-1:0] buf_hold_data;
  wire                 buf_wr_new;
  wire                 buf_wr_req;
  wire                 buf_wr_go;
  wire [   PAIR_W-1:0] buf_wr_addr;
  wire [2*ENTRY_W-1:0] buf_wr_data;
  wire                 buf_rd;
  reg  [   PAIR_W-1:0] buf_rd_ptr;
  wire [2*ENTRY_W-1:0] buf_rdata;

  assign buf_wr_new  = s7_sample & s7_chan[0];
  assign buf_wr_req  = buf_hold_valid | buf_wr_new;
  assign buf_wr_go   = buf_wr_req & ~buf_rd;
  assign buf_wr_addr = buf_hold_valid ? buf_hold_addr : buf_wr_ptr;
  assign buf_wr_data = buf_hold_valid ? buf_hold_data : {s7_entry, buf_even_q};

  always @(posedge clk) begin
    if (s7_sample & ~s7_chan[0]) begin
      buf_even_q <= s7_entry;
    end
    if (buf_wr_req & buf_rd) begin
      buf_hold_addr <= buf_wr_addr;
      buf_hold_data <= buf_wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_hold_valid <= 1'b0;
      buf_wr_ptr     <= {PAIR_W{1'b0}};
    end else begin
      buf_hold_valid <= buf_wr_req & buf_rd;
      if (buf_wr_new) begin
        buf_wr_ptr <= (buf_wr_ptr == PAIR_LAST) ? {PAIR_W{1'b0}} : buf_wr_ptr + PAIR_ONE;
      end
    end
  end

  ovf_sram_sp #(
      .WIDTH     (2 * ENTRY_W),
      .DEPTH     (BUF_PAIRS),
      .IN_STAGES (RAM_IN_STAGES),
      .OUT_STAGES(RAM_OUT_STAGES)
  ) u_buf_ram (
      .clk  (clk),
      .sleep(1'b0),
      .ce   (buf_rd | buf_wr_go),
      .we   (~buf_rd),
      .addr (buf_rd ? buf_rd_ptr : buf_wr_addr),
      .wdata(buf_wr_data),
      .rdata(buf_rdata)
  );

  // Kurtosis flags: every spectrum rewrites its channels' words in the bank
  // of its block, so the last spectrum of the block leaves the final flags.
  reg  [ WORD_CHANS-2:0] flag_word_q;
  wire                   flag_wr;
  wire [MASK_ADDR_W-1:0] flag_wr_addr;
  wire [ WORD_CHANS-1:0] flag_wr_data;
  wire                   flag_rd;
  wire [FLAG_BANK_W-1:0] flag_rd_bank;
  wire [MASK_ADDR_W-1:0] flag_rd_addr;
  wire [ WORD_CHANS-1:0] flag_rdata   [0:FLAG_BANKS-1];

  assign flag_wr      = s7_sample & (s7_chan[WORD_SEL_W-1:0] == WORD_LAST);
  assign flag_wr_addr = {s7_beam, s7_chan[CHAN_W-1:WORD_SEL_W]};
  assign flag_wr_data = {sk_flag_s7, flag_word_q};

  always @(posedge clk) begin
    if (s7_sample & ~flag_wr) begin
      flag_word_q[s7_chan[WORD_SEL_W-1:0]] <= sk_flag_s7;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < FLAG_BANKS; bank = bank + 1) begin : g_flag
      wire flag_wr_here;
      wire flag_rd_here;

      assign flag_wr_here = flag_wr & (s7_block[FLAG_BANK_W-1:0] == bank);
      assign flag_rd_here = flag_rd & (flag_rd_bank == bank);

      ovf_sram_sp #(
          .WIDTH     (WORD_CHANS),
          .DEPTH     (MASK_WORDS),
          .IN_STAGES (RAM_IN_STAGES),
          .OUT_STAGES(RAM_OUT_STAGES),
          .FLOP_BITS (FLAG_FLOP_BITS)
      ) u_flag_ram (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (flag_wr_here | flag_rd_here),
          .we   (flag_wr_here),
          .addr (flag_wr_here ? flag_wr_addr : flag_rd_addr),
          .wdata(flag_wr_data),
          .rdata(flag_rdata[bank])
      );
    end
  endgenerate

  // Descriptors keep spectra and markers in input order.
  wire                  desc_push;
  wire [    DESC_W-1:0] desc_in;
  reg                   desc_valid;
  reg  [    DESC_W-1:0] desc_head;
  reg                   head_closed;
  wire                  desc_fifo_valid;
  wire                  desc_fifo_ready;
  wire [    DESC_W-1:0] desc_fifo_data;
  wire                  desc_load;
  wire [     BLK_W-1:0] head_block_next;
  wire                  blk_close;
  wire [     BLK_W-1:0] blk_closed_next;
  wire [     BLK_W-1:0] head_age_next;
  // The occupancy counts guarantee room, and the bound checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  desc_in_ready;
  wire [DESC_CNT_W-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign desc_push = s7_valid & (s7_mark | s7_last);
  assign desc_in = {
    s7_mark,
    s7_cfg,
    s7_close,
    s7_beam,
    s7_gap,
    s7_blank,
    s7_epoch,
    ~s7_mark & spec_flag_s7,
    s7_block
  };

  assign blk_close = s7_valid & s7_mark & s7_close;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_closed <= {BLK_W{1'b0}};
    end else if (blk_close) begin
      blk_closed <= blk_closed + BLK_ONE;
    end
  end

  ovf_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_fifo_valid),
      .out_ready(desc_fifo_ready),
      .out_data (desc_fifo_data),
      .count    (desc_count)
  );

  // Descriptor head register
  // The read mux of the long FIFO and the block age compare are too slow to
  // feed the fetch decision and the buffer RAM address in the same cycle, so
  // the head is registered and its closed flag is formed a cycle ahead from
  // the next head and the next closed-block count.
  assign desc_load = ~desc_valid | desc_pop;
  assign desc_fifo_ready = desc_load;
  assign head_block_next = desc_load ? desc_fifo_data[DS_BLOCK+:BLK_W] : desc_head[DS_BLOCK+:BLK_W];
  assign blk_closed_next = blk_close ? blk_closed + BLK_ONE : blk_closed;
  assign head_age_next = blk_closed_next - head_block_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid  <= 1'b0;
      head_closed <= 1'b0;
    end else begin
      if (desc_load) begin
        desc_valid <= desc_fifo_valid;
      end
      head_closed <= (head_age_next != {BLK_W{1'b0}}) & (head_age_next <= BLK_AGE_MAX);
    end
  end

  always @(posedge clk) begin
    if (desc_load) begin
      desc_head <= desc_fifo_data;
    end
  end

  // ==========================================================================
  // Output fetch
  // ==========================================================================
  // A spectrum leaves only once its block has closed, which is when its
  // kurtosis flags are final. Markers need no flags and leave in order.
  wire                 head_mark;
  wire                 head_last;
  wire                 out_space;
  wire                 fetch;
  wire                 fetch_sample;
  wire [OUT_CNT_W-1:0] out_count;
  reg  [   CHAN_W-1:0] fetch_chan;
  reg  [OUT_CNT_W-1:0] read_count;
  wire [  OUT_CNT_W:0] out_claimed;

  // Every fetch in the read pipeline holds a place in the output FIFO.
  assign out_claimed  = {1'b0, out_count} + {1'b0, read_count};
  assign head_mark    = desc_head[DS_MARK];
  assign head_last    = fetch_chan == CHAN_LAST;
  assign out_space    = out_claimed < {1'b0, OUT_FULL};
  assign fetch        = desc_valid & out_space & (head_mark | head_closed);
  assign fetch_sample = fetch & ~head_mark;
  assign desc_pop     = fetch & (head_mark | head_last);
  assign buf_rd       = fetch_sample & ~fetch_chan[0];
  assign flag_rd      = fetch_sample & (fetch_chan[WORD_SEL_W-1:0] == {WORD_SEL_W{1'b0}});
  assign flag_rd_bank = desc_head[DS_BLOCK+:FLAG_BANK_W];
  assign flag_rd_addr = {desc_head[DS_BEAM+:BEAM_W], fetch_chan[CHAN_W-1:WORD_SEL_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_chan <= {CHAN_W{1'b0}};
      buf_rd_ptr <= {PAIR_W{1'b0}};
    end else begin
      if (fetch_sample) begin
        fetch_chan <= head_last ? {CHAN_W{1'b0}} : fetch_chan + 1'b1;
        if (fetch_chan[0]) begin
          buf_rd_ptr <= (buf_rd_ptr == PAIR_LAST) ? {PAIR_W{1'b0}} : buf_rd_ptr + PAIR_ONE;
        end
      end
    end
  end

  // ==========================================================================
  // Read delay line
  // ==========================================================================
  // The fetch fields wait here for the RAM read data, which returns
  // READ_LATENCY cycles after the fetch, and meet it in the read stage fr.
  reg [            READ_LATENCY-1:0] fd_valid;
  reg [     READ_LATENCY*DESC_W-1:0] fd_desc;
  reg [     READ_LATENCY*CHAN_W-1:0] fd_chan;
  reg [            READ_LATENCY-1:0] fd_flag_load;
  reg [READ_LATENCY*FLAG_BANK_W-1:0] fd_flag_bank;

  always @(posedge clk or negedge rst_n) begin : b_fd_valid
    integer stage;
    if (!rst_n) begin
      fd_valid <= {READ_LATENCY{1'b0}};
    end else begin
      fd_valid[0] <= fetch;
      for (stage = 1; stage < READ_LATENCY; stage = stage + 1) begin
        fd_valid[stage] <= fd_valid[stage-1];
      end
    end
  end

  always @(posedge clk) begin : b_fd_fields
    integer stage;
    if (fetch) begin
      fd_desc[0+:DESC_W]           <= desc_head;
      fd_chan[0+:CHAN_W]           <= head_mark ? {CHAN_W{1'b0}} : fetch_chan;
      fd_flag_load[0]              <= flag_rd;
      fd_flag_bank[0+:FLAG_BANK_W] <= flag_rd_bank;
    end
    for (stage = 1; stage < READ_LATENCY; stage = stage + 1) begin
      if (fd_valid[stage-1]) begin
        fd_desc[stage*DESC_W+:DESC_W] <= fd_desc[(stage-1)*DESC_W+:DESC_W];
        fd_chan[stage*CHAN_W+:CHAN_W] <= fd_chan[(stage-1)*CHAN_W+:CHAN_W];
        fd_flag_load[stage] <= fd_flag_load[stage-1];
        fd_flag_bank[stage*FLAG_BANK_W+:FLAG_BANK_W] <=
            fd_flag_bank[(stage-1)*FLAG_BANK_W+:FLAG_BANK_W];
      end
    end
  end

  always @(*) begin : b_read_count
    integer stage;
    read_count = {OUT_CNT_W{1'b0}};
    for (stage = 0; stage < READ_LATENCY; stage = stage + 1) begin
      read_count = read_count + {{(OUT_CNT_W - 1) {1'b0}}, fd_valid[stage]};
    end
  end

  // ==========================================================================
  // Read stage: read data, mask and zero
  // ==========================================================================
  wire                   fr_valid;
  wire [     DESC_W-1:0] fr_desc;
  wire [     CHAN_W-1:0] fr_chan;
  wire                   fr_flag_load;
  wire [FLAG_BANK_W-1:0] fr_flag_bank;
  reg  [    ENTRY_W-1:0] fr_odd_q;
  reg  [ WORD_CHANS-1:0] fr_flag_q;
  wire                   fr_mark;
  wire                   fr_gap;
  wire [    ENTRY_W-1:0] fr_entry;
  wire [ WORD_CHANS-1:0] fr_flags;
  wire                   fr_sk;
  wire                   fr_spec;
  wire                   fr_masked;
  wire [        Z_W-1:0] fr_z;
  wire [      OUT_W-1:0] fr_out;
  wire                   out_valid;
  // room is reserved at fetch; the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fr_valid     = fd_valid[READ_LATENCY-1];
  assign fr_desc      = fd_desc[(READ_LATENCY-1)*DESC_W+:DESC_W];
  assign fr_chan      = fd_chan[(READ_LATENCY-1)*CHAN_W+:CHAN_W];
  assign fr_flag_load = fd_flag_load[READ_LATENCY-1];
  assign fr_flag_bank = fd_flag_bank[(READ_LATENCY-1)*FLAG_BANK_W+:FLAG_BANK_W];

  always @(posedge clk) begin
    if (fr_valid & ~fr_mark & ~fr_chan[0]) begin
      fr_odd_q <= buf_rdata[2*ENTRY_W-1:ENTRY_W];
    end
    if (fr_valid & fr_flag_load) begin
      fr_flag_q <= fr_flags;
    end
  end

  assign fr_mark = fr_desc[DS_MARK];
  assign fr_gap = fr_desc[DS_GAP];
  assign fr_entry = fr_chan[0] ? fr_odd_q : buf_rdata[ENTRY_W-1:0];
  assign fr_flags = fr_flag_load ? flag_rdata[fr_flag_bank] : fr_flag_q;
  assign fr_sk = fr_flags[fr_chan[WORD_SEL_W-1:0]];
  assign fr_spec = fr_desc[DS_SPEC];
  assign fr_masked = ~fr_mark & ~fr_gap
                   & (fr_entry[EN_STATIC] | fr_entry[EN_CLIP] | fr_spec | fr_sk);
  assign fr_z = (fr_mark | fr_gap | fr_masked) ? {Z_W{1'b0}} : fr_entry[EN_Z+:Z_W];

  assign fr_out = {
    fr_mark,
    fr_desc[DS_CFG],
    fr_desc[DS_BEAM+:BEAM_W],
    fr_chan,
    fr_gap,
    fr_desc[DS_BLANK],
    fr_desc[DS_EPOCH+:EPOCH_W],
    fr_z,
    fr_masked,
    ~fr_mark & fr_spec & (fr_chan == {CHAN_W{1'b0}}),
    fr_mark & fr_desc[DS_CLOSE]
  };

  ovf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fr_valid),
      .in_ready (out_in_ready),
      .in_data  (fr_out),
      .out_valid(out_valid),
      .out_ready(rfi_ready),
      .out_data (out_entry),
      .count    (out_count)
  );

  // ==========================================================================
  // Output port and events
  // ==========================================================================
  reg evt_masked_q;
  reg evt_spec_q;

  assign out_take = out_valid & rfi_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_retired  <= {BLK_W{1'b0}};
      evt_masked_q <= 1'b0;
      evt_spec_q   <= 1'b0;
    end else begin
      if (out_take & out_entry[OE_CLOSE]) begin
        blk_retired <= blk_retired + BLK_ONE;
      end
      evt_masked_q <= out_take & out_entry[OE_MASKED];
      evt_spec_q   <= out_take & out_entry[OE_SPEC];
    end
  end

  assign rfi_valid         = out_valid;
  assign rfi_mark          = out_entry[OE_MARK];
  assign rfi_cfg           = out_entry[OE_CFG];
  assign rfi_beam          = out_entry[OE_BEAM+:BEAM_W];
  assign rfi_chan          = out_entry[OE_CHAN+:CHAN_W];
  assign rfi_gap           = out_entry[OE_GAP];
  assign rfi_blank         = out_entry[OE_BLANK];
  assign rfi_epoch         = out_entry[OE_EPOCH+:EPOCH_W];
  assign rfi_z             = out_entry[OE_Z+:Z_W];
  assign rfi_masked        = out_entry[OE_MASKED];
  assign rfi_evt_masked    = evt_masked_q;
  assign rfi_evt_spec_clip = evt_spec_q;

endmodule
