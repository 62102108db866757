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
    mf_box,
    mf_live,
    mf_since_gap
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // Stage 0 holds the accepted trial and reads the history. The history row
  // is written back in stage 1 and the statistics in stage 21. Both distances
  // are odd, so with trials alternating between the even and odd banks a
  // write never meets a read of ascending trials.
  localparam integer HIST_W = HIST_DEPTH * STATE_W;
  localparam integer STATS_W = MF_MEAN_W + MF_VAR_W;
  localparam integer SUM_W = STATE_W + 5;
  localparam integer ROWS = N_RES * N_DM / 2;
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer AGE_W = 13;
  localparam integer SETTLE_W = 12;
  localparam integer S_FACTOR = 7;
  localparam integer S_OUT = 16;
  localparam integer S_WRITE = 21;
  localparam integer OUT_DEPTH = 24;
  localparam integer COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer PEND_W = $clog2(S_OUT + 2);
  localparam [2:0] WIN_SEL_SEED = 3'd2;
  localparam [2:0] WIN_SEL_FACTOR = 3'd3;
  localparam [3:0] WIDTH_COUNT = N_BOX[3:0];
  localparam [COUNT_W:0] OUT_LIMIT = OUT_DEPTH[COUNT_W:0];

  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_UPDATE = HIST_DEPTH[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_LIVE = BOX_MAX[AGE_W-1:0];
  localparam [RES_W-1:0] RES_COUNT = N_RES[RES_W-1:0];

  // trial fields carried to the output
  localparam integer SIDE_W = 1 + BEAM_W + DM_W + RES_W + RND_W + TAG_W + EPOCH_W + GAP_W + 1;
  // statistics write carried to stage 21
  localparam integer WR_W = 1 + BEAM_W + 1 + ROW_W;
  // output FIFO word
  localparam integer OUT_W = SIDE_W + SN_W + BOX_W;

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
  wire                mf_take;
  wire                mf_switch;
  wire [SETTLE_W-1:0] mf_settle_now;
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
    end else if (mf_take && mf_switch) begin
      mf_epoch_act   <= eng_tr_epoch;
      mf_bank_act    <= cfg_plan_bank;
      mf_beam_en_act <= cfg_beam_en[N_BEAM-1:0];
      mf_shift_act   <= cfg_mf_ctrl[MF_SHIFT_LSB+:4];
      mf_clip_act    <= cfg_mf_ctrl[MF_CLIP_LSB+:8];
      mf_settle_act  <= cfg_mf_ctrl[MF_SETTLE_LSB+:SETTLE_W];
      mf_var_min_act <= cfg_mf_var_min;
    end
  end

  assign mf_switch     = (eng_tr_epoch != mf_epoch_act);
  assign mf_settle_now = mf_switch ? cfg_mf_ctrl[MF_SETTLE_LSB+:SETTLE_W] : mf_settle_act;

  // A beam wakes as soon as the pending copy enables it, so its macros are
  // up long before its first trial, and sleeps once both copies disable it.
  assign mf_awake      = mf_beam_en_act | cfg_beam_en[N_BEAM-1:0];

  // ==========================================================================
  // Pipeline occupancy and input handshake
  // ==========================================================================
  reg  [  S_WRITE:0] mf_vld_pipe;
  reg  [ SIDE_W-1:0] mf_side_pipe     [  0:S_OUT];
  reg  [   WR_W-1:0] mf_wr_pipe       [0:S_WRITE];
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
  // read the active shift, clip and floor.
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
  wire                          mf_step_start;
  wire                          mf_cur_seeded;
  wire [             AGE_W-1:0] mf_cur_age;
  reg                           mf_new_seeded;
  reg  [             AGE_W-1:0] mf_new_age;
  reg                           mf_new_seed;
  reg                           mf_new_update;
  reg                           mf_new_live;
  reg                           mf_step_warm;
  reg                           mf_step_seed;
  reg                           mf_step_update;
  reg                           mf_step_live;
  wire                          mf_in_warm;
  wire                          mf_in_seed;
  wire                          mf_in_update;
  wire                          mf_in_live;
  wire [            N_BEAM-1:0] mf_beam_clk;
  wire [      N_BEAM*N_RES-1:0] mf_seeded_flat;
  wire [N_BEAM*N_RES*AGE_W-1:0] mf_age_flat;
  wire [               AGE_W:0] mf_live_age;
  wire                          mf_res_ok;

  assign mf_res_ok     = (eng_tr_res < RES_COUNT);
  assign mf_step_start = ~eng_tr_mark & (eng_tr_trial == {DM_W{1'b0}}) & mf_res_ok;
  assign mf_live_age   = {1'b0, AGE_LIVE} + {{(AGE_W + 1 - SETTLE_W) {1'b0}}, mf_settle_now};

  genvar beam;
  genvar res;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_stream
      ovf_clock_gate u_gate (
          .clk    (clk),
          .en     (mf_awake[beam]),
          .test_en(test_en),
          .gclk   (mf_beam_clk[beam])
      );

      for (res = 0; res < N_RES; res = res + 1) begin : g_res
        reg             mf_seeded;
        reg [AGE_W-1:0] mf_age;

        always @(posedge mf_beam_clk[beam] or negedge rst_n) begin
          if (!rst_n) begin
            mf_seeded <= 1'b0;
            mf_age    <= {AGE_W{1'b0}};
          end else if (mf_take && mf_step_start && (eng_tr_beam == beam) && (eng_tr_res == res)) begin
            mf_seeded <= mf_new_seeded;
            mf_age    <= mf_new_age;
          end
        end

        assign mf_seeded_flat[beam*N_RES+res] = mf_seeded;
        assign mf_age_flat[(beam*N_RES+res)*AGE_W+:AGE_W] = mf_age;
      end
    end
  endgenerate

  // state of the incoming trial's stream
  reg                 mf_sel_seeded;
  reg     [AGE_W-1:0] mf_sel_age;
  integer             sel_beam;
  integer             sel_res;

  always @(*) begin
    mf_sel_seeded = 1'b0;
    mf_sel_age    = {AGE_W{1'b0}};
    for (sel_beam = 0; sel_beam < N_BEAM; sel_beam = sel_beam + 1) begin
      for (sel_res = 0; sel_res < N_RES; sel_res = sel_res + 1) begin
        if ((eng_tr_beam == sel_beam[BEAM_W-1:0]) && (eng_tr_res == sel_res[RES_W-1:0])) begin
          mf_sel_seeded = mf_seeded_flat[sel_beam*N_RES+sel_res];
          mf_sel_age    = mf_age_flat[(sel_beam*N_RES+sel_res)*AGE_W+:AGE_W];
        end
      end
    end
  end

  assign mf_cur_seeded = mf_sel_seeded;
  assign mf_cur_age    = mf_sel_age;

  // step flags, decided at trial 0
  always @(*) begin
    mf_new_seeded = 1'b0;
    mf_new_age    = mf_cur_age;
    mf_new_seed   = 1'b0;
    mf_new_update = 1'b0;
    mf_new_live   = 1'b0;
    if (eng_tr_warm) begin
      mf_new_seeded = 1'b1;
      if (!mf_cur_seeded) begin
        mf_new_age  = {AGE_W{1'b0}};
        mf_new_seed = 1'b1;
      end else begin
        mf_new_age    = (mf_cur_age == AGE_MAX) ? AGE_MAX : mf_cur_age + 1'b1;
        mf_new_update = (mf_new_age >= AGE_UPDATE);
        mf_new_live   = ({1'b0, mf_new_age} >= mf_live_age);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_step_warm   <= 1'b0;
      mf_step_seed   <= 1'b0;
      mf_step_update <= 1'b0;
      mf_step_live   <= 1'b0;
    end else if (mf_take && mf_step_start) begin
      mf_step_warm   <= eng_tr_warm;
      mf_step_seed   <= mf_new_seed;
      mf_step_update <= mf_new_update;
      mf_step_live   <= mf_new_live;
    end
  end

  assign mf_in_warm   = mf_step_start ? eng_tr_warm : mf_step_warm;
  assign mf_in_seed   = mf_step_start ? mf_new_seed : mf_step_seed;
  assign mf_in_update = mf_step_start ? mf_new_update : mf_step_update;
  assign mf_in_live   = mf_step_start ? mf_new_live : mf_step_live;

  // ==========================================================================
  // Stage 0: accepted trial
  // ==========================================================================
  reg                   mf_mark_s0;
  reg     [ BEAM_W-1:0] mf_beam_s0;
  reg     [   DM_W-1:0] mf_trial_s0;
  reg     [STATE_W-1:0] mf_value_s0;
  reg     [  RES_W-1:0] mf_res_s0;
  reg                   mf_warm_s0;
  reg                   mf_seed_s0;
  reg                   mf_update_s0;
  reg                   mf_live_s0;
  wire                  mf_use_s0;
  wire    [  ROW_W-1:0] mf_row_s0;
  integer               stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_pipe <= {(S_WRITE + 1) {1'b0}};
    end else begin
      mf_vld_pipe <= {mf_vld_pipe[S_WRITE-1:0], mf_take};
    end
  end

  always @(posedge clk) begin
    if (mf_take) begin
      mf_mark_s0   <= eng_tr_mark;
      mf_beam_s0   <= eng_tr_beam;
      mf_trial_s0  <= eng_tr_trial;
      mf_value_s0  <= eng_tr_value;
      mf_res_s0    <= eng_tr_res;
      mf_warm_s0   <= mf_in_warm & mf_res_ok;
      mf_seed_s0   <= mf_in_seed;
      mf_update_s0 <= mf_in_update;
      mf_live_s0   <= mf_in_live;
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
      mf_in_live & ~eng_tr_mark
    };
    mf_wr_pipe[0] <= {
      ~eng_tr_mark & mf_in_warm & mf_res_ok & (mf_in_seed | mf_in_update),
      eng_tr_beam,
      eng_tr_trial[0],
      eng_tr_res[ROW_W-DM_W:0],
      eng_tr_trial[DM_W-1:1]
    };
    for (stage = 1; stage <= S_OUT; stage = stage + 1) begin
      mf_side_pipe[stage] <= mf_side_pipe[stage-1];
    end
    for (stage = 1; stage <= S_WRITE; stage = stage + 1) begin
      mf_wr_pipe[stage] <= mf_wr_pipe[stage-1];
    end
  end

  assign mf_use_s0 = mf_vld_pipe[0] & ~mf_mark_s0 & mf_warm_s0;
  assign mf_row_s0 = {mf_res_s0[ROW_W-DM_W:0], mf_trial_s0[DM_W-1:1]};

  // ==========================================================================
  // Stage 1: history and statistics out of the macros
  // ==========================================================================
  reg                  mf_mark_s1;
  reg  [   BEAM_W-1:0] mf_beam_s1;
  reg  [     DM_W-1:0] mf_trial_s1;
  reg  [  STATE_W-1:0] mf_value_s1;
  reg  [    RES_W-1:0] mf_res_s1;
  reg                  mf_warm_s1;
  reg                  mf_seed_s1;
  reg                  mf_update_s1;
  wire                 mf_use_s1;
  wire [    ROW_W-1:0] mf_row_s1;
  wire [   HIST_W-1:0] mf_hist_s1;
  wire [  STATS_W-1:0] mf_stats_s1;
  wire [MF_MEAN_W-1:0] mf_mean_s1;
  wire [ MF_VAR_W-1:0] mf_var_s1;
  wire [ MF_VAR_W-1:0] mf_seed_var_s1;
  wire [   HIST_W-1:0] mf_hist_next_s1;

  always @(posedge clk) begin
    mf_mark_s1   <= mf_mark_s0;
    mf_beam_s1   <= mf_beam_s0;
    mf_trial_s1  <= mf_trial_s0;
    mf_value_s1  <= mf_value_s0;
    mf_res_s1    <= mf_res_s0;
    mf_warm_s1   <= mf_warm_s0;
    mf_seed_s1   <= mf_seed_s0;
    mf_update_s1 <= mf_update_s0;
  end

  assign mf_use_s1       = mf_vld_pipe[1] & ~mf_mark_s1 & mf_warm_s1;
  assign mf_row_s1       = {mf_res_s1[ROW_W-DM_W:0], mf_trial_s1[DM_W-1:1]};
  assign mf_hist_next_s1 = {mf_hist_s1[HIST_W-STATE_W-1:0], mf_value_s1};

  // The seed step starts from mean 0 and the plan's variance.
  assign mf_mean_s1      = mf_seed_s1 ? {MF_MEAN_W{1'b0}} : mf_stats_s1[STATS_W-1:MF_VAR_W];
  assign mf_var_s1       = mf_seed_s1 ? mf_seed_var_s1 : mf_stats_s1[MF_VAR_W-1:0];

  // ==========================================================================
  // Stage 2: registered history and statistics
  // ==========================================================================
  // The macro outputs only pass the bank select and the seed select before
  // this register, so the box sums and the reciprocal square root start
  // from flops.
  reg                 mf_use_s2;
  reg                 mf_update_s2;
  reg [  STATE_W-1:0] mf_value_s2;
  reg [   HIST_W-1:0] mf_hist_s2;
  reg [MF_MEAN_W-1:0] mf_mean_s2;
  reg [ MF_VAR_W-1:0] mf_var_s2;

  always @(posedge clk) begin
    mf_use_s2    <= mf_use_s1;
    mf_update_s2 <= mf_update_s1;
    mf_value_s2  <= mf_value_s1;
    mf_hist_s2   <= mf_hist_s1;
    mf_mean_s2   <= mf_mean_s1;
    mf_var_s2    <= mf_var_s1;
  end

  // ==========================================================================
  // Collision check
  // ==========================================================================
  // The incoming trial reads its bank in the next cycle. It waits when the
  // history write of stage 1 or the statistics write of stage 21 lands on
  // the same bank in that cycle, which happens only after a bubble.
  wire              mf_wr_s20;
  wire [BEAM_W-1:0] mf_wr_beam_s20;
  wire              mf_wr_odd_s20;

  assign mf_wr_s20 = mf_vld_pipe[S_WRITE-1] & mf_wr_pipe[S_WRITE-1][WR_W-1];
  assign mf_wr_beam_s20 = mf_wr_pipe[S_WRITE-1][WR_W-2-:BEAM_W];
  assign mf_wr_odd_s20 = mf_wr_pipe[S_WRITE-1][ROW_W];

  assign mf_collide = ~eng_tr_mark & (
      (mf_use_s0 & (mf_beam_s0 == eng_tr_beam) & (mf_trial_s0[0] == eng_tr_trial[0])) |
      (mf_wr_s20 & (mf_wr_beam_s20 == eng_tr_beam) & (mf_wr_odd_s20 == eng_tr_trial[0])));

  // ==========================================================================
  // History and statistics macros, two banks per beam
  // ==========================================================================
  wire                        mf_wr_s21;
  wire [          BEAM_W-1:0] mf_wr_beam_s21;
  wire                        mf_wr_odd_s21;
  wire [           ROW_W-1:0] mf_wr_row_s21;
  wire [       MF_MEAN_W-1:0] mf_mean_new_s21;
  wire [        MF_VAR_W-1:0] mf_var_new_s21;
  wire [ N_BEAM*2*HIST_W-1:0] mf_hist_rdata;
  wire [N_BEAM*2*STATS_W-1:0] mf_stats_rdata;

  assign mf_wr_s21      = mf_vld_pipe[S_WRITE] & mf_wr_pipe[S_WRITE][WR_W-1];
  assign mf_wr_beam_s21 = mf_wr_pipe[S_WRITE][WR_W-2-:BEAM_W];
  assign mf_wr_odd_s21  = mf_wr_pipe[S_WRITE][ROW_W];
  assign mf_wr_row_s21  = mf_wr_pipe[S_WRITE][ROW_W-1:0];

  genvar bank;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam_ram
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire mf_rd;
        wire mf_hist_wr;
        wire mf_stats_wr;

        assign mf_rd = mf_use_s0 & (mf_beam_s0 == beam) & (mf_trial_s0[0] == bank);
        assign mf_hist_wr = mf_use_s1 & (mf_beam_s1 == beam) & (mf_trial_s1[0] == bank);
        assign mf_stats_wr = mf_wr_s21 & (mf_wr_beam_s21 == beam) & (mf_wr_odd_s21 == bank);

        ovf_sram_sp #(
            .WIDTH(HIST_W),
            .DEPTH(ROWS)
        ) u_hist (
            .clk  (clk),
            .sleep(~mf_awake[beam]),
            .ce   (mf_rd | mf_hist_wr),
            .we   (mf_hist_wr),
            .addr (mf_hist_wr ? mf_row_s1 : mf_row_s0),
            .wdata(mf_hist_next_s1),
            .rdata(mf_hist_rdata[(2*beam+bank)*HIST_W+:HIST_W])
        );

        ovf_sram_sp #(
            .WIDTH(STATS_W),
            .DEPTH(ROWS)
        ) u_stats (
            .clk  (clk),
            .sleep(~mf_awake[beam]),
            .ce   (mf_rd | mf_stats_wr),
            .we   (mf_stats_wr),
            .addr (mf_stats_wr ? mf_wr_row_s21 : mf_row_s0),
            .wdata({mf_mean_new_s21, mf_var_new_s21}),
            .rdata(mf_stats_rdata[(2*beam+bank)*STATS_W+:STATS_W])
        );
      end
    end
  endgenerate

  assign mf_hist_s1  = mf_hist_rdata[{mf_beam_s1, mf_trial_s1[0]}*HIST_W+:HIST_W];
  assign mf_stats_s1 = mf_stats_rdata[{mf_beam_s1, mf_trial_s1[0]}*STATS_W+:STATS_W];

  // ==========================================================================
  // Seed and factor tables, two copies
  // ==========================================================================
  // Window writes go to the copy the host owns. The active copy is read for
  // seeds in stage 0 and for factors in stage 7, one stage ahead of use.
  reg     [             DM_W-1:0] mf_trial_pipe       [1:S_FACTOR];
  reg                             mf_live_pipe        [1:S_FACTOR];
  wire                            mf_seed_rd_s0;
  wire                            mf_factor_rd_s7;
  wire                            mf_seed_wr;
  wire                            mf_factor_wr;
  wire    [             DM_W-1:0] mf_win_trial_seed;
  wire    [             DM_W-1:0] mf_win_trial_factor;
  wire    [                  3:0] mf_win_width;
  wire    [                 15:0] mf_factor_top;
  wire    [       2*MF_VAR_W-1:0] mf_seed_rdata;
  wire    [2*N_BOX*MF_FACT_W-1:0] mf_factor_rdata;
  wire    [  N_BOX*MF_FACT_W-1:0] mf_factors_s8;
  reg                             mf_bank_s1;
  reg                             mf_bank_s8;
  integer                         factor_stage;

  always @(posedge clk) begin
    mf_trial_pipe[1] <= mf_trial_s0;
    mf_live_pipe[1]  <= mf_live_s0 & mf_vld_pipe[0] & ~mf_mark_s0;
    for (factor_stage = 2; factor_stage <= S_FACTOR; factor_stage = factor_stage + 1) begin
      mf_trial_pipe[factor_stage] <= mf_trial_pipe[factor_stage-1];
      mf_live_pipe[factor_stage]  <= mf_live_pipe[factor_stage-1];
    end
    mf_bank_s1 <= mf_bank_act;
    mf_bank_s8 <= mf_bank_act;
  end

  assign mf_seed_rd_s0 = mf_use_s0 & mf_seed_s0;
  assign mf_factor_rd_s7 = mf_vld_pipe[S_FACTOR] & mf_live_pipe[S_FACTOR];

  assign mf_win_trial_seed = win_wr_addr[DM_W-1:0];
  assign mf_win_trial_factor = win_wr_addr[DM_W+3:4];
  assign mf_win_width = win_wr_addr[3:0];
  assign mf_seed_wr = win_wr_valid & (win_wr_sel == WIN_SEL_SEED) &
      (win_wr_addr[15:DM_W] == {(16 - DM_W) {1'b0}});
  assign mf_factor_top = win_wr_addr >> (DM_W + 4);
  assign mf_factor_wr = win_wr_valid & (win_wr_sel == WIN_SEL_FACTOR) &
      (mf_win_width < WIDTH_COUNT) & (mf_factor_top == 16'd0);

  genvar copy;
  genvar width;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      wire mf_seed_rd_copy;
      wire mf_seed_wr_copy;

      assign mf_seed_rd_copy = mf_seed_rd_s0 & (mf_bank_act == copy);
      assign mf_seed_wr_copy = mf_seed_wr & (win_wr_bank == copy);

      ovf_sram_sp #(
          .WIDTH(MF_VAR_W),
          .DEPTH(N_DM)
      ) u_seed (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (mf_seed_rd_copy | mf_seed_wr_copy),
          .we   (mf_seed_wr_copy),
          .addr (mf_seed_wr_copy ? mf_win_trial_seed : mf_trial_s0),
          .wdata(win_wr_data),
          .rdata(mf_seed_rdata[copy*MF_VAR_W+:MF_VAR_W])
      );

      for (width = 0; width < N_BOX; width = width + 1) begin : g_factor
        wire mf_factor_rd_copy;
        wire mf_factor_wr_copy;

        assign mf_factor_rd_copy = mf_factor_rd_s7 & (mf_bank_act == copy);
        assign mf_factor_wr_copy = mf_factor_wr & (win_wr_bank == copy) & (mf_win_width == width);

        ovf_sram_sp #(
            .WIDTH(MF_FACT_W),
            .DEPTH(N_DM)
        ) u_factor (
            .clk  (clk),
            .sleep(1'b0),
            .ce   (mf_factor_rd_copy | mf_factor_wr_copy),
            .we   (mf_factor_wr_copy),
            .addr (mf_factor_wr_copy ? mf_win_trial_factor : mf_trial_pipe[S_FACTOR]),
            .wdata(win_wr_data[MF_FACT_W-1:0]),
            .rdata(mf_factor_rdata[(copy*N_BOX+width)*MF_FACT_W+:MF_FACT_W])
        );
      end
    end
  endgenerate

  assign mf_seed_var_s1 = mf_seed_rdata[mf_bank_s1*MF_VAR_W+:MF_VAR_W];
  assign mf_factors_s8  = mf_factor_rdata[mf_bank_s8*N_BOX*MF_FACT_W+:N_BOX*MF_FACT_W];

  // ==========================================================================
  // Box sums, statistics and S/N
  // ==========================================================================
  wire [N_BOX*SUM_W-1:0] mf_sums_s5;
  wire [ RSQ_MANT_W-1:0] mf_mant_s8;
  wire [RSQ_SHIFT_W-1:0] mf_shift_s8;
  wire [       SN_W-1:0] mf_best_s16;
  wire [      BOX_W-1:0] mf_best_box_s16;

  ovf_mf_box #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_box (
      .clk      (clk),
      .box_value(mf_value_s2),
      .box_hist (mf_hist_s2),
      .box_sums (mf_sums_s5)
  );

  ovf_mf_stats #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .st_valid   (mf_use_s2),
      .st_update  (mf_update_s2),
      .st_mean    (mf_mean_s2),
      .st_var     (mf_var_s2),
      .st_oldest  (mf_hist_s2[HIST_W-1-:STATE_W]),
      .cfg_shift  (mf_shift_act),
      .cfg_clip   (mf_clip_act),
      .cfg_var_min(mf_var_min_act),
      .st_mant    (mf_mant_s8),
      .st_shift   (mf_shift_s8),
      .st_mean_out(mf_mean_new_s21),
      .st_var_out (mf_var_new_s21)
  );

  ovf_mf_snr #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_snr (
      .clk        (clk),
      .sn_sums    (mf_sums_s5),
      .sn_mean    (mf_mean_s2),
      .sn_mant    (mf_mant_s8),
      .sn_shift   (mf_shift_s8),
      .sn_factors (mf_factors_s8),
      .sn_best    (mf_best_s16),
      .sn_best_box(mf_best_box_s16)
  );

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  // S/N and width are zero while the stream is not live, so history from
  // before the seed never leaves the unit.
  wire             mf_live_s16;
  wire [OUT_W-1:0] mf_out_in;
  wire [OUT_W-1:0] mf_out_data;

  assign mf_live_s16 = mf_side_pipe[S_OUT][0];
  assign mf_out_in = {
    mf_side_pipe[S_OUT],
    mf_live_s16 ? mf_best_s16 : {SN_W{1'b0}},
    mf_live_s16 ? mf_best_box_s16 : {BOX_W{1'b0}}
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
      .out_valid(mf_valid),
      .out_ready(mf_ready),
      .out_data (mf_out_data),
      .count    (mf_fifo_count)
  );

  assign {mf_mark, mf_beam, mf_trial, mf_res, mf_rnd, mf_tag, mf_epoch, mf_since_gap, mf_live,
          mf_snr, mf_box} = mf_out_data;

endmodule
