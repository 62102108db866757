// ----------------------------------------------------------------------------
// ovf_mf_snr.v: boxcar products, best width and S/N
// ----------------------------------------------------------------------------
module ovf_mf_snr #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    sn_sums,
    sn_mean,
    sn_mant,
    sn_shift,
    sn_factors,
    sn_best,
    sn_best_amp,
    sn_best_box
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // Stage numbers follow the matched filter: mean in stage 4, box sums in
  // stage 7, factors in stage 8, reciprocal in stage 10, S/N out in stage 18.
  localparam integer SUM_W = STATE_W + 5;
  localparam integer NUM_W = STATE_W + 14;
  localparam integer POS_W = NUM_W - 1;
  localparam integer PROD_W = POS_W + MF_FACT_W;
  localparam integer FULL_W = PROD_W + RSQ_MANT_W;
  localparam integer CAND_W = PROD_W + BOX_W;
  localparam integer SHIFTED_W = PROD_W - AMP_SHIFT;
  localparam integer S_IN = 4;
  localparam integer S_WMEAN = 7;
  localparam integer S_RSQ = 10;
  localparam integer S_BEST = 14;
  localparam integer S_FULL = S_BEST + 3;
  localparam [RSQ_SHIFT_W:0] SN_SCALE = 23;

  localparam [SN_W-1:0] SN_MAX = {SN_W{1'b1}};

  input clk;
  input [N_BOX*SUM_W-1:0] sn_sums;
  input [MF_MEAN_W-1:0] sn_mean;
  input [RSQ_MANT_W-1:0] sn_mant;
  input [RSQ_SHIFT_W-1:0] sn_shift;
  input [N_BOX*MF_FACT_W-1:0] sn_factors;
  output [SN_W-1:0] sn_best;
  output [AMP_W-1:0] sn_best_amp;
  output [BOX_W-1:0] sn_best_box;

  // w = 2^HIGH or 2^HIGH + 2^LOW for width index w
  function integer high_shift;
    input integer index;
    begin
      case (index)
        0:       high_shift = 0;
        1:       high_shift = 1;
        2:       high_shift = 1;
        3:       high_shift = 2;
        4:       high_shift = 2;
        5:       high_shift = 3;
        6:       high_shift = 3;
        7:       high_shift = 4;
        8:       high_shift = 4;
        default: high_shift = 5;
      endcase
    end
  endfunction

  function integer low_shift;
    input integer index;
    begin
      case (index)
        2:       low_shift = 0;
        4:       low_shift = 1;
        6:       low_shift = 2;
        8:       low_shift = 3;
        default: low_shift = -1;
      endcase
    end
  endfunction

  // ==========================================================================
  // Delay lines
  // ==========================================================================
  reg     [  MF_MEAN_W-1:0] sn_mean_pipe [S_IN+1:S_WMEAN-1];
  reg     [ RSQ_MANT_W-1:0] sn_mant_pipe [  S_RSQ+1:S_BEST];
  reg     [RSQ_SHIFT_W-1:0] sn_shift_pipe[  S_RSQ+1:S_FULL];
  reg     [      BOX_W-1:0] sn_box_pipe  [ S_BEST+1:S_FULL];
  reg     [      AMP_W-1:0] sn_amp_pipe  [ S_BEST+1:S_FULL];
  integer                   stage;
  integer                   box_stage;

  always @(posedge clk) begin
    sn_mean_pipe[S_IN+1] <= sn_mean;
    for (stage = S_IN + 2; stage <= S_WMEAN - 1; stage = stage + 1) begin
      sn_mean_pipe[stage] <= sn_mean_pipe[stage-1];
    end
    sn_mant_pipe[S_RSQ+1] <= sn_mant;
    for (stage = S_RSQ + 2; stage <= S_BEST; stage = stage + 1) begin
      sn_mant_pipe[stage] <= sn_mant_pipe[stage-1];
    end
    sn_shift_pipe[S_RSQ+1] <= sn_shift;
    for (stage = S_RSQ + 2; stage <= S_FULL; stage = stage + 1) begin
      sn_shift_pipe[stage] <= sn_shift_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Per width: numerator and product with the factor
  // ==========================================================================
  wire signed [ NUM_W-1:0] sn_mean_ext_s6;
  wire        [PROD_W-1:0] sn_prod_s11    [0:N_BOX-1];

  assign sn_mean_ext_s6 = $signed(
      {{(NUM_W - MF_MEAN_W) {sn_mean_pipe[S_WMEAN-1][MF_MEAN_W-1]}}, sn_mean_pipe[S_WMEAN-1]}
  );

  genvar width;
  generate
    for (width = 0; width < N_BOX; width = width + 1) begin : g_width
      localparam integer HIGH = high_shift(width);
      localparam integer LOW = low_shift(width);
      reg signed  [NUM_W-1:0] sn_wmean_s7;
      wire signed [NUM_W-1:0] sn_wmean_s6;
      wire signed [SUM_W-1:0] sn_sum_s7;
      wire signed [NUM_W-1:0] sn_num_s7;
      reg         [POS_W-1:0] sn_pos_s8;

      // w x mu by shifts and at most one add
      if (LOW >= 0) begin : g_two_terms
        assign sn_wmean_s6 = (sn_mean_ext_s6 <<< HIGH) + (sn_mean_ext_s6 <<< LOW);
      end else begin : g_one_term
        assign sn_wmean_s6 = sn_mean_ext_s6 <<< HIGH;
      end

      always @(posedge clk) begin
        sn_wmean_s7 <= sn_wmean_s6;
      end

      // num = (B << 8) - w x mu, limited at zero
      assign sn_sum_s7 = sn_sums[width*SUM_W+:SUM_W];
      assign sn_num_s7 = $signed({sn_sum_s7, 8'd0}) - sn_wmean_s7;

      always @(posedge clk) begin
        sn_pos_s8 <= sn_num_s7[NUM_W-1] ? {POS_W{1'b0}} : sn_num_s7[POS_W-1:0];
      end

      // P = num x F
      ovf_mf_mult #(
          .N_BEAM      (N_BEAM),
          .N_CHAN      (N_CHAN),
          .N_DM        (N_DM),
          .STREAM_WORDS(STREAM_WORDS),
          .A_W         (POS_W),
          .B_W         (MF_FACT_W),
          .PARTS       (4)
      ) u_prod_mult (
          .clk    (clk),
          .a      (sn_pos_s8),
          .b      (sn_factors[width*MF_FACT_W+:MF_FACT_W]),
          .product(sn_prod_s11[width])
      );
    end
  endgenerate

  // ==========================================================================
  // Largest product, the smallest width on a tie
  // ==========================================================================
  // One compare level per stage. A candidate is {product, width index}, and
  // every compare keeps the lower indices unless the higher ones are
  // strictly larger.
  reg     [CAND_W-1:0] sn_pair_s12      [0:4];
  reg     [CAND_W-1:0] sn_group_s13     [0:2];
  reg     [CAND_W-1:0] sn_cand_s14;
  wire    [PROD_W-1:0] sn_group_prod_s13[0:2];
  wire                 sn_above_01_s13;
  wire                 sn_above_02_s13;
  wire                 sn_above_12_s13;
  integer              pair;

  generate
    for (width = 0; width < N_BOX; width = width + 2) begin : g_pair
      localparam [BOX_W-1:0] EVEN = width;
      localparam [BOX_W-1:0] ODD = width + 1;

      always @(posedge clk) begin
        if (sn_prod_s11[width+1] > sn_prod_s11[width]) begin
          sn_pair_s12[width/2] <= {sn_prod_s11[width+1], ODD};
        end else begin
          sn_pair_s12[width/2] <= {sn_prod_s11[width], EVEN};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    for (pair = 0; pair < 2; pair = pair + 1) begin
      if (sn_pair_s12[2*pair+1][CAND_W-1:BOX_W] > sn_pair_s12[2*pair][CAND_W-1:BOX_W]) begin
        sn_group_s13[pair] <= sn_pair_s12[2*pair+1];
      end else begin
        sn_group_s13[pair] <= sn_pair_s12[2*pair];
      end
    end
    sn_group_s13[2] <= sn_pair_s12[4];
  end

  // last three candidates compared all at once
  assign sn_group_prod_s13[0] = sn_group_s13[0][CAND_W-1:BOX_W];
  assign sn_group_prod_s13[1] = sn_group_s13[1][CAND_W-1:BOX_W];
  assign sn_group_prod_s13[2] = sn_group_s13[2][CAND_W-1:BOX_W];
  assign sn_above_01_s13 = sn_group_prod_s13[1] > sn_group_prod_s13[0];
  assign sn_above_02_s13 = sn_group_prod_s13[2] > sn_group_prod_s13[0];
  assign sn_above_12_s13 = sn_group_prod_s13[2] > sn_group_prod_s13[1];

  always @(posedge clk) begin
    if (sn_above_02_s13 && sn_above_12_s13) begin
      sn_cand_s14 <= sn_group_s13[2];
    end else if (sn_above_01_s13) begin
      sn_cand_s14 <= sn_group_s13[1];
    end else begin
      sn_cand_s14 <= sn_group_s13[0];
    end
  end

  // ==========================================================================
  // Amplitude of the best width
  // ==========================================================================
  // A = min(P >> AMP_SHIFT, 2^AMP_W - 1)
  wire [SHIFTED_W-1:0] sn_shifted_s14;
  wire [    AMP_W-1:0] sn_amp_s14;

  assign sn_shifted_s14 = sn_cand_s14[CAND_W-1-:SHIFTED_W];

  generate
    if (SHIFTED_W > AMP_W) begin : g_amp_sat
      assign sn_amp_s14 = (|sn_shifted_s14[SHIFTED_W-1:AMP_W]) ? {AMP_W{1'b1}} :
          sn_shifted_s14[AMP_W-1:0];
    end else begin : g_amp_fit
      assign sn_amp_s14 = {{(AMP_W - SHIFTED_W) {1'b0}}, sn_shifted_s14};
    end
  endgenerate

  // ==========================================================================
  // Reciprocal sigma, once per trial
  // ==========================================================================
  wire [FULL_W-1:0] sn_full_s17;
  wire [FULL_W-1:0] sn_scaled_s17;
  reg  [  SN_W-1:0] sn_best_s18;
  reg  [ AMP_W-1:0] sn_amp_s18;
  reg  [ BOX_W-1:0] sn_box_s18;

  always @(posedge clk) begin
    sn_box_pipe[S_BEST+1] <= sn_cand_s14[BOX_W-1:0];
    sn_amp_pipe[S_BEST+1] <= sn_amp_s14;
    for (box_stage = S_BEST + 2; box_stage <= S_FULL; box_stage = box_stage + 1) begin
      sn_box_pipe[box_stage] <= sn_box_pipe[box_stage-1];
      sn_amp_pipe[box_stage] <= sn_amp_pipe[box_stage-1];
    end
  end

  ovf_mf_mult #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .A_W         (PROD_W),
      .B_W         (RSQ_MANT_W),
      .PARTS       (4)
  ) u_recip_mult (
      .clk    (clk),
      .a      (sn_cand_s14[CAND_W-1:BOX_W]),
      .b      (sn_mant_pipe[S_BEST]),
      .product(sn_full_s17)
  );

  // SN = sat((P x y) >> (23 + k), 0, 65535)
  assign sn_scaled_s17 = sn_full_s17 >> (sn_shift_pipe[S_FULL] + SN_SCALE);

  always @(posedge clk) begin
    if (|sn_scaled_s17[FULL_W-1:SN_W]) begin
      sn_best_s18 <= SN_MAX;
    end else begin
      sn_best_s18 <= sn_scaled_s17[SN_W-1:0];
    end
    sn_amp_s18 <= sn_amp_pipe[S_FULL];
    sn_box_s18 <= sn_box_pipe[S_FULL];
  end

  assign sn_best     = sn_best_s18;
  assign sn_best_amp = sn_amp_s18;
  assign sn_best_box = sn_box_s18;

endmodule
