// ----------------------------------------------------------------------------
// ovf_mf_stats.v: trial noise, reciprocal sigma and statistics update
// ----------------------------------------------------------------------------
module ovf_mf_stats #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    st_valid,
    st_update,
    st_mean,
    st_var,
    st_oldest,
    st_hold,
    st_best,
    cfg_shift,
    cfg_clip,
    cfg_var_min,
    cfg_cand,
    st_mant,
    st_shift,
    st_mean_out,
    st_var_out,
    st_hold_out
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // Stage numbers follow the matched filter: inputs in stage 4, reciprocal
  // square root in stage 10, best S/N in stage 18, updated statistics in
  // stage 22.
  localparam integer DIFF_W = STATE_W + 9;
  localparam integer SIG_W = 21;
  localparam integer CLIP_W = 8;
  localparam integer LIM_W = SIG_W + CLIP_W - 4;
  localparam integer SQ_W = 2 * DIFF_W;
  localparam integer EXCESS_W = ((SQ_W - 8 > MF_VAR_W) ? SQ_W - 8 : MF_VAR_W) + 2;
  localparam integer CMP_W = ((DIFF_W > LIM_W) ? DIFF_W : LIM_W) + 1;
  localparam integer S_IN = 4;
  localparam integer S_RSQ = S_IN + RSQRT_LATENCY;
  localparam integer S_SIGMA = S_RSQ + 2;
  localparam integer S_LIMIT = S_SIGMA + 3;
  localparam integer S_MEAN = S_LIMIT + 1;
  localparam integer S_SQUARE = S_MEAN + 3;
  localparam integer S_OUT = S_SQUARE + 3;
  localparam integer S_BEST = 18;

  localparam [MF_VAR_W-1:0] VAR_MAX = {MF_VAR_W{1'b1}};
  localparam [MF_HOLD_W-1:0] HOLD_LOAD = BOX_MAX[MF_HOLD_W-1:0];

  input clk;
  input rst_n;
  input st_valid;
  input st_update;
  input [MF_MEAN_W-1:0] st_mean;
  input [MF_VAR_W-1:0] st_var;
  input [STATE_W-1:0] st_oldest;
  input [MF_HOLD_W-1:0] st_hold;
  input [SN_W-1:0] st_best;
  input [3:0] cfg_shift;
  input [CLIP_W-1:0] cfg_clip;
  input [MF_VAR_W-1:0] cfg_var_min;
  input [SN_W-1:0] cfg_cand;
  output [RSQ_MANT_W-1:0] st_mant;
  output [RSQ_SHIFT_W-1:0] st_shift;
  output [MF_MEAN_W-1:0] st_mean_out;
  output [MF_VAR_W-1:0] st_var_out;
  output [MF_HOLD_W-1:0] st_hold_out;

  // ==========================================================================
  // Delay lines
  // ==========================================================================
  reg     [MF_MEAN_W-1:0] st_mean_pipe  [  S_IN+1:S_OUT];
  reg     [ MF_VAR_W-1:0] st_var_pipe   [  S_IN+1:S_OUT];
  reg                     st_update_pipe[  S_IN+1:S_OUT];
  reg     [   DIFF_W-1:0] st_diff_pipe  [S_IN+1:S_LIMIT];
  reg     [MF_HOLD_W-1:0] st_hold_pipe  [  S_IN+1:S_OUT];
  integer                 stage;

  always @(posedge clk) begin
    st_mean_pipe[S_IN+1]   <= st_mean;
    st_var_pipe[S_IN+1]    <= st_var;
    st_update_pipe[S_IN+1] <= st_update;
    st_hold_pipe[S_IN+1]   <= st_hold;
    for (stage = S_IN + 2; stage <= S_OUT; stage = stage + 1) begin
      st_mean_pipe[stage]   <= st_mean_pipe[stage-1];
      st_var_pipe[stage]    <= st_var_pipe[stage-1];
      st_update_pipe[stage] <= st_update_pipe[stage-1];
      st_hold_pipe[stage]   <= st_hold_pipe[stage-1];
    end
    for (stage = S_IN + 2; stage <= S_LIMIT; stage = stage + 1) begin
      st_diff_pipe[stage] <= st_diff_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Departing value against the mean
  // ==========================================================================
  wire signed [DIFF_W-1:0] st_diff_s4;

  assign st_diff_s4 = $signed(
      {st_oldest[STATE_W-1], st_oldest, 8'd0}
  ) - $signed(
      {st_mean[MF_MEAN_W-1], st_mean}
  );

  always @(posedge clk) begin
    st_diff_pipe[S_IN+1] <= st_diff_s4;
  end

  // ==========================================================================
  // Reciprocal square root of the variance
  // ==========================================================================
  // The latency is fixed and the trial's own stage valid stands for these.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   st_rsq_valid;
  wire                   st_rsq_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ RSQ_MANT_W-1:0] st_mant_s10;
  wire [RSQ_SHIFT_W-1:0] st_shift_s10;

  ovf_rsqrt #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .TAG_WIDTH   (1)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (st_valid),
      .in_value (st_var),
      .in_tag   (1'b0),
      .out_valid(st_rsq_valid),
      .out_mant (st_mant_s10),
      .out_shift(st_shift_s10),
      .out_tag  (st_rsq_tag)
  );

  assign st_mant  = st_mant_s10;
  assign st_shift = st_shift_s10;

  // ==========================================================================
  // Sigma = (V x y) >> (11 + k)
  // ==========================================================================
  wire [MF_VAR_W+RSQ_MANT_W-1:0] st_vy_s12;
  reg  [        RSQ_SHIFT_W-1:0] st_shift_s11;
  reg  [        RSQ_SHIFT_W-1:0] st_shift_s12;
  reg  [              SIG_W-1:0] st_sigma_s13;
  // Sigma stays below 2^20 for every 32-bit variance, so the upper bits are
  // always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MF_VAR_W+RSQ_MANT_W-1:0] st_sigma_full_s12;
  /* verilator lint_on UNUSEDSIGNAL */

  ovf_mf_mult #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .A_W         (MF_VAR_W),
      .B_W         (RSQ_MANT_W),
      .PARTS       (2)
  ) u_sigma_mult (
      .clk    (clk),
      .a      (st_var_pipe[S_RSQ]),
      .b      (st_mant_s10),
      .product(st_vy_s12)
  );

  assign st_sigma_full_s12 = st_vy_s12 >> (st_shift_s12 + 5'd11);

  always @(posedge clk) begin
    st_shift_s11 <= st_shift_s10;
    st_shift_s12 <= st_shift_s11;
    st_sigma_s13 <= st_sigma_full_s12[SIG_W-1:0];
  end

  // ==========================================================================
  // Clip limit L = (CLIP x sigma) >> 4 and D' = sat(D, -L, L)
  // ==========================================================================
  // The low four product bits are dropped by the Q4.4 clip.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [SIG_W+CLIP_W-1:0] st_limit_prod_s15;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [       LIM_W-1:0] st_limit_s15;
  wire signed [       CMP_W-1:0] st_limit_pos_s15;
  wire        [      DIFF_W-1:0] st_limit_neg_s15;
  wire signed [       CMP_W-1:0] st_diff_ext_s15;
  wire signed [         CMP_W:0] st_diff_lift_s15;
  reg signed  [      DIFF_W-1:0] st_clipped_s16;
  reg         [      DIFF_W-1:0] st_diff_abs_s15;
  reg         [      DIFF_W-1:0] st_magnitude_s16;

  ovf_mf_mult #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .A_W         (SIG_W),
      .B_W         (CLIP_W),
      .PARTS       (2)
  ) u_limit_mult (
      .clk    (clk),
      .a      (st_sigma_s13),
      .b      (cfg_clip),
      .product(st_limit_prod_s15)
  );

  assign st_limit_s15 = st_limit_prod_s15[SIG_W+CLIP_W-1:4];
  assign st_limit_pos_s15 = $signed({{(CMP_W - LIM_W) {1'b0}}, st_limit_s15});
  assign st_limit_neg_s15 = -st_limit_s15[DIFF_W-1:0];
  assign st_diff_ext_s15 = $signed(
      {{(CMP_W - DIFF_W) {st_diff_pipe[S_LIMIT][DIFF_W-1]}}, st_diff_pipe[S_LIMIT]}
  );

  // |D| is taken a stage early and |D'| is registered beside D', so the
  // square starts from a flop instead of behind a negation.
  always @(posedge clk) begin
    st_diff_abs_s15 <= st_diff_pipe[S_LIMIT-1][DIFF_W-1] ? -st_diff_pipe[S_LIMIT-1] :
        st_diff_pipe[S_LIMIT-1];
  end

  // D < -L is tested as D + L < 0, so the negation of L stays off the
  // compare path.
  assign st_diff_lift_s15 = {st_diff_ext_s15[CMP_W-1], st_diff_ext_s15} +
      {st_limit_pos_s15[CMP_W-1], st_limit_pos_s15};

  always @(posedge clk) begin
    if (st_diff_ext_s15 > st_limit_pos_s15) begin
      st_clipped_s16   <= st_limit_pos_s15[DIFF_W-1:0];
      st_magnitude_s16 <= st_limit_pos_s15[DIFF_W-1:0];
    end else if (st_diff_lift_s15[CMP_W]) begin
      st_clipped_s16   <= st_limit_neg_s15;
      st_magnitude_s16 <= st_limit_pos_s15[DIFF_W-1:0];
    end else begin
      st_clipped_s16   <= st_diff_pipe[S_LIMIT];
      st_magnitude_s16 <= st_diff_abs_s15;
    end
  end

  // ==========================================================================
  // Mean update mu' = mu + rnd(D', s)
  // ==========================================================================
  // Halves round away from zero, as (D' + 2^(s-1) - sign) >> s, so the mean
  // carries no offset. The bias add takes its own stage ahead of the shift.
  wire signed [   DIFF_W-1:0] st_half_s16;
  wire signed [   DIFF_W-1:0] st_bias_s16;
  reg signed  [   DIFF_W-1:0] st_biased_s17;
  wire signed [   DIFF_W-1:0] st_step_s17;
  wire signed [   DIFF_W-1:0] st_mean_ext_s17;
  // The top bit only repeats the sign, because the new mean fits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   DIFF_W-1:0] st_mean_sum_s17;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [MF_MEAN_W-1:0] st_mean_new_pipe[S_MEAN+2:S_OUT];
  integer                     mean_stage;

  assign st_half_s16 = (cfg_shift == 4'd0) ? {DIFF_W{1'b0}} :
      ({{(DIFF_W - 1) {1'b0}}, 1'b1} <<< (cfg_shift - 4'd1));
  assign st_bias_s16 = (cfg_shift == 4'd0) ? {DIFF_W{1'b0}} :
      st_half_s16 - {{(DIFF_W - 1) {1'b0}}, st_clipped_s16[DIFF_W-1]};

  always @(posedge clk) begin
    st_biased_s17 <= st_clipped_s16 + st_bias_s16;
  end

  // The new mean lies between the old mean and the departing value, so it
  // always fits the mean width.
  assign st_step_s17     = st_biased_s17 >>> cfg_shift;
  assign st_mean_ext_s17 = $signed({st_mean_pipe[S_MEAN+1][MF_MEAN_W-1], st_mean_pipe[S_MEAN+1]});
  assign st_mean_sum_s17 = st_mean_ext_s17 + st_step_s17;

  always @(posedge clk) begin
    st_mean_new_pipe[S_MEAN+2] <= st_mean_sum_s17[MF_MEAN_W-1:0];
    for (mean_stage = S_MEAN + 3; mean_stage <= S_OUT; mean_stage = mean_stage + 1) begin
      st_mean_new_pipe[mean_stage] <= st_mean_new_pipe[mean_stage-1];
    end
  end

  // ==========================================================================
  // Variance update V' = max(VMIN, V + ((((D' x D') >> 8) - V) >> s))
  // ==========================================================================
  // At the chip size D' x D' can pass 2^40, so V' also saturates at
  // 2^32 - 1 instead of wrapping.
  // The square is taken >> 8 and drops its low byte.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [    SQ_W-1:0] st_square_s19;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EXCESS_W-1:0] st_excess_s19;
  reg signed  [EXCESS_W-1:0] st_excess_s20;
  reg signed  [EXCESS_W-1:0] st_var_sum_s21;
  reg         [MF_VAR_W-1:0] st_var_new_s22;
  wire        [EXCESS_W-1:0] st_var_ext_s19;
  wire        [EXCESS_W-1:0] st_var_ext_s20;
  wire        [EXCESS_W-1:0] st_var_max_ext;
  wire        [EXCESS_W-1:0] st_var_min_ext;

  ovf_mf_mult #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .A_W         (DIFF_W),
      .B_W         (DIFF_W),
      .PARTS       (4)
  ) u_square_mult (
      .clk    (clk),
      .a      (st_magnitude_s16),
      .b      (st_magnitude_s16),
      .product(st_square_s19)
  );

  assign st_var_ext_s19 = {{(EXCESS_W - MF_VAR_W) {1'b0}}, st_var_pipe[S_SQUARE]};
  assign st_var_ext_s20 = {{(EXCESS_W - MF_VAR_W) {1'b0}}, st_var_pipe[S_SQUARE+1]};
  assign st_var_max_ext = {{(EXCESS_W - MF_VAR_W) {1'b0}}, VAR_MAX};
  assign st_var_min_ext = {{(EXCESS_W - MF_VAR_W) {1'b0}}, cfg_var_min};
  assign st_excess_s19 = $signed(
      {{(EXCESS_W - SQ_W + 8) {1'b0}}, st_square_s19[SQ_W-1:8]}
  ) - $signed(
      st_var_ext_s19
  );

  always @(posedge clk) begin
    st_excess_s20  <= st_excess_s19;
    st_var_sum_s21 <= $signed(st_var_ext_s20) + (st_excess_s20 >>> cfg_shift);
    if (st_var_sum_s21 < $signed(st_var_min_ext)) begin
      st_var_new_s22 <= cfg_var_min;
    end else if (st_var_sum_s21 > $signed(st_var_max_ext)) begin
      st_var_new_s22 <= VAR_MAX;
    end else begin
      st_var_new_s22 <= st_var_sum_s21[MF_VAR_W-1:0];
    end
  end

  // ==========================================================================
  // Hold-off around candidate crossings
  // ==========================================================================
  // A step whose best S/N reaches the candidate threshold reloads the count,
  // and the update waits until the count has run out, so a bright pulse
  // leaves the history without entering the noise estimate. Crossings count
  // only on update steps, whose boxes hold nothing from before the seed.
  reg                     st_hot_pipe [S_BEST+1:S_OUT];
  wire                    st_take_s22;
  wire    [MF_HOLD_W-1:0] st_hold_s22;
  integer                 hot_stage;

  always @(posedge clk) begin
    st_hot_pipe[S_BEST+1] <= st_update_pipe[S_BEST] & (st_best >= cfg_cand);
    for (hot_stage = S_BEST + 2; hot_stage <= S_OUT; hot_stage = hot_stage + 1) begin
      st_hot_pipe[hot_stage] <= st_hot_pipe[hot_stage-1];
    end
  end

  assign st_hold_s22 = st_hold_pipe[S_OUT];
  assign st_take_s22 = st_update_pipe[S_OUT] & ~st_hot_pipe[S_OUT] & (st_hold_s22 == {MF_HOLD_W{1'b0}});

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign st_mean_out = st_take_s22 ? st_mean_new_pipe[S_OUT] : st_mean_pipe[S_OUT];
  assign st_var_out = st_take_s22 ? st_var_new_s22 : st_var_pipe[S_OUT];
  assign st_hold_out = st_hot_pipe[S_OUT] ? HOLD_LOAD :
      (st_hold_s22 == {MF_HOLD_W{1'b0}}) ? st_hold_s22 : st_hold_s22 - 1'b1;

endmodule
