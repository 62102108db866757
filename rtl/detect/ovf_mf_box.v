// ----------------------------------------------------------------------------
// ovf_mf_box.v: boxcar sums over the trial history
// ----------------------------------------------------------------------------
module ovf_mf_box #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    box_value,
    box_hist,
    box_sums
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer HIST_W = HIST_DEPTH * STATE_W;
  localparam integer SUM_W = STATE_W + 5;
  localparam integer TAPS = BOX_MAX;

  input clk;
  input [STATE_W-1:0] box_value;
  input [HIST_W-1:0] box_hist;
  output [N_BOX*SUM_W-1:0] box_sums;

  // sign extension of one tap
  function signed [SUM_W-1:0] tap;
    input [STATE_W-1:0] value;
    begin
      tap = {{(SUM_W - STATE_W) {value[STATE_W-1]}}, value};
    end
  endfunction

  // ==========================================================================
  // Taps, newest first
  // ==========================================================================
  wire signed [SUM_W-1:0] box_tap_s4[0:TAPS-1];

  genvar tap_index;
  generate
    assign box_tap_s4[0] = tap(box_value);
    for (tap_index = 1; tap_index < TAPS; tap_index = tap_index + 1) begin : g_tap
      assign box_tap_s4[tap_index] = tap(box_hist[(tap_index-1)*STATE_W+:STATE_W]);
    end
  endgenerate

  // ==========================================================================
  // Stage 1: pairs and quads
  // ==========================================================================
  wire signed [SUM_W-1:0] box_pair_s4  [0:TAPS/2-1];
  reg signed  [SUM_W-1:0] box_quad_s5  [0:TAPS/4-1];
  reg signed  [SUM_W-1:0] box_pair0_s5;
  reg signed  [SUM_W-1:0] box_pair2_s5;
  reg signed  [SUM_W-1:0] box_tap0_s5;
  reg signed  [SUM_W-1:0] box_tap2_s5;
  integer                 quad;

  generate
    for (tap_index = 0; tap_index < TAPS / 2; tap_index = tap_index + 1) begin : g_pair
      assign box_pair_s4[tap_index] = box_tap_s4[2*tap_index] + box_tap_s4[2*tap_index+1];
    end
  endgenerate

  always @(posedge clk) begin
    for (quad = 0; quad < TAPS / 4; quad = quad + 1) begin
      box_quad_s5[quad] <= box_pair_s4[2*quad] + box_pair_s4[2*quad+1];
    end
    box_pair0_s5 <= box_pair_s4[0];
    box_pair2_s5 <= box_pair_s4[2];
    box_tap0_s5  <= box_tap_s4[0];
    box_tap2_s5  <= box_tap_s4[2];
  end

  // ==========================================================================
  // Stage 2: octets, halves and the narrow boxes
  // ==========================================================================
  wire signed [SUM_W-1:0] box_oct0_s5;
  wire signed [SUM_W-1:0] box_oct1_s5;
  wire signed [SUM_W-1:0] box_oct2_s5;
  wire signed [SUM_W-1:0] box_oct3_s5;
  reg signed  [SUM_W-1:0] box_half0_s6;
  reg signed  [SUM_W-1:0] box_half1_s6;
  reg signed  [SUM_W-1:0] box_oct2_s6;
  reg signed  [SUM_W-1:0] box_w1_s6;
  reg signed  [SUM_W-1:0] box_w2_s6;
  reg signed  [SUM_W-1:0] box_w3_s6;
  reg signed  [SUM_W-1:0] box_w4_s6;
  reg signed  [SUM_W-1:0] box_w6_s6;
  reg signed  [SUM_W-1:0] box_w8_s6;
  reg signed  [SUM_W-1:0] box_w12_s6;

  assign box_oct0_s5 = box_quad_s5[0] + box_quad_s5[1];
  assign box_oct1_s5 = box_quad_s5[2] + box_quad_s5[3];
  assign box_oct2_s5 = box_quad_s5[4] + box_quad_s5[5];
  assign box_oct3_s5 = box_quad_s5[6] + box_quad_s5[7];

  always @(posedge clk) begin
    box_half0_s6 <= box_oct0_s5 + box_oct1_s5;
    box_half1_s6 <= box_oct2_s5 + box_oct3_s5;
    box_oct2_s6  <= box_oct2_s5;
    box_w1_s6    <= box_tap0_s5;
    box_w2_s6    <= box_pair0_s5;
    box_w3_s6    <= box_pair0_s5 + box_tap2_s5;
    box_w4_s6    <= box_quad_s5[0];
    box_w6_s6    <= box_quad_s5[0] + box_pair2_s5;
    box_w8_s6    <= box_oct0_s5;
    box_w12_s6   <= box_oct0_s5 + box_quad_s5[2];
  end

  // ==========================================================================
  // Stage 3: wide boxes
  // ==========================================================================
  reg signed [SUM_W-1:0] box_sum_s7[0:N_BOX-1];

  always @(posedge clk) begin
    box_sum_s7[0] <= box_w1_s6;
    box_sum_s7[1] <= box_w2_s6;
    box_sum_s7[2] <= box_w3_s6;
    box_sum_s7[3] <= box_w4_s6;
    box_sum_s7[4] <= box_w6_s6;
    box_sum_s7[5] <= box_w8_s6;
    box_sum_s7[6] <= box_w12_s6;
    box_sum_s7[7] <= box_half0_s6;
    box_sum_s7[8] <= box_half0_s6 + box_oct2_s6;
    box_sum_s7[9] <= box_half0_s6 + box_half1_s6;
  end

  generate
    for (tap_index = 0; tap_index < N_BOX; tap_index = tap_index + 1) begin : g_out
      assign box_sums[tap_index*SUM_W+:SUM_W] = box_sum_s7[tap_index];
    end
  endgenerate

endmodule
