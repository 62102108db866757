// ----------------------------------------------------------------------------
// ovf_rfi_front.v: RFI input stage, masks and flag pipeline
// ----------------------------------------------------------------------------
module ovf_rfi_front #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    nst_take,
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
    mask_wr_conflict,
    blk_in,
    s7_valid,
    s7_mark,
    s7_cfg,
    s7_close,
    s7_block,
    s7_beam,
    s7_chan,
    s7_gap,
    s7_blank,
    s7_epoch,
    s7_z,
    s7_static,
    s7_clip,
    sk_flag_s7,
    spec_flag_s7
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer WORD_CHANS = 32;
  localparam integer WORD_SEL_W = 5;
  localparam integer MASK_WORDS = N_BEAM * N_CHAN / WORD_CHANS;
  localparam integer MASK_ADDR_W = BEAM_W + CHAN_W - WORD_SEL_W;
  localparam integer BLK_W = 4;
  localparam integer ROUNDS_W = 4;
  localparam integer THR_W = 12;
  localparam integer SK_W = 16;
  localparam integer SPEC_THR_W = 8;
  localparam integer SPEC_SHIFT_W = 4;
  localparam integer SPEC_VMIN_W = 16;
  localparam integer PIPE_STAGES = 6;

  // At the chip size each mask RAM holds 4,096 bits and goes to a macro, which
  // is smaller than a flop array with its read mux and quicker to synthesize.
  localparam integer MASK_FLOP_BITS = 1024;

  localparam [2:0] WIN_SEL_MASK = 3'd1;
  localparam [15:0] MASK_WORDS_16 = MASK_WORDS[15:0];
  localparam [BLK_W-1:0] BLK_ONE = 1;
  localparam [ROUNDS_W-1:0] ROUNDS_ONE = 1;
  localparam [MASK_WORDS-1:0] MASK_WORD_ONE = 1;

  // beat fields through stages 2 to 7
  localparam integer BT_CLIP = 0;
  localparam integer BT_STATIC = BT_CLIP + 1;
  localparam integer BT_Z = BT_STATIC + 1;
  localparam integer BT_EPOCH = BT_Z + Z_W;
  localparam integer BT_BLANK = BT_EPOCH + EPOCH_W;
  localparam integer BT_GAP = BT_BLANK + 1;
  localparam integer BT_CHAN = BT_GAP + 1;
  localparam integer BT_BEAM = BT_CHAN + CHAN_W;
  localparam integer BT_BLOCK = BT_BEAM + BEAM_W;
  localparam integer BT_CLOSE = BT_BLOCK + BLK_W;
  localparam integer BT_CFG = BT_CLOSE + 1;
  localparam integer BT_MARK = BT_CFG + 1;
  localparam integer BEAT_W = BT_MARK + 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input nst_take;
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
  // bits 15:12 of RFI_SPEC are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_rfi_spec;
  /* verilator lint_on UNUSEDSIGNAL */
  input [31:0] cfg_rfi_sk;
  input cfg_mask_bank;
  input win_wr_valid;
  input [2:0] win_wr_sel;
  input [15:0] win_wr_addr;
  input [31:0] win_wr_data;
  input win_wr_bank;
  output mask_wr_conflict;
  output reg [BLK_W-1:0] blk_in;
  output s7_valid;
  output s7_mark;
  output s7_cfg;
  output s7_close;
  output [BLK_W-1:0] s7_block;
  output [BEAM_W-1:0] s7_beam;
  output [CHAN_W-1:0] s7_chan;
  output s7_gap;
  output s7_blank;
  output [EPOCH_W-1:0] s7_epoch;
  output [Z_W-1:0] s7_z;
  output s7_static;
  output s7_clip;
  output sk_flag_s7;
  output spec_flag_s7;

  // ==========================================================================
  // Mask window writes
  // ==========================================================================
  // A mask write to the active copy, or to the copy the next epoch takes,
  // holds the input for that cycle, so the single-port RAM is never read and
  // written at once.
  wire                    nst_take_sample;
  wire                    nst_epoch_new;
  wire                    mask_wr;

  reg  [     EPOCH_W-1:0] act_epoch;
  reg                     act_mask_bank;
  reg                     act_clip_en;
  reg                     act_spec_en;
  reg                     act_sk_en;
  reg  [    ROUNDS_W-1:0] act_sk_m;
  reg  [       THR_W-1:0] act_chan_thr;
  reg  [  SPEC_THR_W-1:0] act_spec_thr;
  reg  [SPEC_SHIFT_W-1:0] act_spec_shift;
  reg  [ SPEC_VMIN_W-1:0] act_spec_vmin;
  reg  [        SK_W-1:0] act_sk_lo;
  reg  [        SK_W-1:0] act_sk_hi;

  assign mask_wr = win_wr_valid & (win_wr_sel == WIN_SEL_MASK) & (win_wr_addr < MASK_WORDS_16);
  assign mask_wr_conflict = mask_wr & ((win_wr_bank == act_mask_bank)
                                     | (win_wr_bank == cfg_mask_bank));

  assign nst_take_sample = nst_take & ~nst_mark;
  assign nst_epoch_new = nst_epoch != act_epoch;

  // ==========================================================================
  // Active configuration
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_epoch      <= {EPOCH_W{1'b0}};
      act_mask_bank  <= 1'b0;
      act_clip_en    <= RST_RFI_CTRL[RFI_CLIP_EN];
      act_spec_en    <= RST_RFI_CTRL[RFI_SPEC_EN];
      act_sk_en      <= RST_RFI_CTRL[RFI_SK_EN];
      act_sk_m       <= RST_RFI_CTRL[RFI_SK_M_LSB+:ROUNDS_W];
      act_chan_thr   <= RST_RFI_CTRL[RFI_CHAN_THR_LSB+:THR_W];
      act_spec_thr   <= RST_RFI_SPEC[RFI_SPEC_THR_LSB+:SPEC_THR_W];
      act_spec_shift <= RST_RFI_SPEC[RFI_SPEC_SHIFT_LSB+:SPEC_SHIFT_W];
      act_spec_vmin  <= RST_RFI_SPEC[RFI_SPEC_VMIN_LSB+:SPEC_VMIN_W];
      act_sk_lo      <= RST_RFI_SK[RFI_SK_LO_LSB+:SK_W];
      act_sk_hi      <= RST_RFI_SK[RFI_SK_HI_LSB+:SK_W];
    end else if (nst_take & nst_epoch_new) begin
      act_epoch      <= nst_epoch;
      act_mask_bank  <= cfg_mask_bank;
      act_clip_en    <= cfg_rfi_ctrl[RFI_CLIP_EN];
      act_spec_en    <= cfg_rfi_ctrl[RFI_SPEC_EN];
      act_sk_en      <= cfg_rfi_ctrl[RFI_SK_EN];
      act_sk_m       <= cfg_rfi_ctrl[RFI_SK_M_LSB+:ROUNDS_W];
      act_chan_thr   <= cfg_rfi_ctrl[RFI_CHAN_THR_LSB+:THR_W];
      act_spec_thr   <= cfg_rfi_spec[RFI_SPEC_THR_LSB+:SPEC_THR_W];
      act_spec_shift <= cfg_rfi_spec[RFI_SPEC_SHIFT_LSB+:SPEC_SHIFT_W];
      act_spec_vmin  <= cfg_rfi_spec[RFI_SPEC_VMIN_LSB+:SPEC_VMIN_W];
      act_sk_lo      <= cfg_rfi_sk[RFI_SK_LO_LSB+:SK_W];
      act_sk_hi      <= cfg_rfi_sk[RFI_SK_HI_LSB+:SK_W];
    end
  end

  // ==========================================================================
  // Static channel masks
  // ==========================================================================
  // A word reads as zero until it is written, because the RAM holds no
  // defined value after reset and software can only write the idle copy.
  wire [ MASK_WORDS-1:0] mask_written [0:1];
  wire                   mask_rd;
  wire                   mask_rd_bank;
  wire [MASK_ADDR_W-1:0] mask_rd_addr;
  wire [MASK_ADDR_W-1:0] mask_wr_addr;
  wire [           31:0] mask_rdata   [0:1];

  assign mask_rd      = nst_take_sample & (nst_chan[WORD_SEL_W-1:0] == {WORD_SEL_W{1'b0}});
  assign mask_rd_bank = nst_epoch_new ? cfg_mask_bank : act_mask_bank;
  assign mask_rd_addr = {nst_beam, nst_chan[CHAN_W-1:WORD_SEL_W]};
  assign mask_wr_addr = win_wr_addr[MASK_ADDR_W-1:0];

  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_mask
      wire                  mask_wr_here;
      wire                  mask_rd_here;
      reg  [MASK_WORDS-1:0] mask_written_q;

      assign mask_wr_here = mask_wr & (win_wr_bank == copy);
      assign mask_rd_here = mask_rd & (mask_rd_bank == copy);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_written_q <= {MASK_WORDS{1'b0}};
        end else if (mask_wr_here) begin
          mask_written_q <= mask_written_q | (MASK_WORD_ONE << mask_wr_addr);
        end
      end

      assign mask_written[copy] = mask_written_q;

      ovf_sram_sp #(
          .WIDTH    (32),
          .DEPTH    (MASK_WORDS),
          .FLOP_BITS(MASK_FLOP_BITS)
      ) u_mask_ram (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (mask_wr_here | mask_rd_here),
          .we   (mask_wr_here),
          .addr (mask_wr_here ? mask_wr_addr : mask_rd_addr),
          .wdata(win_wr_data),
          .rdata(mask_rdata[copy])
      );
    end
  endgenerate

  // ==========================================================================
  // Stage 1: registered beat, masks, clip and block boundaries
  // ==========================================================================
  reg                 s1_valid;
  reg                 s1_mark;
  reg                 s1_cfg;
  reg  [  BEAM_W-1:0] s1_beam;
  reg  [  CHAN_W-1:0] s1_chan;
  reg                 s1_gap;
  reg                 s1_blank;
  reg  [ EPOCH_W-1:0] s1_epoch;
  reg  [SAMPLE_W-1:0] s1_x;
  reg  [     Z_W-1:0] s1_z;
  reg                 s1_mask_load;
  reg                 s1_mask_bank;
  reg                 s1_mask_written;
  reg  [        31:0] mask_word_q;
  reg  [ROUNDS_W-1:0] blk_rounds;

  wire                s1_sample;
  wire [        31:0] s1_mask_word;
  wire                s1_static;
  wire [     Z_W-1:0] s1_z_mag;
  wire                s1_clip;
  wire                s1_close;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= nst_take;
    end
  end

  always @(posedge clk) begin
    if (nst_take) begin
      s1_mark         <= nst_mark;
      s1_cfg          <= nst_cfg;
      s1_beam         <= nst_beam;
      s1_chan         <= nst_chan;
      s1_gap          <= nst_gap;
      s1_blank        <= nst_blank;
      s1_epoch        <= nst_epoch;
      s1_x            <= nst_x;
      s1_z            <= nst_z;
      s1_mask_load    <= mask_rd;
      s1_mask_bank    <= mask_rd_bank;
      s1_mask_written <= mask_written[mask_rd_bank][mask_rd_addr];
    end
  end

  assign s1_sample = s1_valid & ~s1_mark;
  assign s1_mask_word = ~s1_mask_load ? mask_word_q
                      : (s1_mask_written ? mask_rdata[s1_mask_bank] : 32'd0);
  assign s1_static = s1_mask_word[s1_chan[WORD_SEL_W-1:0]];
  assign s1_z_mag = s1_z[Z_W-1] ? -s1_z : s1_z;
  assign s1_clip = act_clip_en & (s1_z_mag > act_chan_thr);

  always @(posedge clk) begin
    if (s1_sample & s1_mask_load) begin
      mask_word_q <= s1_mask_word;
    end
  end

  // A block ends after M rounds or at a configuration marker.
  assign s1_close = s1_valid & s1_mark & (s1_cfg | (blk_rounds >= act_sk_m));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_rounds <= {ROUNDS_W{1'b0}};
      blk_in     <= {BLK_W{1'b0}};
    end else if (s1_close) begin
      blk_rounds <= {ROUNDS_W{1'b0}};
      blk_in     <= blk_in + BLK_ONE;
    end else if (s1_valid & s1_mark) begin
      blk_rounds <= blk_rounds + ROUNDS_ONE;
    end
  end

  // ==========================================================================
  // Kurtosis and spectrum statistics
  // ==========================================================================
  ovf_rfi_sk #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_sk (
      .clk       (clk),
      .rst_n     (rst_n),
      .acc_read  (nst_take_sample & ~nst_chan[0]),
      .acc_beam  (nst_beam),
      .acc_pair  (nst_chan[CHAN_W-1:1]),
      .s1_sample (s1_sample),
      .s1_close  (s1_close),
      .s1_beam   (s1_beam),
      .s1_chan   (s1_chan),
      .s1_gap    (s1_gap),
      .s1_x      (s1_x),
      .s1_sk_en  (act_sk_en),
      .s1_sk_lo  (act_sk_lo),
      .s1_sk_hi  (act_sk_hi),
      .sk_flag_s7(sk_flag_s7)
  );

  ovf_rfi_spec #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_spec (
      .clk          (clk),
      .rst_n        (rst_n),
      .s1_sample    (s1_sample),
      .s1_beam      (s1_beam),
      .s1_chan      (s1_chan),
      .s1_gap       (s1_gap),
      .s1_blank     (s1_blank),
      .s1_z         (s1_z),
      .s1_static    (s1_static),
      .s1_spec_en   (act_spec_en),
      .s1_spec_thr  (act_spec_thr),
      .s1_spec_shift(act_spec_shift),
      .s1_spec_vmin (act_spec_vmin),
      .spec_flag_s7 (spec_flag_s7)
  );

  // ==========================================================================
  // Stages 2 to 7: beat pipeline
  // ==========================================================================
  reg     [PIPE_STAGES-1:0] pipe_valid;
  reg     [     BEAT_W-1:0] pipe_beat  [0:PIPE_STAGES-1];
  wire    [     BEAT_W-1:0] s1_beat;
  wire    [     BEAT_W-1:0] s7_beat;
  integer                   stage;

  assign s1_beat = {
    s1_mark,
    s1_cfg,
    s1_close,
    blk_in,
    s1_beam,
    s1_chan,
    s1_gap,
    s1_blank,
    s1_epoch,
    s1_z,
    s1_static,
    s1_clip
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {PIPE_STAGES{1'b0}};
    end else begin
      pipe_valid <= {pipe_valid[PIPE_STAGES-2:0], s1_valid};
    end
  end

  always @(posedge clk) begin
    pipe_beat[0] <= s1_beat;
    for (stage = 1; stage < PIPE_STAGES; stage = stage + 1) begin
      pipe_beat[stage] <= pipe_beat[stage-1];
    end
  end

  assign s7_valid  = pipe_valid[PIPE_STAGES-1];
  assign s7_beat   = pipe_beat[PIPE_STAGES-1];
  assign s7_mark   = s7_beat[BT_MARK];
  assign s7_cfg    = s7_beat[BT_CFG];
  assign s7_close  = s7_beat[BT_CLOSE];
  assign s7_block  = s7_beat[BT_BLOCK+:BLK_W];
  assign s7_beam   = s7_beat[BT_BEAM+:BEAM_W];
  assign s7_chan   = s7_beat[BT_CHAN+:CHAN_W];
  assign s7_gap    = s7_beat[BT_GAP];
  assign s7_blank  = s7_beat[BT_BLANK];
  assign s7_epoch  = s7_beat[BT_EPOCH+:EPOCH_W];
  assign s7_z      = s7_beat[BT_Z+:Z_W];
  assign s7_static = s7_beat[BT_STATIC];
  assign s7_clip   = s7_beat[BT_CLIP];

endmodule
