// ----------------------------------------------------------------------------
// ovf_norm_update.v: clipped mean and variance update, write-back
// ----------------------------------------------------------------------------
module ovf_norm_update #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    act_clip,
    act_var_min,
    valid_s12,
    update_s12,
    seed_s12,
    limit_s12,
    alpha_s12,
    beam_s12,
    chan_s12,
    x_s12,
    diff_s12,
    mean_s12,
    var_s12,
    sigma_s12,
    wr_en_s19,
    wr_bank_s19,
    wr_addr_s19,
    wr_data_s19
);

  `include "ovf_params.vh"
  `include "ovf_norm_sizes.vh"

  localparam [VAR_W-1:0] VAR_MAX = {VAR_W{1'b1}};
  localparam integer SIGMA_LO_W = SIGMA_W / 2;
  localparam integer SIGMA_HI_W = SIGMA_W - SIGMA_LO_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input [CLIP_W-1:0] act_clip;
  input [VAR_W-1:0] act_var_min;
  input valid_s12;
  input update_s12;
  input seed_s12;
  input limit_s12;
  input [SHIFT_W-1:0] alpha_s12;
  input [BEAM_W-1:0] beam_s12;
  input [CHAN_W-1:0] chan_s12;
  input [SAMPLE_W-1:0] x_s12;
  input [DIFF_W-1:0] diff_s12;
  input [MEAN_W-1:0] mean_s12;
  input [VAR_W-1:0] var_s12;
  input [SIGMA_W-1:0] sigma_s12;
  output reg wr_en_s19;
  output reg wr_bank_s19;
  output reg [RAM_ADDR_W-1:0] wr_addr_s19;
  output reg [STAT_W-1:0] wr_data_s19;

  // ==========================================================================
  // Stage 12: clip limit product
  // ==========================================================================
  wire [SIGMA_LO_W+CLIP_W-1:0] lprod_lo_s12 = sigma_s12[SIGMA_LO_W-1:0] * act_clip;
  wire [SIGMA_HI_W+CLIP_W-1:0] lprod_hi_s12 = sigma_s12[SIGMA_W-1:SIGMA_LO_W] * act_clip;

  // ==========================================================================
  // Stages 13 and 14: clip limit and limited difference
  // ==========================================================================
  reg                          valid_s13;
  reg                          seed_s13;
  reg                          limit_s13;
  reg  [          SHIFT_W-1:0] alpha_s13;
  reg  [           MEAN_W-1:0] sample_x_s13;
  reg  [       RAM_ADDR_W-1:0] addr_s13;
  reg                          bank_s13;
  reg  [           DIFF_W-1:0] diff_s13;
  reg  [           MEAN_W-1:0] mean_s13;
  reg  [            VAR_W-1:0] var_s13;
  reg  [SIGMA_LO_W+CLIP_W-1:0] lprod_lo_s13;
  reg  [SIGMA_HI_W+CLIP_W-1:0] lprod_hi_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s13 <= 1'b0;
    else valid_s13 <= valid_s12 & update_s12;
  end

  always @(posedge clk) begin
    if (valid_s12) begin
      seed_s13     <= seed_s12;
      limit_s13    <= limit_s12;
      alpha_s13    <= alpha_s12;
      sample_x_s13 <= {x_s12, 8'd0};
      addr_s13     <= {beam_s12, chan_s12[CHAN_W-1:1]};
      bank_s13     <= chan_s12[0];
      diff_s13     <= diff_s12;
      mean_s13     <= mean_s12;
      var_s13      <= var_s12;
      lprod_lo_s13 <= lprod_lo_s12;
      lprod_hi_s13 <= lprod_hi_s12;
    end
  end

  // The low four bits are the fraction of the Q4.4 clip and are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LPROD_W-1:0] lprod_s13 = ({lprod_hi_s13, {SIGMA_LO_W{1'b0}}}) + {{SIGMA_HI_W{1'b0}}, lprod_lo_s13};
  /* verilator lint_on UNUSEDSIGNAL */

  reg valid_s14;
  reg seed_s14;
  reg limit_s14;
  reg [SHIFT_W-1:0] alpha_s14;
  reg [MEAN_W-1:0] sample_x_s14;
  reg [RAM_ADDR_W-1:0] addr_s14;
  reg bank_s14;
  reg [DIFF_W-1:0] diff_s14;
  reg [MEAN_W-1:0] mean_s14;
  reg [VAR_W-1:0] var_s14;
  reg [LIMIT_W-1:0] climit_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s14 <= 1'b0;
    else valid_s14 <= valid_s13;
  end

  always @(posedge clk) begin
    if (valid_s13) begin
      seed_s14     <= seed_s13;
      limit_s14    <= limit_s13;
      alpha_s14    <= alpha_s13;
      sample_x_s14 <= sample_x_s13;
      addr_s14     <= addr_s13;
      bank_s14     <= bank_s13;
      diff_s14     <= diff_s13;
      mean_s14     <= mean_s13;
      var_s14      <= var_s13;
      climit_s14   <= lprod_s13[LPROD_W-1:4];
    end
  end

  wire signed [LIMIT_W:0] diff_wide_s14 = {{(LIMIT_W + 1 - DIFF_W) {diff_s14[DIFF_W-1]}}, diff_s14};
  wire signed [LIMIT_W:0] climit_pos_s14 = $signed({1'b0, climit_s14});
  wire signed [LIMIT_W:0] climit_neg_s14 = -climit_pos_s14;

  reg signed [DIFF_W-1:0] dlim_s14;
  always @(*) begin
    if (!limit_s14) dlim_s14 = diff_s14;
    else if (diff_wide_s14 > climit_pos_s14) dlim_s14 = climit_pos_s14[DIFF_W-1:0];
    else if (diff_wide_s14 < climit_neg_s14) dlim_s14 = climit_neg_s14[DIFF_W-1:0];
    else dlim_s14 = diff_s14;
  end

  // ==========================================================================
  // Stage 15: mean update and square products
  // ==========================================================================
  reg                  valid_s15;
  reg                  seed_s15;
  reg [   SHIFT_W-1:0] alpha_s15;
  reg [    MEAN_W-1:0] sample_x_s15;
  reg [RAM_ADDR_W-1:0] addr_s15;
  reg                  bank_s15;
  reg [    DIFF_W-1:0] dlim_s15;
  reg [    MEAN_W-1:0] mean_s15;
  reg [     VAR_W-1:0] var_s15;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s15 <= 1'b0;
    else valid_s15 <= valid_s14;
  end

  always @(posedge clk) begin
    if (valid_s14) begin
      seed_s15     <= seed_s14;
      alpha_s15    <= alpha_s14;
      sample_x_s15 <= sample_x_s14;
      addr_s15     <= addr_s14;
      bank_s15     <= bank_s14;
      dlim_s15     <= dlim_s14;
      mean_s15     <= mean_s14;
      var_s15      <= var_s14;
    end
  end

  wire signed [DIFF_W-1:0] dstep_s15 = $signed(dlim_s15) >>> alpha_s15;
  wire signed [MEAN_W+1:0] mean_sum_s15 = $signed({2'b00, mean_s15}) + dstep_s15;

  reg [MEAN_W-1:0] mean_next_s15;
  always @(*) begin
    if (seed_s15) mean_next_s15 = sample_x_s15;
    else if (mean_sum_s15 < 0) mean_next_s15 = {MEAN_W{1'b0}};
    else if (mean_sum_s15[MEAN_W]) mean_next_s15 = {MEAN_W{1'b1}};
    else mean_next_s15 = mean_sum_s15[MEAN_W-1:0];
  end

  // D' = hi x 2^9 + lo, hi signed and lo unsigned
  wire signed [    DIFF_W+9:0] sq_lo_s15 = $signed(dlim_s15) * $signed({1'b0, dlim_s15[8:0]});
  wire signed [    DIFF_W+7:0] sq_hi_s15 = $signed(dlim_s15) * $signed(dlim_s15[DIFF_W-1:9]);

  // ==========================================================================
  // Stages 16 to 18: variance update
  // ==========================================================================
  reg                          valid_s16;
  reg                          seed_s16;
  reg         [   SHIFT_W-1:0] alpha_s16;
  reg         [RAM_ADDR_W-1:0] addr_s16;
  reg                          bank_s16;
  reg         [    MEAN_W-1:0] mean_next_s16;
  reg         [     VAR_W-1:0] var_s16;
  reg         [    DIFF_W+9:0] sq_lo_s16;
  reg         [    DIFF_W+7:0] sq_hi_s16;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s16 <= 1'b0;
    else valid_s16 <= valid_s15;
  end

  always @(posedge clk) begin
    if (valid_s15) begin
      seed_s16      <= seed_s15;
      alpha_s16     <= alpha_s15;
      addr_s16      <= addr_s15;
      bank_s16      <= bank_s15;
      mean_next_s16 <= mean_next_s15;
      var_s16       <= var_s15;
      sq_lo_s16     <= sq_lo_s15;
      sq_hi_s16     <= sq_hi_s15;
    end
  end

  // D' x D' is below 2^32, so the sum fits without its carry. Its low byte
  // is dropped by the variance term.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SQ_W-1:0] sq_hi_ext_s16 = {{(SQ_W - DIFF_W - 8) {sq_hi_s16[DIFF_W+7]}}, sq_hi_s16};
  wire signed [SQ_W-1:0] sq_lo_ext_s16 = {{(SQ_W - DIFF_W - 10) {sq_lo_s16[DIFF_W+9]}}, sq_lo_s16};
  wire signed [SQ_W-1:0] square_s16 = (sq_hi_ext_s16 <<< 9) + sq_lo_ext_s16;
  /* verilator lint_on UNUSEDSIGNAL */

  reg valid_s17;
  reg seed_s17;
  reg [SHIFT_W-1:0] alpha_s17;
  reg [RAM_ADDR_W-1:0] addr_s17;
  reg bank_s17;
  reg [MEAN_W-1:0] mean_next_s17;
  reg [VAR_W-1:0] var_s17;
  reg [SQ_W-9:0] square_s17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s17 <= 1'b0;
    else valid_s17 <= valid_s16;
  end

  always @(posedge clk) begin
    if (valid_s16) begin
      seed_s17      <= seed_s16;
      alpha_s17     <= alpha_s16;
      addr_s17      <= addr_s16;
      bank_s17      <= bank_s16;
      mean_next_s17 <= mean_next_s16;
      var_s17       <= var_s16;
      square_s17    <= square_s16[SQ_W-1:8];
    end
  end

  wire signed [VSTEP_W-1:0] vdelta_s17 = $signed(
      {1'b0, square_s17}
  ) - $signed(
      {{(VSTEP_W - VAR_W) {1'b0}}, var_s17}
  );
  wire signed [VSTEP_W-1:0] vstep_s17 = vdelta_s17 >>> alpha_s17;

  reg valid_s18;
  reg seed_s18;
  reg [RAM_ADDR_W-1:0] addr_s18;
  reg bank_s18;
  reg [MEAN_W-1:0] mean_next_s18;
  reg [VAR_W-1:0] var_s18;
  reg [VSTEP_W-1:0] vstep_s18;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s18 <= 1'b0;
    else valid_s18 <= valid_s17;
  end

  always @(posedge clk) begin
    if (valid_s17) begin
      seed_s18      <= seed_s17;
      addr_s18      <= addr_s17;
      bank_s18      <= bank_s17;
      mean_next_s18 <= mean_next_s17;
      var_s18       <= var_s17;
      vstep_s18     <= vstep_s17;
    end
  end

  wire signed [VSTEP_W:0] var_sum_s18 = $signed(
      {{(VSTEP_W + 1 - VAR_W) {1'b0}}, var_s18}
  ) + $signed(
      vstep_s18
  );
  wire signed [VSTEP_W:0] var_min_s18 = $signed({{(VSTEP_W + 1 - VAR_W) {1'b0}}, act_var_min});
  wire signed [VSTEP_W:0] var_max_s18 = $signed({{(VSTEP_W + 1 - VAR_W) {1'b0}}, VAR_MAX});

  reg [VAR_W-1:0] var_next_s18;
  always @(*) begin
    if (seed_s18) var_next_s18 = act_var_min;
    else if (var_sum_s18 < var_min_s18) var_next_s18 = act_var_min;
    else if (var_sum_s18 > var_max_s18) var_next_s18 = VAR_MAX;
    else var_next_s18 = var_sum_s18[VAR_W-1:0];
  end

  // ==========================================================================
  // Stage 19: write-back
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_en_s19 <= 1'b0;
    else wr_en_s19 <= valid_s18;
  end

  always @(posedge clk) begin
    if (valid_s18) begin
      wr_bank_s19 <= bank_s18;
      wr_addr_s19 <= addr_s18;
      wr_data_s19 <= {mean_next_s18, var_next_s18};
    end
  end

endmodule
