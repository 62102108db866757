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
    cfg_shift,
    cfg_clip,
    cfg_var_min,
    st_mant,
    st_shift,
    st_mean_out,
    st_var_out
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // Stage numbers follow the matched filter: inputs in stage 2, reciprocal
  // square root in stage 8, updated statistics in stage 21.
  localparam integer DIFF_W = STATE_W + 9;
  localparam integer SIG_W = 21;
  localparam integer CLIP_W = 8;
  localparam integer LIM_W = SIG_W + CLIP_W - 4;
  localparam integer SQ_W = 2 * DIFF_W;
  localparam integer EXCESS_W = ((SQ_W - 8 > MF_VAR_W) ? SQ_W - 8 : MF_VAR_W) + 2;
  localparam integer CMP_W = ((DIFF_W > LIM_W) ? DIFF_W : LIM_W) + 1;
  localparam integer S_IN = 2;
  localparam integer S_RSQ = S_IN + RSQRT_LATENCY;
  localparam integer S_SIGMA = S_RSQ + 2;
  localparam integer S_LIMIT = S_SIGMA + 3;
  localparam integer S_MEAN = S_LIMIT + 1;
  localparam integer S_SQUARE = S_MEAN + 3;
  localparam integer S_OUT = S_SQUARE + 4;

  localparam [MF_VAR_W-1:0] VAR_MAX = {MF_VAR_W{1'b1}};

  input clk;
  input rst_n;
  input st_valid;
  input st_update;
  input [MF_MEAN_W-1:0] st_mean;
  input [MF_VAR_W-1:0] st_var;
  input [STATE_W-1:0] st_oldest;
  input [3:0] cfg_shift;
  input [CLIP_W-1:0] cfg_clip;
  input [MF_VAR_W-1:0] cfg_var_min;
  output [RSQ_MANT_W-1:0] st_mant;
  output [RSQ_SHIFT_W-1:0] st_shift;
  output [MF_MEAN_W-1:0] st_mean_out;
  output [MF_VAR_W-1:0] st_var_out;

  // ==========================================================================
  // Delay lines
  // ==========================================================================
  reg     [MF_MEAN_W-1:0] st_mean_pipe  [  S_IN+1:S_OUT];
  reg     [ MF_VAR_W-1:0] st_var_pipe   [  S_IN+1:S_OUT];
  reg                     st_update_pipe[  S_IN+1:S_OUT];
  reg     [   DIFF_W-1:0] st_diff_pipe  [S_IN+1:S_LIMIT];
  integer                 stage;

  always @(posedge clk) begin
    st_mean_pipe[S_IN+1]   <= st_mean;
    st_var_pipe[S_IN+1]    <= st_var;
    st_update_pipe[S_IN+1] <= st_update;
    for (stage = S_IN + 2; stage <= S_OUT; stage = stage + 1) begin
      st_mean_pipe[stage]   <= st_mean_pipe[stage-1];
      st_var_pipe[stage]    <= st_var_pipe[stage-1];
      st_update_pipe[stage] <= st_update_pipe[stage-1];
    end
    for (stage = S_IN + 2; stage <= S_LIMIT; stage = stage + 1) begin
      st_diff_pipe[stage] <= st_diff_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Departing value against the mean
  // ==========================================================================
  wire signed [DIFF_W-1:0] st_diff_s2;

  assign st_diff_s2 = $signed(
      {st_oldest[STATE_W-1], st_oldest, 8'd0}
  ) - $signed(
      {st_mean[MF_MEAN_W-1], st_mean}
  );

  always @(posedge clk) begin
    st_diff_pipe[S_IN+1] <= st_diff_s2;
  end

  // ==========================================================================
  // Reciprocal square root of the variance
  // ==========================================================================
  // The latency is fixed and the trial's own stage valid stands for these.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   st_rsq_valid;
  wire                   st_rsq_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ RSQ_MANT_W-1:0] st_mant_s8;
  wire [RSQ_SHIFT_W-1:0] st_shift_s8;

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
      .out_mant (st_mant_s8),
      .out_shift(st_shift_s8),
      .out_tag  (st_rsq_tag)
  );

  assign st_mant  = st_mant_s8;
  assign st_shift = st_shift_s8;

  // ==========================================================================
  // Sigma = (V x y) >> (11 + k)
  // ==========================================================================
  wire [MF_VAR_W+RSQ_MANT_W-1:0] st_vy_s10;
  reg  [        RSQ_SHIFT_W-1:0] st_shift_s9;
  reg  [        RSQ_SHIFT_W-1:0] st_shift_s10;
  reg  [              SIG_W-1:0] st_sigma_s11;
  // Sigma stays below 2^20 for every 32-bit variance, so the upper bits are
  // always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MF_VAR_W+RSQ_MANT_W-1:0] st_sigma_full_s10;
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
      .b      (st_mant_s8),
      .product(st_vy_s10)
  );

  assign st_sigma_full_s10 = st_vy_s10 >> (st_shift_s10 + 5'd11);

  always @(posedge clk) begin
    st_shift_s9  <= st_shift_s8;
    st_shift_s10 <= st_shift_s9;
    st_sigma_s11 <= st_sigma_full_s10[SIG_W-1:0];
  end

  // ==========================================================================
  // Clip limit L = (CLIP x sigma) >> 4 and D' = sat(D, -L, L)
  // ==========================================================================
  // The low four product bits are dropped by the Q4.4 clip.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [SIG_W+CLIP_W-1:0] st_limit_prod_s13;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [       LIM_W-1:0] st_limit_s13;
  wire signed [       CMP_W-1:0] st_limit_pos_s13;
  wire signed [       CMP_W-1:0] st_limit_neg_s13;
  wire signed [       CMP_W-1:0] st_diff_ext_s13;
  reg signed  [      DIFF_W-1:0] st_clipped_s14;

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
      .a      (st_sigma_s11),
      .b      (cfg_clip),
      .product(st_limit_prod_s13)
  );

  assign st_limit_s13 = st_limit_prod_s13[SIG_W+CLIP_W-1:4];
  assign st_limit_pos_s13 = $signed({{(CMP_W - LIM_W) {1'b0}}, st_limit_s13});
  assign st_limit_neg_s13 = -st_limit_pos_s13;
  assign st_diff_ext_s13 = $signed(
      {{(CMP_W - DIFF_W) {st_diff_pipe[S_LIMIT][DIFF_W-1]}}, st_diff_pipe[S_LIMIT]}
  );

  always @(posedge clk) begin
    if (st_diff_ext_s13 > st_limit_pos_s13) begin
      st_clipped_s14 <= st_limit_pos_s13[DIFF_W-1:0];
    end else if (st_diff_ext_s13 < st_limit_neg_s13) begin
      st_clipped_s14 <= st_limit_neg_s13[DIFF_W-1:0];
    end else begin
      st_clipped_s14 <= st_diff_pipe[S_LIMIT];
    end
  end

  // ==========================================================================
  // Mean update mu' = mu + rnd(D', s)
  // ==========================================================================
  // Halves round away from zero, as (D' + 2^(s-1) - sign) >> s, so the mean
  // carries no offset. The bias add takes its own stage ahead of the shift.
  wire signed [   DIFF_W-1:0] st_half_s14;
  wire signed [   DIFF_W-1:0] st_bias_s14;
  reg signed  [   DIFF_W-1:0] st_biased_s15;
  wire signed [   DIFF_W-1:0] st_step_s15;
  wire signed [   DIFF_W-1:0] st_mean_ext_s15;
  // The top bit only repeats the sign, because the new mean fits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   DIFF_W-1:0] st_mean_sum_s15;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [MF_MEAN_W-1:0] st_mean_new_pipe[S_MEAN+2:S_OUT];
  integer                     mean_stage;

  assign st_half_s14 = (cfg_shift == 4'd0) ? {DIFF_W{1'b0}} :
      ({{(DIFF_W - 1) {1'b0}}, 1'b1} <<< (cfg_shift - 4'd1));
  assign st_bias_s14 = (cfg_shift == 4'd0) ? {DIFF_W{1'b0}} :
      st_half_s14 - {{(DIFF_W - 1) {1'b0}}, st_clipped_s14[DIFF_W-1]};

  always @(posedge clk) begin
    st_biased_s15 <= st_clipped_s14 + st_bias_s14;
  end

  // The new mean lies between the old mean and the departing value, so it
  // always fits the mean width.
  assign st_step_s15     = st_biased_s15 >>> cfg_shift;
  assign st_mean_ext_s15 = $signed({st_mean_pipe[S_MEAN+1][MF_MEAN_W-1], st_mean_pipe[S_MEAN+1]});
  assign st_mean_sum_s15 = st_mean_ext_s15 + st_step_s15;

  always @(posedge clk) begin
    st_mean_new_pipe[S_MEAN+2] <= st_mean_sum_s15[MF_MEAN_W-1:0];
    for (mean_stage = S_MEAN + 3; mean_stage <= S_OUT; mean_stage = mean_stage + 1) begin
      st_mean_new_pipe[mean_stage] <= st_mean_new_pipe[mean_stage-1];
    end
  end

  // ==========================================================================
  // Variance update V' = max(VMIN, V + ((((D' x D') >> 8) - V) >> s))
  // ==========================================================================
  // At the chip size D' x D' can pass 2^40, so V' also saturates at
  // 2^32 - 1 instead of wrapping.
  wire        [  DIFF_W-1:0] st_magnitude_s14;
  // The square is taken >> 8 and drops its low byte.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [    SQ_W-1:0] st_square_s17;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EXCESS_W-1:0] st_excess_s17;
  reg signed  [EXCESS_W-1:0] st_excess_s18;
  reg signed  [EXCESS_W-1:0] st_var_sum_s19;
  reg         [MF_VAR_W-1:0] st_var_new_s20;
  reg         [MF_VAR_W-1:0] st_var_new_s21;
  wire        [EXCESS_W-1:0] st_var_ext_s17;
  wire        [EXCESS_W-1:0] st_var_ext_s18;
  wire        [EXCESS_W-1:0] st_var_max_ext;
  wire        [EXCESS_W-1:0] st_var_min_ext;

  assign st_magnitude_s14 = st_clipped_s14[DIFF_W-1] ? -st_clipped_s14 : st_clipped_s14;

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
      .a      (st_magnitude_s14),
      .b      (st_magnitude_s14),
      .product(st_square_s17)
  );

  assign st_var_ext_s17 = {{(EXCESS_W - MF_VAR_W) {1'b0}}, st_var_pipe[S_SQUARE]};
  assign st_var_ext_s18 = {{(EXCESS_W - MF_VAR_W) {1'b0}}, st_var_pipe[S_SQUARE+1]};
  assign st_var_max_ext = {{(EXCESS_W - MF_VAR_W) {1'b0}}, VAR_MAX};
  assign st_var_min_ext = {{(EXCESS_W - MF_VAR_W) {1'b0}}, cfg_var_min};
  assign st_excess_s17 = $signed(
      {{(EXCESS_W - SQ_W + 8) {1'b0}}, st_square_s17[SQ_W-1:8]}
  ) - $signed(
      st_var_ext_s17
  );

  always @(posedge clk) begin
    st_excess_s18  <= st_excess_s17;
    st_var_sum_s19 <= $signed(st_var_ext_s18) + (st_excess_s18 >>> cfg_shift);
    if (st_var_sum_s19 < $signed(st_var_min_ext)) begin
      st_var_new_s20 <= cfg_var_min;
    end else if (st_var_sum_s19 > $signed(st_var_max_ext)) begin
      st_var_new_s20 <= VAR_MAX;
    end else begin
      st_var_new_s20 <= st_var_sum_s19[MF_VAR_W-1:0];
    end
    st_var_new_s21 <= st_var_new_s20;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign st_mean_out = st_update_pipe[S_OUT] ? st_mean_new_pipe[S_OUT] : st_mean_pipe[S_OUT];
  assign st_var_out  = st_update_pipe[S_OUT] ? st_var_new_s21 : st_var_pipe[S_OUT];

endmodule
