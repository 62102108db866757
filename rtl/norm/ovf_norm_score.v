// ----------------------------------------------------------------------------
// ovf_norm_score.v: z-score and sigma from the reciprocal square root
// ----------------------------------------------------------------------------
module ovf_norm_score #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    rsq_valid_s8,
    rsq_mant_s8,
    rsq_shift_s8,
    beat_s8,
    update_s8,
    seed_s8,
    limit_s8,
    alpha_s8,
    diff_s8,
    mean_s8,
    var_s8,
    valid_s12,
    beat_s12,
    update_s12,
    seed_s12,
    limit_s12,
    alpha_s12,
    diff_s12,
    mean_s12,
    var_s12,
    sigma_s12,
    z_s12
);

  `include "ovf_params.vh"
  `include "ovf_norm_sizes.vh"

  localparam signed [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam signed [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input rsq_valid_s8;
  input [RSQ_MANT_W-1:0] rsq_mant_s8;
  input [RSQ_SHIFT_W-1:0] rsq_shift_s8;
  input [BEAT_W-1:0] beat_s8;
  input update_s8;
  input seed_s8;
  input limit_s8;
  input [SHIFT_W-1:0] alpha_s8;
  input [DIFF_W-1:0] diff_s8;
  input [MEAN_W-1:0] mean_s8;
  input [VAR_W-1:0] var_s8;
  output reg valid_s12;
  output reg [BEAT_W-1:0] beat_s12;
  output reg update_s12;
  output reg seed_s12;
  output reg limit_s12;
  output reg [SHIFT_W-1:0] alpha_s12;
  output reg [DIFF_W-1:0] diff_s12;
  output reg [MEAN_W-1:0] mean_s12;
  output reg [VAR_W-1:0] var_s12;
  output reg [SIGMA_W-1:0] sigma_s12;
  output reg [Z_W-1:0] z_s12;

  // ==========================================================================
  // Stage 9: reciprocal square root register
  // ==========================================================================
  // The z and sigma products each get their own copy of the mantissa, so the
  // shared unit's output flops drive two registers and no multiplier.
  reg valid_s9;
  reg [BEAT_W-1:0] beat_s9;
  reg update_s9;
  reg seed_s9;
  reg limit_s9;
  reg [SHIFT_W-1:0] alpha_s9;
  reg [DIFF_W-1:0] diff_s9;
  reg [MEAN_W-1:0] mean_s9;
  reg [VAR_W-1:0] var_s9;
  reg [RSQ_SHIFT_W-1:0] k_s9;
  (* keep *) reg [RSQ_MANT_W-1:0] zmant_s9;
  (* keep *) reg [RSQ_MANT_W-1:0] smant_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s9 <= 1'b0;
    else valid_s9 <= rsq_valid_s8;
  end

  always @(posedge clk) begin
    if (rsq_valid_s8) begin
      beat_s9   <= beat_s8;
      update_s9 <= update_s8;
      seed_s9   <= seed_s8;
      limit_s9  <= limit_s8;
      alpha_s9  <= alpha_s8;
      diff_s9   <= diff_s8;
      mean_s9   <= mean_s8;
      var_s9    <= var_s8;
      k_s9      <= rsq_shift_s8;
      zmant_s9  <= rsq_mant_s8;
      smant_s9  <= rsq_mant_s8;
    end
  end

  // ==========================================================================
  // Stages 9 and 10: z and sigma products
  // ==========================================================================
  // Each product is split on the mantissa byte and summed in the next stage.
  wire signed [DIFF_W+8:0] zprod_lo_s9 = $signed(diff_s9) * $signed({1'b0, zmant_s9[7:0]});
  wire signed [DIFF_W+8:0] zprod_hi_s9 = $signed(diff_s9) * $signed({1'b0, zmant_s9[15:8]});
  wire [VAR_W+7:0] sprod_lo_s9 = var_s9 * smant_s9[7:0];
  wire [VAR_W+7:0] sprod_hi_s9 = var_s9 * smant_s9[15:8];

  reg valid_s10;
  reg [BEAT_W-1:0] beat_s10;
  reg update_s10;
  reg seed_s10;
  reg limit_s10;
  reg [SHIFT_W-1:0] alpha_s10;
  reg [DIFF_W-1:0] diff_s10;
  reg [MEAN_W-1:0] mean_s10;
  reg [VAR_W-1:0] var_s10;
  reg [RSQ_SHIFT_W-1:0] k_s10;
  reg [DIFF_W+8:0] zprod_lo_s10;
  reg [DIFF_W+8:0] zprod_hi_s10;
  reg [VAR_W+7:0] sprod_lo_s10;
  reg [VAR_W+7:0] sprod_hi_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s10 <= 1'b0;
    else valid_s10 <= valid_s9;
  end

  always @(posedge clk) begin
    if (valid_s9) begin
      beat_s10     <= beat_s9;
      update_s10   <= update_s9;
      seed_s10     <= seed_s9;
      limit_s10    <= limit_s9;
      alpha_s10    <= alpha_s9;
      diff_s10     <= diff_s9;
      mean_s10     <= mean_s9;
      var_s10      <= var_s9;
      k_s10        <= k_s9;
      zprod_lo_s10 <= zprod_lo_s9;
      zprod_hi_s10 <= zprod_hi_s9;
      sprod_lo_s10 <= sprod_lo_s9;
      sprod_hi_s10 <= sprod_hi_s9;
    end
  end

  wire signed [ZPROD_W-1:0] zprod_hi_ext_s10 = {
    {(ZPROD_W - DIFF_W - 9) {zprod_hi_s10[DIFF_W+8]}}, zprod_hi_s10
  };
  wire signed [ZPROD_W-1:0] zprod_lo_ext_s10 = {
    {(ZPROD_W - DIFF_W - 9) {zprod_lo_s10[DIFF_W+8]}}, zprod_lo_s10
  };
  wire signed [ZPROD_W-1:0] zprod_s10 = (zprod_hi_ext_s10 <<< 8) + zprod_lo_ext_s10;
  wire [SPROD_W-1:0] sprod_s10 = ({sprod_hi_s10, 8'd0}) + {8'd0, sprod_lo_s10};

  // ==========================================================================
  // Stage 11: z and sigma scaling
  // ==========================================================================
  reg valid_s11;
  reg [BEAT_W-1:0] beat_s11;
  reg update_s11;
  reg seed_s11;
  reg limit_s11;
  reg [SHIFT_W-1:0] alpha_s11;
  reg [DIFF_W-1:0] diff_s11;
  reg [MEAN_W-1:0] mean_s11;
  reg [VAR_W-1:0] var_s11;
  reg [RSQ_SHIFT_W-1:0] k_s11;
  reg [ZPROD_W-1:0] zprod_s11;
  reg [SPROD_W-1:0] sprod_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s11 <= 1'b0;
    else valid_s11 <= valid_s10;
  end

  always @(posedge clk) begin
    if (valid_s10) begin
      beat_s11   <= beat_s10;
      update_s11 <= update_s10;
      seed_s11   <= seed_s10;
      limit_s11  <= limit_s10;
      alpha_s11  <= alpha_s10;
      diff_s11   <= diff_s10;
      mean_s11   <= mean_s10;
      var_s11    <= var_s10;
      k_s11      <= k_s10;
      zprod_s11  <= zprod_s10;
      sprod_s11  <= sprod_s10;
    end
  end

  wire [5:0] zshift_s11 = 6'd15 + {1'b0, k_s11};
  wire [5:0] sshift_s11 = 6'd11 + {1'b0, k_s11};
  wire signed [ZPROD_W-1:0] zscaled_s11 = $signed(zprod_s11) >>> zshift_s11;
  // A shift of at least 11 leaves the top bits clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPROD_W-1:0] sigma_full_s11 = sprod_s11 >> sshift_s11;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [Z_W-1:0] z_s11;
  always @(*) begin
    if (!update_s11 || seed_s11) z_s11 = {Z_W{1'b0}};
    else if (zscaled_s11 > $signed({{(ZPROD_W - Z_W) {1'b0}}, Z_MAX})) z_s11 = Z_MAX;
    else if (zscaled_s11 < $signed({{(ZPROD_W - Z_W) {1'b1}}, Z_MIN})) z_s11 = Z_MIN;
    else z_s11 = zscaled_s11[Z_W-1:0];
  end

  // ==========================================================================
  // Stage 12: z, sigma and the fields for the update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s12 <= 1'b0;
    else valid_s12 <= valid_s11;
  end

  always @(posedge clk) begin
    if (valid_s11) begin
      beat_s12   <= beat_s11;
      update_s12 <= update_s11;
      seed_s12   <= seed_s11;
      limit_s12  <= limit_s11;
      alpha_s12  <= alpha_s11;
      diff_s12   <= diff_s11;
      mean_s12   <= mean_s11;
      var_s12    <= var_s11;
      sigma_s12  <= sigma_full_s11[SIGMA_W-1:0];
      z_s12      <= z_s11;
    end
  end

endmodule
