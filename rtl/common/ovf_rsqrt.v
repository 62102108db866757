// ----------------------------------------------------------------------------
// ovf_rsqrt.v: pipelined reciprocal square root
// ----------------------------------------------------------------------------
module ovf_rsqrt #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer TAG_WIDTH    = 1
) (
    clk,
    rst_n,
    in_valid,
    in_value,
    in_tag,
    out_valid,
    out_mant,
    out_shift,
    out_tag
);

  `include "ovf_params.vh"
  `include "ovf_rsqrt_table.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer NORM_W = 16;
  localparam integer SEED_W = 16;
  localparam integer SQUARE_W = 30;
  localparam integer HALF_W = 15;
  localparam integer PART_W = NORM_W + HALF_W;
  localparam integer T_W = 16;
  localparam integer PROD_W = SEED_W + T_W;
  localparam integer TRIPLE_W = SEED_W + 2;
  localparam integer DIFF_W = PROD_W + 1;
  localparam integer RSQ_STAGES = 6;

  localparam [RSQ_MANT_W-1:0] MANT_MAX = {RSQ_MANT_W{1'b1}};
  localparam [RSQ_SHIFT_W-1:0] SHIFT_ZERO = {RSQ_SHIFT_W{1'b0}};

  input clk;
  input rst_n;
  input in_valid;
  input [RSQ_IN_W-1:0] in_value;
  input [TAG_WIDTH-1:0] in_tag;
  output out_valid;
  output [RSQ_MANT_W-1:0] out_mant;
  output [RSQ_SHIFT_W-1:0] out_shift;
  output [TAG_WIDTH-1:0] out_tag;

  // k = (index of the most significant set bit) >> 1
  function [RSQ_SHIFT_W-2:0] msb_pair;
    input [RSQ_IN_W-1:0] value;
    integer pair;
    begin
      msb_pair = {(RSQ_SHIFT_W - 1) {1'b0}};
      for (pair = 0; pair < RSQ_IN_W / 2; pair = pair + 1) begin
        if (value[2*pair] | value[2*pair+1]) begin
          msb_pair = pair[RSQ_SHIFT_W-2:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Pipeline valid and tag
  // ==========================================================================
  reg     [RSQ_STAGES-1:0] rsq_valid_pipe;
  reg     [ TAG_WIDTH-1:0] rsq_tag_pipe   [0:RSQ_STAGES-1];
  integer                  stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsq_valid_pipe <= {RSQ_STAGES{1'b0}};
    end else begin
      rsq_valid_pipe <= {rsq_valid_pipe[RSQ_STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    rsq_tag_pipe[0] <= in_tag;
    for (stage = 1; stage < RSQ_STAGES; stage = stage + 1) begin
      rsq_tag_pipe[stage] <= rsq_tag_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Stage 1: normalize to 2^14 <= M < 2^16
  // ==========================================================================
  wire [RSQ_SHIFT_W-2:0] rsq_pair_s0;
  wire [RSQ_SHIFT_W-1:0] rsq_k_s0;
  wire [  RSQ_IN_W+13:0] rsq_scaled_s0;
  reg  [     NORM_W-1:0] rsq_m_s1;
  reg  [RSQ_SHIFT_W-1:0] rsq_k_s1;
  reg                    rsq_zero_s1;

  // V x 2^14 >> 2k is V << (14 - 2k) or V >> (2k - 14), whichever applies
  assign rsq_pair_s0   = msb_pair(in_value);
  assign rsq_k_s0      = {1'b0, rsq_pair_s0};
  assign rsq_scaled_s0 = {in_value, 14'd0} >> {rsq_pair_s0, 1'b0};

  always @(posedge clk) begin
    rsq_m_s1    <= rsq_scaled_s0[NORM_W-1:0];
    rsq_k_s1    <= rsq_k_s0;
    rsq_zero_s1 <= (in_value == {RSQ_IN_W{1'b0}});
  end

  // ==========================================================================
  // Stage 2: seed and its square from the table
  // ==========================================================================
  wire [SQUARE_W+SEED_W-1:0] rsq_entry_s1;
  reg  [         NORM_W-1:0] rsq_m_s2;
  reg  [         SEED_W-1:0] rsq_y0_s2;
  reg  [       SQUARE_W-1:0] rsq_square_s2;
  reg  [    RSQ_SHIFT_W-1:0] rsq_k_s2;
  reg                        rsq_zero_s2;

  assign rsq_entry_s1 = rsqrt_table(rsq_m_s1[NORM_W-1:NORM_W-6]);

  always @(posedge clk) begin
    rsq_m_s2      <= rsq_m_s1;
    rsq_y0_s2     <= rsq_entry_s1[SEED_W-1:0];
    rsq_square_s2 <= rsq_entry_s1[SQUARE_W+SEED_W-1:SEED_W];
    rsq_k_s2      <= rsq_k_s1;
    rsq_zero_s2   <= rsq_zero_s1;
  end

  // ==========================================================================
  // Stage 3: M x y0^2 as two half products
  // ==========================================================================
  reg [     PART_W-1:0] rsq_part_hi_s3;
  reg [     PART_W-1:0] rsq_part_lo_s3;
  reg [     SEED_W-1:0] rsq_y0_s3;
  reg [   TRIPLE_W-1:0] rsq_triple_s3;
  reg [RSQ_SHIFT_W-1:0] rsq_k_s3;
  reg                   rsq_zero_s3;

  always @(posedge clk) begin
    rsq_part_hi_s3 <= rsq_m_s2 * rsq_square_s2[SQUARE_W-1:HALF_W];
    rsq_part_lo_s3 <= rsq_m_s2 * rsq_square_s2[HALF_W-1:0];
    rsq_y0_s3      <= rsq_y0_s2;
    rsq_triple_s3  <= {2'b00, rsq_y0_s2} + {1'b0, rsq_y0_s2, 1'b0};
    rsq_k_s3       <= rsq_k_s2;
    rsq_zero_s3    <= rsq_zero_s2;
  end

  // ==========================================================================
  // Stage 4: t = (M x y0^2) >> 30
  // ==========================================================================
  // The low product's bits below 2^15 cannot carry into t, so they are
  // dropped before the add.
  wire [     PART_W-1:0] rsq_sum_s3;
  reg  [        T_W-1:0] rsq_t_s4;
  reg  [     SEED_W-1:0] rsq_y0_s4;
  reg  [   TRIPLE_W-1:0] rsq_triple_s4;
  reg  [RSQ_SHIFT_W-1:0] rsq_k_s4;
  reg                    rsq_zero_s4;

  assign rsq_sum_s3 = rsq_part_hi_s3 + {{HALF_W{1'b0}}, rsq_part_lo_s3[PART_W-1:HALF_W]};

  always @(posedge clk) begin
    rsq_t_s4      <= rsq_sum_s3[PART_W-1:HALF_W];
    rsq_y0_s4     <= rsq_y0_s3;
    rsq_triple_s4 <= rsq_triple_s3;
    rsq_k_s4      <= rsq_k_s3;
    rsq_zero_s4   <= rsq_zero_s3;
  end

  // ==========================================================================
  // Stage 5: y0 x t
  // ==========================================================================
  reg [     PROD_W-1:0] rsq_prod_s5;
  reg [   TRIPLE_W-1:0] rsq_triple_s5;
  reg [RSQ_SHIFT_W-1:0] rsq_k_s5;
  reg                   rsq_zero_s5;

  always @(posedge clk) begin
    rsq_prod_s5   <= rsq_y0_s4 * rsq_t_s4;
    rsq_triple_s5 <= rsq_triple_s4;
    rsq_k_s5      <= rsq_k_s4;
    rsq_zero_s5   <= rsq_zero_s4;
  end

  // ==========================================================================
  // Stage 6: y = (y0 x (49152 - t)) >> 15 = (3 y0 x 2^14 - y0 x t) >> 15
  // ==========================================================================
  wire signed [DIFF_W-1:0] rsq_diff_s5;
  wire signed [DIFF_W-1:0] rsq_y_s5;
  reg  [RSQ_MANT_W-1:0]    rsq_mant_s6;
  reg  [RSQ_SHIFT_W-1:0]   rsq_shift_s6;

  assign rsq_diff_s5 = $signed({1'b0, rsq_triple_s5, 14'd0}) - $signed({1'b0, rsq_prod_s5});
  assign rsq_y_s5    = rsq_diff_s5 >>> HALF_W;

  always @(posedge clk) begin
    if (rsq_zero_s5) begin
      rsq_mant_s6  <= MANT_MAX;
      rsq_shift_s6 <= SHIFT_ZERO;
    end else begin
      if (rsq_y_s5 > $signed({{(DIFF_W - RSQ_MANT_W) {1'b0}}, MANT_MAX})) begin
        rsq_mant_s6 <= MANT_MAX;
      end else begin
        rsq_mant_s6 <= rsq_y_s5[RSQ_MANT_W-1:0];
      end
      rsq_shift_s6 <= rsq_k_s5;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign out_valid = rsq_valid_pipe[RSQ_STAGES-1];
  assign out_mant  = rsq_mant_s6;
  assign out_shift = rsq_shift_s6;
  assign out_tag   = rsq_tag_pipe[RSQ_STAGES-1];

endmodule
