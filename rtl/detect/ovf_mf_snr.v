// ----------------------------------------------------------------------------
// ovf_mf_snr.v: boxcar S/N and best width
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
    sn_best_box
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // Stage numbers follow the matched filter: mean in stage 4, box sums in
  // stage 7, reciprocal and factors in stage 10, best width out in stage 18.
  localparam integer SUM_W = STATE_W + 5;
  localparam integer NUM_W = STATE_W + 14;
  localparam integer POS_W = NUM_W - 1;
  localparam integer COEF_W = RSQ_MANT_W + MF_FACT_W - 12;
  localparam integer PROD_W = POS_W + COEF_W;
  localparam integer S_IN = 4;
  localparam integer S_SUMS = 7;
  localparam integer S_RSQ = 10;
  localparam integer S_NUM = S_RSQ + 1;
  localparam integer S_COEF = S_RSQ + 2;
  localparam integer S_PROD = S_COEF + 3;

  localparam [SN_W-1:0] SN_MAX = {SN_W{1'b1}};

  input clk;
  input [N_BOX*SUM_W-1:0] sn_sums;
  input [MF_MEAN_W-1:0] sn_mean;
  input [RSQ_MANT_W-1:0] sn_mant;
  input [RSQ_SHIFT_W-1:0] sn_shift;
  input [N_BOX*MF_FACT_W-1:0] sn_factors;
  output [SN_W-1:0] sn_best;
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
  reg     [N_BOX*SUM_W-1:0] sn_sums_pipe [S_SUMS+1:S_NUM];
  reg     [  MF_MEAN_W-1:0] sn_mean_pipe [  S_IN+1:S_RSQ];
  reg     [RSQ_SHIFT_W-1:0] sn_shift_pipe[S_RSQ+1:S_PROD];
  integer                   stage;

  always @(posedge clk) begin
    sn_sums_pipe[S_SUMS+1] <= sn_sums;
    for (stage = S_SUMS + 2; stage <= S_NUM; stage = stage + 1) begin
      sn_sums_pipe[stage] <= sn_sums_pipe[stage-1];
    end
    sn_mean_pipe[S_IN+1] <= sn_mean;
    for (stage = S_IN + 2; stage <= S_RSQ; stage = stage + 1) begin
      sn_mean_pipe[stage] <= sn_mean_pipe[stage-1];
    end
    sn_shift_pipe[S_RSQ+1] <= sn_shift;
    for (stage = S_RSQ + 2; stage <= S_PROD; stage = stage + 1) begin
      sn_shift_pipe[stage] <= sn_shift_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Per width: numerator, coefficient, product, S/N
  // ==========================================================================
  wire signed [NUM_W-1:0] sn_mean_ext_s10;
  reg         [ SN_W-1:0] sn_value_s16    [0:N_BOX-1];

  assign sn_mean_ext_s10 = $signed(
      {{(NUM_W - MF_MEAN_W) {sn_mean_pipe[S_RSQ][MF_MEAN_W-1]}}, sn_mean_pipe[S_RSQ]}
  );

  genvar width;
  generate
    for (width = 0; width < N_BOX; width = width + 1) begin : g_width
      localparam integer HIGH = high_shift(width);
      localparam integer LOW = low_shift(width);
      reg signed  [               NUM_W-1:0] sn_wmean_s11;
      wire signed [               NUM_W-1:0] sn_wmean_s10;
      wire signed [               SUM_W-1:0] sn_sum_s11;
      wire signed [               NUM_W-1:0] sn_num_s11;
      reg         [               POS_W-1:0] sn_pos_s12;
      // c is the product >> 12 and drops the low bits.
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [RSQ_MANT_W+MF_FACT_W-1:0] sn_coef_prod_s12;
      /* verilator lint_on UNUSEDSIGNAL */
      wire        [              PROD_W-1:0] sn_prod_s15;
      wire        [              PROD_W-1:0] sn_scaled_s15;

      // w x mu by shifts and at most one add
      if (LOW >= 0) begin : g_two_terms
        assign sn_wmean_s10 = (sn_mean_ext_s10 <<< HIGH) + (sn_mean_ext_s10 <<< LOW);
      end else begin : g_one_term
        assign sn_wmean_s10 = sn_mean_ext_s10 <<< HIGH;
      end

      always @(posedge clk) begin
        sn_wmean_s11 <= sn_wmean_s10;
      end

      // num = (B << 8) - w x mu, kept only when positive because c >= 0
      assign sn_sum_s11 = sn_sums_pipe[S_NUM][width*SUM_W+:SUM_W];
      assign sn_num_s11 = $signed({sn_sum_s11, 8'd0}) - sn_wmean_s11;

      always @(posedge clk) begin
        sn_pos_s12 <= sn_num_s11[NUM_W-1] ? {POS_W{1'b0}} : sn_num_s11[POS_W-1:0];
      end

      // c = (y x F) >> 12
      ovf_mf_mult #(
          .N_BEAM      (N_BEAM),
          .N_CHAN      (N_CHAN),
          .N_DM        (N_DM),
          .STREAM_WORDS(STREAM_WORDS),
          .A_W         (RSQ_MANT_W),
          .B_W         (MF_FACT_W),
          .PARTS       (2)
      ) u_coef_mult (
          .clk    (clk),
          .a      (sn_mant),
          .b      (sn_factors[width*MF_FACT_W+:MF_FACT_W]),
          .product(sn_coef_prod_s12)
      );

      // num x c
      ovf_mf_mult #(
          .N_BEAM      (N_BEAM),
          .N_CHAN      (N_CHAN),
          .N_DM        (N_DM),
          .STREAM_WORDS(STREAM_WORDS),
          .A_W         (POS_W),
          .B_W         (COEF_W),
          .PARTS       (4)
      ) u_num_mult (
          .clk    (clk),
          .a      (sn_pos_s12),
          .b      (sn_coef_prod_s12[RSQ_MANT_W+MF_FACT_W-1:12]),
          .product(sn_prod_s15)
      );

      // SN = sat((num x c) >> (11 + k), 0, 65535)
      assign sn_scaled_s15 = sn_prod_s15 >> (sn_shift_pipe[S_PROD] + 5'd11);

      always @(posedge clk) begin
        if (|sn_scaled_s15[PROD_W-1:SN_W]) begin
          sn_value_s16[width] <= SN_MAX;
        end else begin
          sn_value_s16[width] <= sn_scaled_s15[SN_W-1:0];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Best width, the smallest on a tie
  // ==========================================================================
  // Each compare keeps the lower index unless the higher one is strictly
  // larger. Two levels per stage.
  wire [SN_W-1:0] sn_l1_value_s16[0:4];
  wire [BOX_W-1:0] sn_l1_box_s16[0:4];
  reg [SN_W-1:0] sn_l2_value_s17[0:2];
  reg [BOX_W-1:0] sn_l2_box_s17[0:2];
  wire [SN_W-1:0] sn_l3_value_s17;
  wire [BOX_W-1:0] sn_l3_box_s17;
  reg [SN_W-1:0] sn_best_s18;
  reg [BOX_W-1:0] sn_box_s18;

  generate
    for (width = 0; width < 5; width = width + 1) begin : g_level1
      localparam [BOX_W-1:0] LOW = 2 * width;
      localparam [BOX_W-1:0] HIGH = 2 * width + 1;
      wire sn_take_high;

      assign sn_take_high = sn_value_s16[2*width+1] > sn_value_s16[2*width];
      assign sn_l1_value_s16[width] = sn_take_high ? sn_value_s16[2*width+1] : sn_value_s16[2*width];
      assign sn_l1_box_s16[width] = sn_take_high ? HIGH : LOW;
    end
  endgenerate

  always @(posedge clk) begin
    if (sn_l1_value_s16[1] > sn_l1_value_s16[0]) begin
      sn_l2_value_s17[0] <= sn_l1_value_s16[1];
      sn_l2_box_s17[0]   <= sn_l1_box_s16[1];
    end else begin
      sn_l2_value_s17[0] <= sn_l1_value_s16[0];
      sn_l2_box_s17[0]   <= sn_l1_box_s16[0];
    end
    if (sn_l1_value_s16[3] > sn_l1_value_s16[2]) begin
      sn_l2_value_s17[1] <= sn_l1_value_s16[3];
      sn_l2_box_s17[1]   <= sn_l1_box_s16[3];
    end else begin
      sn_l2_value_s17[1] <= sn_l1_value_s16[2];
      sn_l2_box_s17[1]   <= sn_l1_box_s16[2];
    end
    sn_l2_value_s17[2] <= sn_l1_value_s16[4];
    sn_l2_box_s17[2]   <= sn_l1_box_s16[4];
  end

  assign sn_l3_value_s17 = (sn_l2_value_s17[1] > sn_l2_value_s17[0]) ? sn_l2_value_s17[1] :
      sn_l2_value_s17[0];
  assign sn_l3_box_s17 = (sn_l2_value_s17[1] > sn_l2_value_s17[0]) ? sn_l2_box_s17[1] :
      sn_l2_box_s17[0];

  always @(posedge clk) begin
    if (sn_l2_value_s17[2] > sn_l3_value_s17) begin
      sn_best_s18 <= sn_l2_value_s17[2];
      sn_box_s18  <= sn_l2_box_s17[2];
    end else begin
      sn_best_s18 <= sn_l3_value_s17;
      sn_box_s18  <= sn_l3_box_s17;
    end
  end

  assign sn_best     = sn_best_s18;
  assign sn_best_box = sn_box_s18;

endmodule
