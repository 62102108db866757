// ----------------------------------------------------------------------------
// ovf_mf.v: matched filter, per-trial statistics and S/N
// ----------------------------------------------------------------------------
module ovf_mf #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    test_en,
    eng_tr_valid,
    eng_tr_ready,
    eng_tr_mark,
    eng_tr_beam,
    eng_tr_trial,
    eng_tr_value,
    eng_tr_res,
    eng_tr_rnd,
    eng_tr_tag,
    eng_tr_epoch,
    eng_tr_warm,
    eng_tr_since_gap,
    cfg_plan_bank,
    cfg_beam_en,
    cfg_mf_ctrl,
    cfg_mf_var_min,
    cfg_thresh,
    win_wr_valid,
    win_wr_sel,
    win_wr_addr,
    win_wr_data,
    win_wr_bank,
    mf_valid,
    mf_ready,
    mf_mark,
    mf_beam,
    mf_trial,
    mf_res,
    mf_rnd,
    mf_tag,
    mf_epoch,
    mf_snr,
    mf_amp,
    mf_box,
    mf_live,
    mf_since_gap
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // Stage 0 holds the accepted trial, whose read request sits in the bank
  // registers of the history and statistics macros. Their data is registered
  // in stage 4 and the history row is written back from there, reaching the
  // macro port in stage 5. The statistics leave the update in stage 22 and
  // reach the port in stage 23. Both distances are odd, so with trials
  // alternating between the even and odd banks a write never meets a read
  // of ascending trials.
  localparam integer HIST_W = HIST_DEPTH * STATE_W;
  localparam integer STATS_W = MF_MEAN_W + MF_VAR_W + MF_HOLD_W;
  localparam integer ROWS = N_RES * N_DM / 2;
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer AGE_W = 13;
  localparam integer SETTLE_W = 12;
  localparam integer S_SEED = 1;
  localparam integer S_DATA = 4;
  localparam integer S_FACTOR = 5;
  localparam integer S_OUT = 18;
  localparam integer S_STATS = 22;
  localparam integer OUT_DEPTH = 24;
  localparam integer COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer PEND_W = $clog2(S_OUT + 2);
  localparam integer SLOTS = N_BEAM << RES_W;
  localparam integer SUM_W = STATE_W + 5;
  localparam [COUNT_W:0] OUT_LIMIT = OUT_DEPTH[COUNT_W:0];

  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_UPDATE = HIST_DEPTH[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_LIVE = BOX_MAX[AGE_W-1:0];
  localparam [RES_W-1:0] RES_COUNT = N_RES[RES_W-1:0];

  // trial fields carried to the output
  localparam integer SIDE_W = 1 + BEAM_W + DM_W + RES_W + RND_W + TAG_W + EPOCH_W + GAP_W + 1;
  // trial fields carried to the history write
  localparam integer TRIAL_W = 1 + BEAM_W + DM_W + STATE_W + RES_W + 3;
  // statistics write carried to stage 22
  localparam integer WR_W = 1 + BEAM_W + 1 + ROW_W;
  // output FIFO word
  localparam integer OUT_W = SIDE_W + SN_W + AMP_W + BOX_W;

  input clk;
  input rst_n;
  input test_en;
  input eng_tr_valid;
  output eng_tr_ready;
  input eng_tr_mark;
  input [BEAM_W-1:0] eng_tr_beam;
  input [DM_W-1:0] eng_tr_trial;
  input [STATE_W-1:0] eng_tr_value;
  input [RES_W-1:0] eng_tr_res;
  input [RND_W-1:0] eng_tr_rnd;
  input [TAG_W-1:0] eng_tr_tag;
  input [EPOCH_W-1:0] eng_tr_epoch;
  input eng_tr_warm;
  input [GAP_W-1:0] eng_tr_since_gap;
  input cfg_plan_bank;
  // Configuration registers are 32 bits wide and only their fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_beam_en;
  input [31:0] cfg_mf_ctrl;
  input [31:0] cfg_thresh;
  /* verilator lint_on UNUSEDSIGNAL */
  input [31:0] cfg_mf_var_min;
  input win_wr_valid;
  input [2:0] win_wr_sel;
  input [15:0] win_wr_addr;
  input [31:0] win_wr_data;
  input win_wr_bank;
  output mf_valid;
  input mf_ready;
  output mf_mark;
  output [BEAM_W-1:0] mf_beam;
  output [DM_W-1:0] mf_trial;
  output [RES_W-1:0] mf_res;
  output [RND_W-1:0] mf_rnd;
  output [TAG_W-1:0] mf_tag;
  output [EPOCH_W-1:0] mf_epoch;
  output [SN_W-1:0] mf_snr;
  output [AMP_W-1:0] mf_amp;
  output [BOX_W-1:0] mf_box;
  output mf_live;
  output [GAP_W-1:0] mf_since_gap;

  // ==========================================================================
  // Active configuration
  // ==========================================================================
  reg  [ EPOCH_W-1:0] mf_epoch_act;
  reg                 mf_bank_act;
  reg  [  N_BEAM-1:0] mf_beam_en_act;
  reg  [         3:0] mf_shift_act;
  reg  [         7:0] mf_clip_act;
  reg  [SETTLE_W-1:0] mf_settle_act;
  reg  [MF_VAR_W-1:0] mf_var_min_act;
  reg  [    SN_W-1:0] mf_cand_act;
  wire                mf_take;
  wire                mf_switch;
  wire [  N_BEAM-1:0] mf_awake;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_epoch_act   <= {EPOCH_W{1'b0}};
      mf_bank_act    <= 1'b0;
      mf_beam_en_act <= RST_BEAM_EN[N_BEAM-1:0];
      mf_shift_act   <= RST_MF_CTRL[MF_SHIFT_LSB+:4];
      mf_clip_act    <= RST_MF_CTRL[MF_CLIP_LSB+:8];
      mf_settle_act  <= RST_MF_CTRL[MF_SETTLE_LSB+:SETTLE_W];
      mf_var_min_act <= RST_MF_VAR_MIN;
      mf_cand_act    <= RST_THRESH[THR_CAND_LSB+:SN_W];
    end else if (mf_take && mf_switch) begin
      mf_epoch_act   <= eng_tr_epoch;
      mf_bank_act    <= cfg_plan_bank;
      mf_beam_en_act <= cfg_beam_en[N_BEAM-1:0];
      mf_shift_act   <= cfg_mf_ctrl[MF_SHIFT_LSB+:4];
      mf_clip_act    <= cfg_mf_ctrl[MF_CLIP_LSB+:8];
      mf_settle_act  <= cfg_mf_ctrl[MF_SETTLE_LSB+:SETTLE_W];
      mf_var_min_act <= cfg_mf_var_min;
      mf_cand_act    <= cfg_thresh[THR_CAND_LSB+:SN_W];
    end
  end

  assign mf_switch = (eng_tr_epoch != mf_epoch_act);

  // A beam wakes as soon as the pending copy enables it, so its macros are
  // up long before its first trial, and sleeps once both copies disable it.
  assign mf_awake  = mf_beam_en_act | cfg_beam_en[N_BEAM-1:0];

  // ==========================================================================
  // Pipeline occupancy and input handshake
  // ==========================================================================
  reg  [  S_STATS:0] mf_vld_pipe;
  reg  [ SIDE_W-1:0] mf_side_pipe     [  0:S_OUT];
  reg  [   WR_W-1:0] mf_wr_pipe       [0:S_STATS];
  reg  [ PEND_W-1:0] mf_pending;
  wire [COUNT_W-1:0] mf_fifo_count;
  // The credit keeps room for every trial in flight. in_ready is checked by
  // the bound assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               mf_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               mf_credit;
  wire               mf_drain_wait;
  wire               mf_collide;
  wire               mf_push;

  assign mf_push = mf_vld_pipe[S_OUT];

  // Credit counts every trial between the input and the FIFO, because the
  // fixed-latency pipeline cannot stop for a full FIFO.
  assign mf_credit = ({{(COUNT_W + 1 - PEND_W) {1'b0}}, mf_pending} +
                      {1'b0, mf_fifo_count}) < OUT_LIMIT;

  // A new epoch enters only into an empty pipeline, because later stages
  // read the active shift, clip, floor and threshold.
  assign mf_drain_wait = mf_switch & (|mf_vld_pipe);

  assign eng_tr_ready = mf_credit & ~mf_drain_wait & ~mf_collide;
  assign mf_take = eng_tr_valid & eng_tr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_pending <= {PEND_W{1'b0}};
    end else begin
      case ({
        mf_take, mf_push
      })
        2'b10:   mf_pending <= mf_pending + 1'b1;
        2'b01:   mf_pending <= mf_pending - 1'b1;
        default: mf_pending <= mf_pending;
      endcase
    end
  end

  // ==========================================================================
  // Stream state: seeded flag and age since the seed
  // ==========================================================================
  wire                   mf_step_start;
  wire                   mf_cur_seeded;
  wire [      AGE_W-1:0] mf_cur_age;
  reg                    mf_new_seeded;
  reg  [      AGE_W-1:0] mf_new_age;
  reg                    mf_new_seed;
  reg                    mf_new_update;
  reg                    mf_step_warm;
  reg                    mf_step_seed;
  reg                    mf_step_update;
  wire                   mf_in_warm;
  wire                   mf_in_seed;
  wire                   mf_in_update;
  wire [     N_BEAM-1:0] mf_beam_clk;
  wire [      SLOTS-1:0] mf_seeded_flat;
  wire [      SLOTS-1:0] mf_due_flat;
  wire [SLOTS*AGE_W-1:0] mf_age_flat;
  wire                   mf_cur_due;
  wire                   mf_res_ok;

  assign mf_res_ok     = (eng_tr_res < RES_COUNT);
  assign mf_step_start = ~eng_tr_mark & (eng_tr_trial == {DM_W{1'b0}}) & mf_res_ok;

  genvar beam;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_stream
      ovf_clock_gate u_gate (
          .clk    (clk),
          .en     (mf_awake[beam]),
          .test_en(test_en),
          .gclk   (mf_beam_clk[beam])
      );

      reg [      N_RES-1:0] mf_seeded;
      reg [N_RES*AGE_W-1:0] mf_age;

      // Only trial 0 of a valid resolution writes, so the index is in range.
      always @(posedge mf_beam_clk[beam] or negedge rst_n) begin
        if (!rst_n) begin
          mf_seeded <= {N_RES{1'b0}};
          mf_age    <= {(N_RES * AGE_W) {1'b0}};
        end else if (mf_take && mf_step_start && (eng_tr_beam == beam)) begin
          mf_seeded[eng_tr_res]           <= mf_new_seeded;
          mf_age[eng_tr_res*AGE_W+:AGE_W] <= mf_new_age;
        end
      end

      // The next step of a stream updates its statistics when the age has
      // reached HIST_DEPTH - 1. The flag is formed from the registered ages,
      // so the incoming trial selects one bit instead of an age to compare.
      genvar res;
      for (res = 0; res < (1 << RES_W); res = res + 1) begin : g_due
        if (res < N_RES) begin : g_stream_due
          assign mf_due_flat[(beam<<RES_W)+res] = (mf_age[res*AGE_W+:AGE_W] >= AGE_UPDATE - 1'b1);
        end else begin : g_unused_due
          assign mf_due_flat[(beam<<RES_W)+res] = 1'b0;
        end
      end

      assign mf_seeded_flat[(beam<<RES_W)+:(1<<RES_W)] = {
        {((1 << RES_W) - N_RES) {1'b0}}, mf_seeded
      };
      assign mf_age_flat[(beam<<RES_W)*AGE_W+:(AGE_W<<RES_W)] = {
        {(((1 << RES_W) - N_RES) * AGE_W) {1'b0}}, mf_age
      };
    end
  endgenerate

  // state of the incoming trial's stream
  assign mf_cur_seeded = mf_seeded_flat[{eng_tr_beam, eng_tr_res}];
  assign mf_cur_age    = mf_age_flat[{eng_tr_beam, eng_tr_res}*AGE_W+:AGE_W];
  assign mf_cur_due    = mf_due_flat[{eng_tr_beam, eng_tr_res}];

  // step flags, decided at trial 0
  always @(*) begin
    mf_new_seeded = 1'b0;
    mf_new_age    = mf_cur_age;
    mf_new_seed   = 1'b0;
    mf_new_update = 1'b0;
    if (eng_tr_warm) begin
      mf_new_seeded = 1'b1;
      if (!mf_cur_seeded) begin
        mf_new_age  = {AGE_W{1'b0}};
        mf_new_seed = 1'b1;
      end else begin
        mf_new_age    = (mf_cur_age == AGE_MAX) ? AGE_MAX : mf_cur_age + 1'b1;
        mf_new_update = mf_cur_due;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_step_warm   <= 1'b0;
      mf_step_seed   <= 1'b0;
      mf_step_update <= 1'b0;
    end else if (mf_take && mf_step_start) begin
      mf_step_warm   <= eng_tr_warm;
      mf_step_seed   <= mf_new_seed;
      mf_step_update <= mf_new_update;
    end
  end

  assign mf_in_warm   = mf_step_start ? eng_tr_warm : mf_step_warm;
  assign mf_in_seed   = mf_step_start ? mf_new_seed : mf_step_seed;
  assign mf_in_update = mf_step_start ? mf_new_update : mf_step_update;

  // ==========================================================================
  // Live flag, decided in stage 0
  // ==========================================================================
  // The live test compares the stream's new age with BOX_MAX + MF_SETTLE
  // from registers, off the path from the trial inputs. The active settle
  // count already holds the trial's epoch, because a new epoch is taken in
  // with its first trial.
  reg              mf_live_mark_s0;
  reg              mf_start_s0;
  reg              mf_aged_s0;
  reg  [AGE_W-1:0] mf_age_s0;
  reg              mf_step_live;
  wire [  AGE_W:0] mf_live_age;
  wire             mf_live_first_s0;
  wire             mf_live_s0;

  always @(posedge clk) begin
    if (mf_take) begin
      mf_live_mark_s0 <= eng_tr_mark;
      mf_start_s0 <= mf_step_start;
      mf_aged_s0 <= eng_tr_warm & mf_cur_seeded;
      mf_age_s0 <= mf_new_age;
    end
  end

  assign mf_live_age = {1'b0, AGE_LIVE} + {{(AGE_W + 1 - SETTLE_W) {1'b0}}, mf_settle_act};
  assign mf_live_first_s0 = mf_aged_s0 & ({1'b0, mf_age_s0} >= mf_live_age);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_step_live <= 1'b0;
    end else if (mf_vld_pipe[0] && mf_start_s0) begin
      mf_step_live <= mf_live_first_s0;
    end
  end

  assign mf_live_s0 = ~mf_live_mark_s0 & (mf_start_s0 ? mf_live_first_s0 : mf_step_live);

  // ==========================================================================
  // Stages 0 to 4: accepted trial
  // ==========================================================================
  reg     [TRIAL_W-1:0] mf_step_pipe[0:S_DATA];
  wire    [  ROW_W-1:0] mf_in_row;
  wire                  mf_rd_valid;
  integer               stage;
  integer               side_stage;

  assign mf_in_row   = {eng_tr_res[ROW_W-DM_W:0], eng_tr_trial[DM_W-1:1]};
  assign mf_rd_valid = mf_take & ~eng_tr_mark & mf_in_warm & mf_res_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_pipe <= {(S_STATS + 1) {1'b0}};
    end else begin
      mf_vld_pipe <= {mf_vld_pipe[S_STATS-1:0], mf_take};
    end
  end

  always @(posedge clk) begin
    if (mf_take) begin
      mf_step_pipe[0] <= {
        eng_tr_mark,
        eng_tr_beam,
        eng_tr_trial,
        eng_tr_value,
        eng_tr_res,
        mf_in_warm & mf_res_ok,
        mf_in_seed,
        mf_in_update
      };
    end
    for (stage = 1; stage <= S_DATA; stage = stage + 1) begin
      mf_step_pipe[stage] <= mf_step_pipe[stage-1];
    end
  end

  always @(posedge clk) begin
    mf_side_pipe[0] <= {
      eng_tr_mark,
      eng_tr_beam,
      eng_tr_trial,
      eng_tr_res,
      eng_tr_rnd,
      eng_tr_tag,
      eng_tr_epoch,
      eng_tr_since_gap,
      1'b0
    };
    mf_wr_pipe[0] <= {
      ~eng_tr_mark & mf_in_warm & mf_res_ok & (mf_in_seed | mf_in_update),
      eng_tr_beam,
      eng_tr_trial[0],
      mf_in_row
    };
    mf_side_pipe[1] <= {mf_side_pipe[0][SIDE_W-1:1], mf_live_s0};
    for (side_stage = 2; side_stage <= S_OUT; side_stage = side_stage + 1) begin
      mf_side_pipe[side_stage] <= mf_side_pipe[side_stage-1];
    end
    for (side_stage = 1; side_stage <= S_STATS; side_stage = side_stage + 1) begin
      mf_wr_pipe[side_stage] <= mf_wr_pipe[side_stage-1];
    end
  end

  // stage fields
  wire               mf_mark_s1;
  wire [   DM_W-1:0] mf_trial_s1;
  wire               mf_warm_s1;
  wire               mf_seed_s1;
  wire               mf_mark_s4;
  wire [ BEAM_W-1:0] mf_beam_s4;
  wire [   DM_W-1:0] mf_trial_s4;
  wire [STATE_W-1:0] mf_value_s4;
  wire [  RES_W-1:0] mf_res_s4;
  wire               mf_warm_s4;
  wire               mf_seed_s4;
  wire               mf_update_s4;
  wire               mf_use_s4;
  wire [  ROW_W-1:0] mf_row_s4;
  // The stage 1 copy supplies only the seed request.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRIAL_W-1:0] mf_step_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mf_step_s1 = mf_step_pipe[S_SEED];
  assign mf_mark_s1 = mf_step_s1[TRIAL_W-1];
  assign mf_trial_s1 = mf_step_s1[TRIAL_W-2-BEAM_W-:DM_W];
  assign mf_warm_s1 = mf_step_s1[2];
  assign mf_seed_s1 = mf_step_s1[1];
  assign {mf_mark_s4, mf_beam_s4, mf_trial_s4, mf_value_s4, mf_res_s4, mf_warm_s4, mf_seed_s4,
          mf_update_s4} = mf_step_pipe[S_DATA];
  assign mf_use_s4 = mf_vld_pipe[S_DATA] & ~mf_mark_s4 & mf_warm_s4;
  assign mf_row_s4 = {mf_res_s4[ROW_W-DM_W:0], mf_trial_s4[DM_W-1:1]};

  // ==========================================================================
  // Collision check
  // ==========================================================================
  // The incoming trial's read loads the bank registers at the same edge as
  // the history write of stage 4 and the statistics write of stage 22. It
  // waits when either targets its bank, which happens only after a bubble.
  wire              mf_wr_s22;
  wire [BEAM_W-1:0] mf_wr_beam_s22;
  wire              mf_wr_odd_s22;
  wire [ ROW_W-1:0] mf_wr_row_s22;

  assign mf_wr_s22 = mf_vld_pipe[S_STATS] & mf_wr_pipe[S_STATS][WR_W-1];
  assign mf_wr_beam_s22 = mf_wr_pipe[S_STATS][WR_W-2-:BEAM_W];
  assign mf_wr_odd_s22 = mf_wr_pipe[S_STATS][ROW_W];
  assign mf_wr_row_s22 = mf_wr_pipe[S_STATS][ROW_W-1:0];

  assign mf_collide = ~eng_tr_mark & (
      (mf_use_s4 & (mf_beam_s4 == eng_tr_beam) & (mf_trial_s4[0] == eng_tr_trial[0])) |
      (mf_wr_s22 & (mf_wr_beam_s22 == eng_tr_beam) & (mf_wr_odd_s22 == eng_tr_trial[0])));

  // ==========================================================================
  // History and statistics macros
  // ==========================================================================
  wire [   HIST_W-1:0] mf_hist_s4;
  wire [  STATS_W-1:0] mf_stats_s4;
  wire [   HIST_W-1:0] mf_hist_next_s4;
  wire [MF_MEAN_W-1:0] mf_mean_new_s22;
  wire [ MF_VAR_W-1:0] mf_var_new_s22;
  wire [MF_HOLD_W-1:0] mf_hold_new_s22;

  assign mf_hist_next_s4 = {mf_hist_s4[HIST_W-STATE_W-1:0], mf_value_s4};

  ovf_mf_ram #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .ram_awake     (mf_awake),
      .rd_valid      (mf_rd_valid),
      .rd_beam       (eng_tr_beam),
      .rd_odd        (eng_tr_trial[0]),
      .rd_row        (mf_in_row),
      .hist_wr_valid (mf_use_s4),
      .hist_wr_beam  (mf_beam_s4),
      .hist_wr_odd   (mf_trial_s4[0]),
      .hist_wr_row   (mf_row_s4),
      .hist_wr_data  (mf_hist_next_s4),
      .stats_wr_valid(mf_wr_s22),
      .stats_wr_beam (mf_wr_beam_s22),
      .stats_wr_odd  (mf_wr_odd_s22),
      .stats_wr_row  (mf_wr_row_s22),
      .stats_wr_data ({mf_mean_new_s22, mf_var_new_s22, mf_hold_new_s22}),
      .hist_rdata    (mf_hist_s4),
      .stats_rdata   (mf_stats_s4)
  );

  // ==========================================================================
  // Seed and factor tables
  // ==========================================================================
  // Factors are read on every update step, live or not, because the hold-off
  // compares the S/N from the first update on.
  reg  [           DM_W-1:0] mf_trial_s5;
  reg                        mf_score_s5;
  wire [       MF_VAR_W-1:0] mf_seed_var_s4;
  wire [N_BOX*MF_FACT_W-1:0] mf_factors_s8;

  always @(posedge clk) begin
    mf_trial_s5 <= mf_trial_s4;
    mf_score_s5 <= mf_use_s4 & mf_update_s4;
  end

  ovf_mf_tables #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .tab_bank       (mf_bank_act),
      .seed_rd_valid  (mf_vld_pipe[S_SEED] & ~mf_mark_s1 & mf_warm_s1 & mf_seed_s1),
      .seed_rd_trial  (mf_trial_s1),
      .factor_rd_valid(mf_vld_pipe[S_FACTOR] & mf_score_s5),
      .factor_rd_trial(mf_trial_s5),
      .win_wr_valid   (win_wr_valid),
      .win_wr_sel     (win_wr_sel),
      .win_wr_addr    (win_wr_addr),
      .win_wr_data    (win_wr_data),
      .win_wr_bank    (win_wr_bank),
      .seed_var       (mf_seed_var_s4),
      .factors        (mf_factors_s8)
  );

  // ==========================================================================
  // Statistics as seen by the step
  // ==========================================================================
  // The seed step starts from mean 0, the plan's variance and no hold-off.
  wire [MF_MEAN_W-1:0] mf_mean_s4;
  wire [ MF_VAR_W-1:0] mf_var_s4;
  wire [MF_HOLD_W-1:0] mf_hold_s4;

  assign mf_mean_s4 = mf_seed_s4 ? {MF_MEAN_W{1'b0}} : mf_stats_s4[STATS_W-1-:MF_MEAN_W];
  assign mf_var_s4  = mf_seed_s4 ? mf_seed_var_s4 : mf_stats_s4[MF_HOLD_W+:MF_VAR_W];
  assign mf_hold_s4 = mf_seed_s4 ? {MF_HOLD_W{1'b0}} : mf_stats_s4[MF_HOLD_W-1:0];

  // ==========================================================================
  // Box sums, statistics and S/N
  // ==========================================================================
  wire [N_BOX*SUM_W-1:0] mf_sums_s7;
  wire [ RSQ_MANT_W-1:0] mf_mant_s10;
  wire [RSQ_SHIFT_W-1:0] mf_shift_s10;
  wire [       SN_W-1:0] mf_best_s18;
  wire [      AMP_W-1:0] mf_best_amp_s18;
  wire [      BOX_W-1:0] mf_best_box_s18;

  ovf_mf_box #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_box (
      .clk      (clk),
      .box_value(mf_value_s4),
      .box_hist (mf_hist_s4),
      .box_sums (mf_sums_s7)
  );

  ovf_mf_stats #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .st_valid   (mf_use_s4),
      .st_update  (mf_update_s4),
      .st_mean    (mf_mean_s4),
      .st_var     (mf_var_s4),
      .st_oldest  (mf_hist_s4[HIST_W-1-:STATE_W]),
      .st_hold    (mf_hold_s4),
      .st_best    (mf_best_s18),
      .cfg_shift  (mf_shift_act),
      .cfg_clip   (mf_clip_act),
      .cfg_var_min(mf_var_min_act),
      .cfg_cand   (mf_cand_act),
      .st_mant    (mf_mant_s10),
      .st_shift   (mf_shift_s10),
      .st_mean_out(mf_mean_new_s22),
      .st_var_out (mf_var_new_s22),
      .st_hold_out(mf_hold_new_s22)
  );

  ovf_mf_snr #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_snr (
      .clk        (clk),
      .sn_sums    (mf_sums_s7),
      .sn_mean    (mf_mean_s4),
      .sn_mant    (mf_mant_s10),
      .sn_shift   (mf_shift_s10),
      .sn_factors (mf_factors_s8),
      .sn_best    (mf_best_s18),
      .sn_best_amp(mf_best_amp_s18),
      .sn_best_box(mf_best_box_s18)
  );

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  // S/N, amplitude and width are zero while the stream is not live, so
  // history from before the seed never leaves the unit.
  wire             mf_live_s18;
  wire [OUT_W-1:0] mf_out_in;
  wire             mf_fifo_valid;
  wire             mf_head_free;
  wire [OUT_W-1:0] mf_fifo_data;

  assign mf_live_s18 = mf_side_pipe[S_OUT][0];
  assign mf_out_in = {
    mf_side_pipe[S_OUT],
    mf_live_s18 ? mf_best_s18 : {SN_W{1'b0}},
    mf_live_s18 ? mf_best_amp_s18 : {AMP_W{1'b0}},
    mf_live_s18 ? mf_best_box_s18 : {BOX_W{1'b0}}
  };

  ovf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mf_push),
      .in_ready (mf_fifo_in_ready),
      .in_data  (mf_out_in),
      .out_valid(mf_fifo_valid),
      .out_ready(mf_head_free),
      .out_data (mf_fifo_data),
      .count    (mf_fifo_count)
  );

  // ==========================================================================
  // Output head register
  // ==========================================================================
  // The FIFO's read multiplexer ends at this register, so the peak finder's
  // first stage starts at a flop. The head adds one word of room that the
  // credit does not count.
  reg             mf_head_valid;
  reg [OUT_W-1:0] mf_head_data;

  assign mf_head_free = ~mf_head_valid | mf_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_head_valid <= 1'b0;
    end else if (mf_head_free) begin
      mf_head_valid <= mf_fifo_valid;
    end
  end

  always @(posedge clk) begin
    if (mf_head_free && mf_fifo_valid) begin
      mf_head_data <= mf_fifo_data;
    end
  end

  assign mf_valid = mf_head_valid;
  assign {mf_mark, mf_beam, mf_trial, mf_res, mf_rnd, mf_tag, mf_epoch, mf_since_gap, mf_live,
          mf_snr, mf_amp, mf_box} = mf_head_data;

endmodule
