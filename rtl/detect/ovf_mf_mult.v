// ----------------------------------------------------------------------------
// ovf_mf_mult.v: pipelined unsigned multiplier
// ----------------------------------------------------------------------------
module ovf_mf_mult #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer A_W          = 16,
    parameter integer B_W          = 16,
    parameter integer PARTS        = 2
) (
    clk,
    a,
    b,
    product
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // B is cut into PARTS slices, each multiplied by A in the first stage. Two
  // slices take one more stage to add, four slices take two.
  localparam integer SLICE_W = (B_W + PARTS - 1) / PARTS;
  localparam integer B_PAD_W = SLICE_W * PARTS;
  localparam integer PART_W = A_W + SLICE_W;
  localparam integer PROD_W = A_W + B_W;
  localparam integer PAIR_W = A_W + 2 * SLICE_W;
  localparam integer FULL_W = A_W + B_PAD_W;

  input clk;
  input [A_W-1:0] a;
  input [B_W-1:0] b;
  output [PROD_W-1:0] product;

  wire [B_PAD_W-1:0] mul_b_pad;

  assign mul_b_pad = {{(B_PAD_W - B_W) {1'b0}}, b};

  // ==========================================================================
  // Slice products
  // ==========================================================================
  reg [PART_W-1:0] mul_part_s1[0:PARTS-1];
  integer slice;

  always @(posedge clk) begin
    for (slice = 0; slice < PARTS; slice = slice + 1) begin
      mul_part_s1[slice] <= a * mul_b_pad[slice*SLICE_W+:SLICE_W];
    end
  end

  // ==========================================================================
  // Sums
  // ==========================================================================
  generate
    if (PARTS == 2) begin : g_two
      // The padded slice product is wider than A x B, whose upper bits stay zero.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [FULL_W-1:0] mul_sum_s2;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        mul_sum_s2 <= {{SLICE_W{1'b0}}, mul_part_s1[0]} + ({{SLICE_W{1'b0}}, mul_part_s1[1]} << SLICE_W);
      end

      assign product = mul_sum_s2[PROD_W-1:0];
    end else begin : g_four
      reg [PAIR_W-1:0] mul_pair_lo_s2;
      reg [PAIR_W-1:0] mul_pair_hi_s2;
      /* verilator lint_off UNUSEDSIGNAL */
      reg [FULL_W-1:0] mul_sum_s3;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        mul_pair_lo_s2 <= {{SLICE_W{1'b0}}, mul_part_s1[0]} + ({{SLICE_W{1'b0}}, mul_part_s1[1]} << SLICE_W);
        mul_pair_hi_s2 <= {{SLICE_W{1'b0}}, mul_part_s1[2]} + ({{SLICE_W{1'b0}}, mul_part_s1[3]} << SLICE_W);
        mul_sum_s3     <= {{(2 * SLICE_W) {1'b0}}, mul_pair_lo_s2} + ({{(2 * SLICE_W) {1'b0}}, mul_pair_hi_s2} << (2 * SLICE_W));
      end

      assign product = mul_sum_s3[PROD_W-1:0];
    end
  endgenerate

endmodule
