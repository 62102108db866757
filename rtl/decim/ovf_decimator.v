// ----------------------------------------------------------------------------
// ovf_decimator.v: resolution sums, engine jobs and time table
// ----------------------------------------------------------------------------
module ovf_decimator #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    test_en,
    nrq_valid,
    nrq_ready,
    nrq_mark,
    nrq_cfg,
    nrq_beam,
    nrq_chan,
    nrq_gap,
    nrq_blank,
    nrq_epoch,
    nrq_q,
    rtq_valid,
    rtq_ready,
    rtq_time,
    cfg_res_en,
    dec_jb_valid,
    dec_jb_slot,
    dec_jb_beam,
    dec_jb_word,
    dec_jb_data,
    dec_job_valid,
    dec_job_ready,
    dec_job_slot,
    dec_job_res,
    dec_job_rnd,
    dec_job_tag,
    dec_job_epoch,
    dec_job_beams,
    dec_job_blank,
    dec_job_gap,
    dec_job_cfg,
    eng_slot_free,
    clu_tag_retire,
    clu_time_tag,
    dec_time
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input test_en;
  input nrq_valid;
  output nrq_ready;
  input nrq_mark;
  input nrq_cfg;
  input [BEAM_W-1:0] nrq_beam;
  input [CHAN_W-1:0] nrq_chan;
  input nrq_gap;
  input nrq_blank;
  input [EPOCH_W-1:0] nrq_epoch;
  input [Q_W-1:0] nrq_q;
  input rtq_valid;
  output rtq_ready;
  input [TIME_W-1:0] rtq_time;
  // Only the resolution enables are read from the pending register.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_res_en;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg dec_jb_valid;
  output reg [SLOT_W-1:0] dec_jb_slot;
  output reg [BEAM_W-1:0] dec_jb_beam;
  output reg [CHAN_W-5:0] dec_jb_word;
  output reg [63:0] dec_jb_data;
  output dec_job_valid;
  input dec_job_ready;
  output [SLOT_W-1:0] dec_job_slot;
  output [RES_W-1:0] dec_job_res;
  output [RND_W-1:0] dec_job_rnd;
  output [TAG_W-1:0] dec_job_tag;
  output [EPOCH_W-1:0] dec_job_epoch;
  output [N_BEAM-1:0] dec_job_beams;
  output [N_BEAM-1:0] dec_job_blank;
  output [N_BEAM-1:0] dec_job_gap;
  output dec_job_cfg;
  input eng_slot_free;
  input clu_tag_retire;
  input [TAG_W-1:0] clu_time_tag;
  output [TIME_W-1:0] dec_time;

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer WORD_CHANS = 16;
  localparam integer JB_W = Q_W * WORD_CHANS;
  localparam integer JB_WORD_W = CHAN_W - 4;
  localparam integer ACC_W = 4 * Q_W + 10;
  localparam integer RAM_DEPTH = N_BEAM * N_CHAN / 2;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam integer FLAGS_W = N_RES * N_BEAM;
  localparam integer SLOTS_W = N_RES * SLOT_W;
  localparam integer SLOT_CNT_W = $clog2(JOB_SLOTS + 1);
  localparam integer TAG_CNT_W = $clog2(JOB_TAGS + 1);
  localparam integer JOB_DEPTH = 8;
  localparam integer JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam integer JOB_W = SLOT_W + RES_W + RND_W + TAG_W + EPOCH_W + 3 * N_BEAM + 1;
  localparam integer COUNT5_W = 3;

  localparam signed [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam signed [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};

  // ==========================================================================
  // Functions
  // ==========================================================================
  // width and position of the r-th running sum in a RAM word (r = 1 to 4)
  function integer acc_width;
    input integer res;
    begin
      acc_width = Q_W + res;
    end
  endfunction

  function integer acc_lsb;
    input integer res;
    begin
      acc_lsb = (res - 1) * Q_W + ((res - 1) * res) / 2;
    end
  endfunction

  function [COUNT5_W-1:0] count_ones;
    input [N_RES-1:0] mask;
    integer res;
    begin
      count_ones = {COUNT5_W{1'b0}};
      for (res = 0; res < N_RES; res = res + 1)
      count_ones = count_ones + {{(COUNT5_W - 1) {1'b0}}, mask[res]};
    end
  endfunction

  // jobs queued by a round marker, one empty job when the mask is clear
  function [COUNT5_W-1:0] round_job_count;
    input [N_RES-1:0] mask;
    begin
      round_job_count = (mask == {N_RES{1'b0}}) ? {{(COUNT5_W - 1) {1'b0}}, 1'b1} :
          count_ones(mask);
    end
  endfunction

  // ==========================================================================
  // Round state and active configuration
  // ==========================================================================
  reg [EPOCH_W-1:0] act_epoch;
  reg [N_RES-1:0] res_en_act;
  reg [N_RES-1:0] need_blank;
  reg [RND_W-1:0] round_idx;
  reg round_open;
  reg [N_RES-1:0] round_mask;
  reg [SLOTS_W-1:0] round_slots;
  reg [N_BEAM-1:0] beams_present;
  reg [FLAGS_W-1:0] seen_flags;
  reg [FLAGS_W-1:0] gap_flags;
  reg [FLAGS_W-1:0] blank_flags;
  reg [N_RES-1:0] spec_fresh;
  reg [SLOT_W-1:0] slot_ptr;
  reg [SLOT_CNT_W-1:0] free_slots;
  reg [TAG_CNT_W-1:0] free_tags;
  reg [TIME_W-1:0] last_time;
  reg rec_busy;
  reg [N_RES-1:0] cfg_res_en_q;

  wire sample_in = ~nrq_mark;
  wire round_mark_in = nrq_mark & ~nrq_cfg;
  wire epoch_change = nrq_epoch != act_epoch;
  wire [N_RES-1:0] eff_res_en = epoch_change ? cfg_res_en_q : res_en_act;
  wire [     N_RES-1:0] eff_need_blank = need_blank | (epoch_change ? cfg_res_en_q & ~res_en_act : {N_RES{1'b0}});

  // Resolution r completes a sample when the low r bits of R are all ones.
  wire [N_RES-1:0] res_complete;
  genvar res_gen;
  generate
    for (res_gen = 0; res_gen < N_RES; res_gen = res_gen + 1) begin : g_complete
      if (res_gen == 0) begin : g_base
        assign res_complete[res_gen] = 1'b1;
      end else begin : g_sum
        assign res_complete[res_gen] = &round_idx[res_gen-1:0];
      end
    end
  endgenerate

  wire [N_RES-1:0] alloc_mask = res_complete & eff_res_en;
  wire [COUNT5_W-1:0] alloc_count = count_ones(alloc_mask);
  // A round without beams still queues a beamless job per completing
  // resolution, and one empty job when no resolution completes.
  wire [N_RES-1:0] round_jobs = round_open ? round_mask : alloc_mask;
  wire round_has_jobs = round_jobs != {N_RES{1'b0}};
  wire [COUNT5_W-1:0] mark_jobs = round_mark_in & round_has_jobs ? count_ones(
      round_jobs
  ) : {{(COUNT5_W - 1) {1'b0}}, 1'b1};

  // Pending enables
  // The credit checks decode a registered copy of the pending enables, to
  // keep them off the input-to-ready paths, and a beat that changes the
  // epoch waits while the copy differs from the port. The pending copies
  // settle long before a new epoch arrives, so the block never waits here.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_res_en_q <= RST_RES_EN[N_RES-1:0];
    end else begin
      cfg_res_en_q <= cfg_res_en[N_RES-1:0];
    end
  end

  wire cfg_settled = ~epoch_change | (cfg_res_en_q == cfg_res_en[N_RES-1:0]);

  // Credit checks
  // The credits are checked for both the active and the pending enables,
  // and the port epoch only selects the result, to keep the input-to-ready
  // paths short.
  wire [N_RES-1:0] alloc_mask_act = res_complete & res_en_act;
  wire [N_RES-1:0] alloc_mask_cfg = res_complete & cfg_res_en_q;

  wire slots_ok_act = {{(SLOT_CNT_W - COUNT5_W) {1'b0}}, count_ones(alloc_mask_act)} <= free_slots;
  wire slots_ok_cfg = {{(SLOT_CNT_W - COUNT5_W) {1'b0}}, count_ones(alloc_mask_cfg)} <= free_slots;

  wire [COUNT5_W-1:0] jobs_open = round_job_count(round_mask);
  wire [COUNT5_W-1:0] jobs_act = round_job_count(alloc_mask_act);
  wire [COUNT5_W-1:0] jobs_cfg = round_job_count(alloc_mask_cfg);

  wire tags_ok_one = free_tags != {TAG_CNT_W{1'b0}};
  wire tags_ok_open = {{(TAG_CNT_W - COUNT5_W) {1'b0}}, jobs_open} <= free_tags;
  wire tags_ok_act = {{(TAG_CNT_W - COUNT5_W) {1'b0}}, jobs_act} <= free_tags;
  wire tags_ok_cfg = {{(TAG_CNT_W - COUNT5_W) {1'b0}}, jobs_cfg} <= free_tags;
  wire tags_ok_round = round_open ? tags_ok_open : (epoch_change ? tags_ok_cfg : tags_ok_act);

  wire sample_ok = round_open | (epoch_change ? slots_ok_cfg : slots_ok_act);
  wire mark_ok = ~rec_busy & (round_mark_in ? rtq_valid & tags_ok_round : tags_ok_one);

  // Out-of-reset flag
  wire dec_live_q;

  ovf_live_flag u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (dec_live_q)
  );

  assign nrq_ready = dec_live_q & cfg_settled & (sample_in ? sample_ok : mark_ok);

  wire nrq_take = nrq_valid & nrq_ready;
  wire sample_take = nrq_take & sample_in;
  wire first_take = sample_take & ~round_open;
  wire spectrum_start = sample_take & (nrq_chan == {CHAN_W{1'b0}});
  wire round_mark_take = nrq_take & round_mark_in;
  wire cfg_mark_take = nrq_take & nrq_mark & nrq_cfg;
  wire mark_take = round_mark_take | cfg_mark_take;

  assign rtq_ready = round_mark_take;

  // slots of the round, in ascending resolution order
  reg [SLOTS_W-1:0] alloc_slots;
  always @(*) begin : slot_assign
    integer res_index;
    reg [SLOT_W-1:0] next_slot;
    next_slot   = slot_ptr;
    alloc_slots = {SLOTS_W{1'b0}};
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1) begin
      alloc_slots[res_index*SLOT_W+:SLOT_W] = next_slot;
      if (alloc_mask[res_index]) next_slot = next_slot + 1'b1;
    end
  end

  wire [N_RES-1:0] beat_wmask = first_take ? alloc_mask : round_mask;
  wire [SLOTS_W-1:0] beat_slots = first_take ? alloc_slots : round_slots;

  // flags of this beam for every resolution
  wire [31:0] beam_offset = {{(32 - BEAM_W) {1'b0}}, nrq_beam};

  reg [N_RES-1:0] seen_of_beam;
  always @(*) begin : b_seen
    integer res_index;
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1)
    seen_of_beam[res_index] = seen_flags[res_index*N_BEAM+beam_offset];
  end

  wire [  N_RES-1:0] fresh_s0 = spectrum_start ? ~seen_of_beam : spec_fresh;

  // period flags cleared after the round that completes them
  reg  [FLAGS_W-1:0] clear_mask;
  always @(*) begin : b_clear
    integer res_index;
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1)
    clear_mask[res_index*N_BEAM+:N_BEAM] = {N_BEAM{res_complete[res_index]}};
  end

  reg [FLAGS_W-1:0] beam_onehot;
  always @(*) begin : b_onehot
    integer res_index;
    beam_onehot = {FLAGS_W{1'b0}};
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1)
    beam_onehot[res_index*N_BEAM+beam_offset] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_epoch     <= {EPOCH_W{1'b0}};
      res_en_act    <= RST_RES_EN[N_RES-1:0];
      need_blank    <= {N_RES{1'b1}};
      round_idx     <= {RND_W{1'b0}};
      round_open    <= 1'b0;
      round_mask    <= {N_RES{1'b0}};
      round_slots   <= {SLOTS_W{1'b0}};
      beams_present <= {N_BEAM{1'b0}};
      seen_flags    <= {FLAGS_W{1'b0}};
      gap_flags     <= {FLAGS_W{1'b0}};
      blank_flags   <= {FLAGS_W{1'b0}};
      spec_fresh    <= {N_RES{1'b0}};
      slot_ptr      <= {SLOT_W{1'b0}};
      last_time     <= {TIME_W{1'b0}};
    end else begin
      if (nrq_take && epoch_change) begin
        act_epoch  <= nrq_epoch;
        res_en_act <= cfg_res_en_q;
      end

      if (nrq_take) need_blank <= round_mark_take ? eff_need_blank & ~round_jobs : eff_need_blank;

      if (first_take) begin
        round_open  <= 1'b1;
        round_mask  <= alloc_mask;
        round_slots <= alloc_slots;
        slot_ptr    <= slot_ptr + alloc_count;
      end

      if (spectrum_start) begin
        spec_fresh    <= ~seen_of_beam;
        beams_present <= beams_present | ({{(N_BEAM - 1) {1'b0}}, 1'b1} << nrq_beam);
        seen_flags    <= seen_flags | beam_onehot;
        gap_flags     <= gap_flags | (nrq_gap ? beam_onehot : {FLAGS_W{1'b0}});
        blank_flags   <= blank_flags | (nrq_blank ? beam_onehot : {FLAGS_W{1'b0}});
      end

      if (round_mark_take) begin
        round_idx     <= round_idx + 1'b1;
        round_open    <= 1'b0;
        round_mask    <= {N_RES{1'b0}};
        beams_present <= {N_BEAM{1'b0}};
        seen_flags    <= seen_flags & ~clear_mask;
        gap_flags     <= gap_flags & ~clear_mask;
        blank_flags   <= blank_flags & ~clear_mask;
        last_time     <= rtq_time;
      end
    end
  end

  // ==========================================================================
  // Slot and tag credits
  // ==========================================================================
  wire [SLOT_CNT_W-1:0] slots_taken = first_take ? {{(SLOT_CNT_W - COUNT5_W) {1'b0}}, alloc_count} : {SLOT_CNT_W{1'b0}};
  wire [ TAG_CNT_W-1:0] tags_taken = mark_take ? {{(TAG_CNT_W - COUNT5_W) {1'b0}}, mark_jobs} : {TAG_CNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots <= JOB_SLOTS[SLOT_CNT_W-1:0];
      free_tags  <= JOB_TAGS[TAG_CNT_W-1:0];
    end else begin
      free_slots <= free_slots - slots_taken + {{(SLOT_CNT_W - 1) {1'b0}}, eng_slot_free};
      free_tags  <= free_tags - tags_taken + {{(TAG_CNT_W - 1) {1'b0}}, clu_tag_retire};
    end
  end

  // ==========================================================================
  // Running sums RAM, two banks by channel parity
  // ==========================================================================
  // Consecutive samples alternate banks. A write that meets a read on its
  // bank waits one cycle in the bank's hold register, and a beam and channel
  // return only once per round, long after their write-back.
  wire                  rd_bank_d0 = nrq_chan[0];
  wire [RAM_ADDR_W-1:0] rd_addr_d0 = {nrq_beam, nrq_chan[CHAN_W-1:1]};

  reg                   wr_en_d2;
  reg                   wr_bank_d2;
  reg  [RAM_ADDR_W-1:0] wr_addr_d2;
  wire [     ACC_W-1:0] wr_data_d2;

  reg  [           1:0] hold_wr_valid;
  reg  [RAM_ADDR_W-1:0] hold_wr_addr                                  [0:1];
  reg  [     ACC_W-1:0] hold_wr_data                                  [0:1];
  wire [     ACC_W-1:0] ram_rdata                                     [0:1];
  wire [           1:0] ram_rd;
  wire [           1:0] ram_wr;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      assign ram_rd[bank] = sample_take & (rd_bank_d0 == bank);
      assign ram_wr[bank] = wr_en_d2 & (wr_bank_d2 == bank);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) hold_wr_valid[bank] <= 1'b0;
        else hold_wr_valid[bank] <= ram_rd[bank] & ram_wr[bank];
      end

      always @(posedge clk) begin
        if (ram_rd[bank] && ram_wr[bank]) begin
          hold_wr_addr[bank] <= wr_addr_d2;
          hold_wr_data[bank] <= wr_data_d2;
        end
      end

      ovf_sram_sp #(
          .WIDTH(ACC_W),
          .DEPTH(RAM_DEPTH)
      ) u_sum_ram (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (ram_rd[bank] | ram_wr[bank] | hold_wr_valid[bank]),
          .we   (~ram_rd[bank] & (ram_wr[bank] | hold_wr_valid[bank])),
          .addr (ram_rd[bank] ? rd_addr_d0 : hold_wr_valid[bank] ? hold_wr_addr[bank] : wr_addr_d2),
          .wdata(hold_wr_valid[bank] ? hold_wr_data[bank] : wr_data_d2),
          .rdata(ram_rdata[bank])
      );
    end
  endgenerate

  // ==========================================================================
  // Stage d1: running sums
  // ==========================================================================
  reg               valid_d1;
  reg               mark_d1;
  reg [ BEAM_W-1:0] beam_d1;
  reg [ CHAN_W-1:0] chan_d1;
  reg [    Q_W-1:0] q_d1;
  // x1 keeps no running sum, so its fresh bit is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [  N_RES-1:0] fresh_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [  N_RES-1:0] wmask_d1;
  reg [SLOTS_W-1:0] slots_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      wmask_d1 <= {N_RES{1'b0}};
    end else begin
      valid_d1 <= nrq_take;
      wmask_d1 <= sample_take ? beat_wmask : {N_RES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (nrq_take) begin
      mark_d1  <= nrq_mark;
      beam_d1  <= nrq_beam;
      chan_d1  <= nrq_chan;
      q_d1     <= nrq_q;
      fresh_d1 <= fresh_s0;
      slots_d1 <= beat_slots;
    end
  end

  wire [ACC_W-1:0] word_d1 = ram_rdata[chan_d1[0]];
  wire [ACC_W-1:0] sums_d1;

  generate
    for (res_gen = 1; res_gen < N_RES; res_gen = res_gen + 1) begin : g_sum
      localparam integer WIDTH = acc_width(res_gen);
      localparam integer LSB = acc_lsb(res_gen);
      wire [WIDTH-1:0] previous = fresh_d1[res_gen] ? {WIDTH{1'b0}} : word_d1[LSB+:WIDTH];
      wire [WIDTH-1:0] sample_ext = {{res_gen{q_d1[Q_W-1]}}, q_d1};
      assign sums_d1[LSB+:WIDTH] = previous + sample_ext;
    end
  endgenerate

  // ==========================================================================
  // Stage d2: write-back and requantization
  // ==========================================================================
  reg               valid_d2;
  reg               mark_d2;
  reg [ BEAM_W-1:0] beam_d2;
  reg [ CHAN_W-1:0] chan_d2;
  reg [    Q_W-1:0] q_d2;
  reg [  ACC_W-1:0] sums_d2;
  reg [  N_RES-1:0] wmask_d2;
  reg [SLOTS_W-1:0] slots_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2 <= 1'b0;
      wr_en_d2 <= 1'b0;
      wmask_d2 <= {N_RES{1'b0}};
    end else begin
      valid_d2 <= valid_d1;
      wr_en_d2 <= valid_d1 & ~mark_d1;
      wmask_d2 <= wmask_d1;
    end
  end

  always @(posedge clk) begin
    if (valid_d1) begin
      mark_d2    <= mark_d1;
      beam_d2    <= beam_d1;
      chan_d2    <= chan_d1;
      q_d2       <= q_d1;
      sums_d2    <= sums_d1;
      slots_d2   <= slots_d1;
      wr_bank_d2 <= chan_d1[0];
      wr_addr_d2 <= {beam_d1, chan_d1[CHAN_W-1:1]};
    end
  end

  assign wr_data_d2 = sums_d2;

  wire [N_RES*Q_W-1:0] qres_d2;
  assign qres_d2[Q_W-1:0] = q_d2;

  generate
    for (res_gen = 1; res_gen < N_RES; res_gen = res_gen + 1) begin : g_requant
      localparam integer WIDTH = acc_width(res_gen);
      localparam integer LSB = acc_lsb(res_gen);
      localparam integer GAIN = (res_gen % 2 == 1) ? 181 : 128;
      localparam integer FRAC = 8 + (res_gen - 1) / 2;
      localparam integer PROD_W = WIDTH + 9;
      localparam integer ROUND = 1 << (FRAC - 1);
      localparam signed [PROD_W-1:0] GAIN_TERM = GAIN[PROD_W-1:0];
      localparam signed [PROD_W-1:0] ROUND_TERM = ROUND[PROD_W-1:0];
      wire [WIDTH-1:0] sum_field = sums_d2[LSB+:WIDTH];
      wire signed [PROD_W-1:0] sum_ext = {{(PROD_W - WIDTH) {sum_field[WIDTH-1]}}, sum_field};
      // Halves round away from zero. The gain is positive, so the sum's sign
      // is the product's.
      wire signed [PROD_W-1:0] half = ROUND_TERM - {{(PROD_W - 1) {1'b0}}, sum_field[WIDTH-1]};
      wire signed [PROD_W-1:0] scaled = (sum_ext * GAIN_TERM + half) >>> FRAC;
      assign qres_d2[res_gen*Q_W+:Q_W] = (scaled > $signed(
          {{(PROD_W - Q_W) {1'b0}}, Q_MAX}
      )) ? Q_MAX : (scaled < $signed(
          {{(PROD_W - Q_W) {1'b1}}, Q_MIN}
      )) ? Q_MIN : scaled[Q_W-1:0];
    end
  endgenerate

  // ==========================================================================
  // Stage d3: staging of job-buffer words per resolution
  // ==========================================================================
  reg                 valid_d3;
  reg                 mark_d3;
  reg [   BEAM_W-1:0] beam_d3;
  reg [   CHAN_W-1:0] chan_d3;
  reg [N_RES*Q_W-1:0] qres_d3;
  reg [    N_RES-1:0] wmask_d3;
  reg [  SLOTS_W-1:0] slots_d3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3 <= 1'b0;
      wmask_d3 <= {N_RES{1'b0}};
    end else begin
      valid_d3 <= valid_d2;
      wmask_d3 <= wmask_d2;
    end
  end

  always @(posedge clk) begin
    if (valid_d2) begin
      mark_d3  <= mark_d2;
      beam_d3  <= beam_d2;
      chan_d3  <= chan_d2;
      qres_d3  <= qres_d2;
      slots_d3 <= slots_d2;
    end
  end

  wire [          N_RES-1:0] hold_valid;
  wire [          N_RES-1:0] hold_pick;
  wire [     N_RES*JB_W-1:0] hold_data;
  wire [        SLOTS_W-1:0] hold_slot;
  wire [   N_RES*BEAM_W-1:0] hold_beam;
  wire [N_RES*JB_WORD_W-1:0] hold_word;
  wire [          N_RES-1:0] gate_en = res_en_act | wmask_d1 | wmask_d2 | wmask_d3 | hold_valid;

  wire [                3:0] lane_d3 = chan_d3[3:0];
  wire                       word_end_d3 = lane_d3 == 4'd15;

  generate
    for (res_gen = 0; res_gen < N_RES; res_gen = res_gen + 1) begin : g_stage
      wire                 gclk;
      // The last lane goes straight to the hold word.
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [     JB_W-1:0] stage_word;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [     JB_W-1:0] hold_word_data;
      reg                  hold_flag;
      reg  [   SLOT_W-1:0] hold_slot_reg;
      reg  [   BEAM_W-1:0] hold_beam_reg;
      reg  [JB_WORD_W-1:0] hold_word_reg;
      wire                 stage_write = valid_d3 & wmask_d3[res_gen];
      wire [      Q_W-1:0] q_in = qres_d3[res_gen*Q_W+:Q_W];

      ovf_clock_gate u_gate (
          .clk    (clk),
          .en     (gate_en[res_gen]),
          .test_en(test_en),
          .gclk   (gclk)
      );

      always @(posedge gclk) begin
        if (stage_write) stage_word[lane_d3*Q_W+:Q_W] <= q_in;
        if (stage_write && word_end_d3) begin
          hold_word_data <= {q_in, stage_word[JB_W-Q_W-1:0]};
          hold_slot_reg  <= slots_d3[res_gen*SLOT_W+:SLOT_W];
          hold_beam_reg  <= beam_d3;
          hold_word_reg  <= chan_d3[CHAN_W-1:4];
        end
      end

      always @(posedge gclk or negedge rst_n) begin
        if (!rst_n) hold_flag <= 1'b0;
        else if (stage_write && word_end_d3) hold_flag <= 1'b1;
        else if (hold_pick[res_gen]) hold_flag <= 1'b0;
      end

      assign hold_valid[res_gen] = hold_flag;
      assign hold_data[res_gen*JB_W+:JB_W] = hold_word_data;
      assign hold_slot[res_gen*SLOT_W+:SLOT_W] = hold_slot_reg;
      assign hold_beam[res_gen*BEAM_W+:BEAM_W] = hold_beam_reg;
      assign hold_word[res_gen*JB_WORD_W+:JB_WORD_W] = hold_word_reg;

      if (res_gen == 0) begin : g_first
        assign hold_pick[res_gen] = hold_flag;
      end else begin : g_next
        assign hold_pick[res_gen] = hold_flag & ~|hold_valid[res_gen-1:0];
      end
    end
  endgenerate

  // ==========================================================================
  // Job-buffer write port
  // ==========================================================================
  reg [JB_W-1:0] pick_data;
  reg [SLOT_W-1:0] pick_slot;
  reg [BEAM_W-1:0] pick_beam;
  reg [JB_WORD_W-1:0] pick_word;

  always @(*) begin : b_pick
    integer res_index;
    pick_data = {JB_W{1'b0}};
    pick_slot = {SLOT_W{1'b0}};
    pick_beam = {BEAM_W{1'b0}};
    pick_word = {JB_WORD_W{1'b0}};
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1) begin
      if (hold_pick[res_index]) begin
        pick_data = hold_data[res_index*JB_W+:JB_W];
        pick_slot = hold_slot[res_index*SLOT_W+:SLOT_W];
        pick_beam = hold_beam[res_index*BEAM_W+:BEAM_W];
        pick_word = hold_word[res_index*JB_WORD_W+:JB_WORD_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_jb_valid <= 1'b0;
    else dec_jb_valid <= |hold_valid;
  end

  always @(posedge clk) begin
    if (|hold_valid) begin
      dec_jb_slot <= pick_slot;
      dec_jb_beam <= pick_beam;
      dec_jb_word <= pick_word;
      dec_jb_data <= pick_data;
    end
  end

  // ==========================================================================
  // Job issue
  // ==========================================================================
  // A marker's jobs leave only after the marker has passed stage d3 and every
  // staged word has reached the job buffer, so a job never precedes its data.
  reg rec_arrived;
  reg [N_RES-1:0] rec_mask;
  reg rec_empty;
  reg rec_cfg;
  reg [RND_W-1:0] rec_rnd;
  reg [EPOCH_W-1:0] rec_epoch;
  reg [N_BEAM-1:0] rec_beams;
  reg [FLAGS_W-1:0] rec_gap;
  reg [FLAGS_W-1:0] rec_blank;
  reg [SLOTS_W-1:0] rec_slots;
  reg [TIME_W-1:0] rec_time;
  reg [TAG_W-1:0] tag_ptr;
  reg [TIME_W-1:0] time_table[0:JOB_TAGS-1];

  wire job_in_ready;
  // The queue's own count is left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JOB_CNT_W-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire issue_go = rec_busy & rec_arrived & ~|hold_valid & job_in_ready;

  // lowest resolution still to issue
  reg [N_RES-1:0] issue_onehot;
  reg [RES_W-1:0] issue_res;
  always @(*) begin : b_issue
    integer res_index;
    issue_onehot = {N_RES{1'b0}};
    issue_res    = {RES_W{1'b0}};
    for (res_index = N_RES - 1; res_index >= 0; res_index = res_index - 1) begin
      if (rec_mask[res_index]) begin
        issue_onehot = {{(N_RES - 1) {1'b0}}, 1'b1} << res_index;
        issue_res    = res_index[RES_W-1:0];
      end
    end
  end

  wire              issue_last = rec_empty | ((rec_mask & ~issue_onehot) == {N_RES{1'b0}});

  reg  [N_BEAM-1:0] issue_gap;
  reg  [N_BEAM-1:0] issue_blank;
  reg  [SLOT_W-1:0] issue_slot;
  always @(*) begin : b_issue_fields
    integer res_index;
    issue_gap   = {N_BEAM{1'b0}};
    issue_blank = {N_BEAM{1'b0}};
    issue_slot  = {SLOT_W{1'b0}};
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1) begin
      if (issue_onehot[res_index]) begin
        issue_gap   = rec_gap[res_index*N_BEAM+:N_BEAM];
        issue_blank = rec_blank[res_index*N_BEAM+:N_BEAM];
        issue_slot  = rec_slots[res_index*SLOT_W+:SLOT_W];
      end
    end
  end

  wire [N_BEAM-1:0] job_beams = rec_empty ? {N_BEAM{1'b0}} : rec_beams;
  wire [JOB_W-1:0] job_in = {
    job_beams == {N_BEAM{1'b0}} ? {SLOT_W{1'b0}} : issue_slot,
    rec_empty ? {RES_W{1'b0}} : issue_res,
    rec_rnd,
    tag_ptr,
    rec_epoch,
    job_beams,
    issue_blank & job_beams,
    issue_gap & job_beams,
    rec_cfg
  };

  // blank flags of the round, with the enable blank folded in
  reg [FLAGS_W-1:0] round_blank;
  always @(*) begin : b_round_blank
    integer res_index;
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1)
    round_blank[res_index*N_BEAM+:N_BEAM] = blank_flags[res_index*N_BEAM+:N_BEAM] | {N_BEAM{eff_need_blank[res_index]}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_busy    <= 1'b0;
      rec_arrived <= 1'b0;
      rec_mask    <= {N_RES{1'b0}};
      rec_empty   <= 1'b0;
      rec_cfg     <= 1'b0;
      tag_ptr     <= {TAG_W{1'b0}};
    end else begin
      if (mark_take) begin
        rec_busy    <= 1'b1;
        rec_arrived <= 1'b0;
        rec_mask    <= round_mark_take ? round_jobs : {N_RES{1'b0}};
        rec_empty   <= ~(round_mark_take & round_has_jobs);
        rec_cfg     <= cfg_mark_take;
      end else begin
        if (valid_d3 && mark_d3) rec_arrived <= 1'b1;
        if (issue_go) begin
          rec_mask <= rec_mask & ~issue_onehot;
          tag_ptr  <= tag_ptr + 1'b1;
          if (issue_last) rec_busy <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mark_take) begin
      rec_rnd   <= round_idx;
      rec_epoch <= nrq_epoch;
      rec_beams <= round_mark_take ? beams_present : {N_BEAM{1'b0}};
      rec_gap   <= gap_flags;
      rec_blank <= round_blank;
      rec_slots <= round_slots;
      rec_time  <= round_mark_take ? rtq_time : last_time;
    end
    if (issue_go) time_table[tag_ptr] <= rec_time;
  end

  assign dec_time = time_table[clu_time_tag];

  ovf_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_go),
      .in_ready(job_in_ready),
      .in_data(job_in),
      .out_valid(dec_job_valid),
      .out_ready(dec_job_ready),
      .out_data({
        dec_job_slot,
        dec_job_res,
        dec_job_rnd,
        dec_job_tag,
        dec_job_epoch,
        dec_job_beams,
        dec_job_blank,
        dec_job_gap,
        dec_job_cfg
      }),
      .count(job_count)
  );

endmodule
