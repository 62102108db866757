// ----------------------------------------------------------------------------
// ovf_norm_stats.v: running channel statistics and z-score
// ----------------------------------------------------------------------------
module ovf_norm_stats #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    ing_valid,
    ing_ready,
    ing_mark,
    ing_cfg,
    ing_beam,
    ing_chan,
    ing_gap,
    ing_blank,
    ing_epoch,
    ing_x,
    cfg_norm_ctrl,
    cfg_norm_var_min,
    nst_valid,
    nst_ready,
    nst_mark,
    nst_cfg,
    nst_beam,
    nst_chan,
    nst_gap,
    nst_blank,
    nst_epoch,
    nst_x,
    nst_z
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input ing_valid;
  output ing_ready;
  input ing_mark;
  input ing_cfg;
  input [BEAM_W-1:0] ing_beam;
  input [CHAN_W-1:0] ing_chan;
  input ing_gap;
  input ing_blank;
  input [EPOCH_W-1:0] ing_epoch;
  input [SAMPLE_W-1:0] ing_x;
  // Only the fields in use are read from the pending registers.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_norm_ctrl;
  input [31:0] cfg_norm_var_min;
  /* verilator lint_on UNUSEDSIGNAL */
  output nst_valid;
  input nst_ready;
  output nst_mark;
  output nst_cfg;
  output [BEAM_W-1:0] nst_beam;
  output [CHAN_W-1:0] nst_chan;
  output nst_gap;
  output nst_blank;
  output [EPOCH_W-1:0] nst_epoch;
  output [SAMPLE_W-1:0] nst_x;
  output [Z_W-1:0] nst_z;

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer SHIFT_W = 4;
  localparam integer CLIP_W = 8;
  localparam integer COUNT_W = 16;
  localparam integer DIFF_W = MEAN_W + 1;
  localparam integer STAT_W = MEAN_W + VAR_W;
  localparam integer RAM_DEPTH = N_BEAM * N_CHAN / 2;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam integer ZPROD_W = DIFF_W + RSQ_MANT_W;
  localparam integer SPROD_W = VAR_W + RSQ_MANT_W;
  localparam integer SIGMA_W = SPROD_W - 11;
  localparam integer LPROD_W = SIGMA_W + CLIP_W;
  localparam integer LIMIT_W = LPROD_W - 4;
  localparam integer SQ_W = 2 * DIFF_W;
  localparam integer VSTEP_W = SQ_W - 8 + 1;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer FLIGHT_W = 5;
  localparam integer BEAT_W = 4 + BEAM_W + CHAN_W + EPOCH_W + SAMPLE_W;
  localparam integer TAG_W_RSQ = BEAT_W + 3 + SHIFT_W + DIFF_W + MEAN_W + VAR_W;
  localparam integer OUT_W = BEAT_W + Z_W;

  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH[OUT_CNT_W-1:0];
  localparam integer LAST_CHAN_NUM = N_CHAN - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_CHAN_NUM[CHAN_W-1:0];

  localparam signed [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam signed [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};
  localparam [VAR_W-1:0] VAR_MAX = {VAR_W{1'b1}};

  // ==========================================================================
  // Functions
  // ==========================================================================
  // floor(log2(value)) for value >= 1
  function [SHIFT_W-1:0] floor_log2;
    input [COUNT_W:0] value;
    integer bit_index;
    begin
      floor_log2 = {SHIFT_W{1'b0}};
      for (bit_index = 0; bit_index <= COUNT_W; bit_index = bit_index + 1)
      if (value[bit_index]) floor_log2 = bit_index[SHIFT_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Input acceptance and active configuration
  // ==========================================================================
  reg  [  EPOCH_W-1:0] act_epoch;
  reg  [  SHIFT_W-1:0] act_shift;
  reg  [   CLIP_W-1:0] act_clip;
  reg  [    VAR_W-1:0] act_var_min;
  reg  [OUT_CNT_W-1:0] out_credit_used;
  reg  [ FLIGHT_W-1:0] pipe_in_flight;

  wire                 epoch_change = ing_epoch != act_epoch;
  wire                 pipe_busy = pipe_in_flight != {FLIGHT_W{1'b0}};
  wire                 out_room = out_credit_used < OUT_FULL;

  // Out-of-reset flag
  wire                 nst_live_q;

  ovf_live_flag u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (nst_live_q)
  );

  // A new epoch waits until the pipeline is empty, so the stages that read the
  // active clip and floor never mix two configurations.
  assign ing_ready = nst_live_q & out_room & ~(epoch_change & pipe_busy);

  wire ing_take = ing_valid & ing_ready;
  wire [SHIFT_W-1:0] eff_shift = epoch_change ? cfg_norm_ctrl[NORM_SHIFT_LSB+:SHIFT_W] : act_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_epoch   <= {EPOCH_W{1'b0}};
      act_shift   <= RST_NORM_CTRL[NORM_SHIFT_LSB+:SHIFT_W];
      act_clip    <= RST_NORM_CTRL[NORM_CLIP_LSB+:CLIP_W];
      act_var_min <= RST_NORM_VAR_MIN[VAR_W-1:0];
    end else if (ing_take && epoch_change) begin
      act_epoch   <= ing_epoch;
      act_shift   <= cfg_norm_ctrl[NORM_SHIFT_LSB+:SHIFT_W];
      act_clip    <= cfg_norm_ctrl[NORM_CLIP_LSB+:CLIP_W];
      act_var_min <= cfg_norm_var_min[VAR_W-1:0];
    end
  end

  // ==========================================================================
  // Seeding count per beam
  // ==========================================================================
  reg [COUNT_W-1:0] seed_count[0:N_BEAM-1];

  wire [COUNT_W-1:0] count_s0 = ing_blank ? {COUNT_W{1'b0}} : seed_count[ing_beam];
  wire [COUNT_W:0] count_limit_s0 = {{COUNT_W{1'b0}}, 1'b1} << eff_shift;
  wire sample_s0 = ~ing_mark;
  wire update_s0 = sample_s0 & ~ing_gap;
  wire seed_s0 = update_s0 & (count_s0 == {COUNT_W{1'b0}});
  wire limit_s0 = {1'b0, count_s0} >= count_limit_s0;
  wire [SHIFT_W-1:0] alpha_s0 = limit_s0 ? eff_shift : floor_log2({1'b0, count_s0} + 1'b1);
  wire last_chan_s0 = ing_chan == LAST_CHAN;

  integer beam_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (beam_index = 0; beam_index < N_BEAM; beam_index = beam_index + 1)
      seed_count[beam_index] <= {COUNT_W{1'b0}};
    end else if (ing_take && sample_s0 && last_chan_s0) begin
      if (ing_gap) seed_count[ing_beam] <= count_s0;
      else if (limit_s0) seed_count[ing_beam] <= count_limit_s0[COUNT_W-1:0];
      else seed_count[ing_beam] <= count_s0 + 1'b1;
    end
  end

  // ==========================================================================
  // Statistics RAM, two banks by channel parity
  // ==========================================================================
  // Consecutive samples alternate banks, so a bank sees at most one read every
  // other cycle. A write that meets a read on its bank waits one cycle in the
  // bank's hold register. A beam and channel return only once per round, well
  // after their write-back, so reads never need forwarding.
  wire                  rd_en_s0 = ing_take & update_s0 & ~seed_s0;
  wire                  rd_bank_s0 = ing_chan[0];
  wire [RAM_ADDR_W-1:0] rd_addr_s0 = {ing_beam, ing_chan[CHAN_W-1:1]};

  reg                   wr_en_s18;
  reg                   wr_bank_s18;
  reg  [RAM_ADDR_W-1:0] wr_addr_s18;
  reg  [    STAT_W-1:0] wr_data_s18;

  reg  [           1:0] hold_valid;
  reg  [RAM_ADDR_W-1:0] hold_addr                                     [0:1];
  reg  [    STAT_W-1:0] hold_data                                     [0:1];
  wire [    STAT_W-1:0] ram_rdata                                     [0:1];
  wire [           1:0] ram_rd;
  wire [           1:0] ram_wr;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire                  bank_ce;
      wire                  bank_we;
      wire [RAM_ADDR_W-1:0] bank_addr;
      wire [    STAT_W-1:0] bank_wdata;

      assign ram_rd[bank] = rd_en_s0 & (rd_bank_s0 == bank);
      assign ram_wr[bank] = wr_en_s18 & (wr_bank_s18 == bank);
      assign bank_ce = ram_rd[bank] | ram_wr[bank] | hold_valid[bank];
      assign bank_we = ~ram_rd[bank] & (ram_wr[bank] | hold_valid[bank]);
      assign bank_addr    = ram_rd[bank] ? rd_addr_s0 : hold_valid[bank] ? hold_addr[bank] : wr_addr_s18;
      assign bank_wdata = hold_valid[bank] ? hold_data[bank] : wr_data_s18;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) hold_valid[bank] <= 1'b0;
        else hold_valid[bank] <= ram_rd[bank] & ram_wr[bank];
      end

      always @(posedge clk) begin
        if (ram_rd[bank] && ram_wr[bank]) begin
          hold_addr[bank] <= wr_addr_s18;
          hold_data[bank] <= wr_data_s18;
        end
      end

      ovf_sram_sp #(
          .WIDTH(STAT_W),
          .DEPTH(RAM_DEPTH)
      ) u_stats_ram (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (bank_ce),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(ram_rdata[bank])
      );
    end
  endgenerate

  // ==========================================================================
  // Stage 1: read data
  // ==========================================================================
  reg valid_s1;
  reg [BEAT_W-1:0] beat_s1;
  reg update_s1;
  reg seed_s1;
  reg limit_s1;
  reg read_s1;
  reg bank_s1;
  reg [SHIFT_W-1:0] alpha_s1;

  wire [BEAT_W-1:0] beat_s0 = {
    ing_mark, ing_cfg, ing_gap, ing_blank, ing_beam, ing_chan, ing_epoch, ing_x
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= ing_take;
  end

  always @(posedge clk) begin
    if (ing_take) begin
      beat_s1   <= beat_s0;
      update_s1 <= update_s0;
      seed_s1   <= seed_s0;
      limit_s1  <= limit_s0;
      read_s1   <= rd_en_s0;
      bank_s1   <= rd_bank_s0;
      alpha_s1  <= alpha_s0;
    end
  end

  wire        [ STAT_W-1:0] stat_s1 = read_s1 ? ram_rdata[bank_s1] : {STAT_W{1'b0}};
  wire        [ MEAN_W-1:0] mean_s1 = stat_s1[VAR_W+:MEAN_W];
  wire        [  VAR_W-1:0] var_s1 = stat_s1[VAR_W-1:0];
  wire        [ MEAN_W-1:0] sample_x_s1 = {beat_s1[SAMPLE_W-1:0], 8'd0};
  wire signed [ DIFF_W-1:0] diff_s1 = $signed({1'b0, sample_x_s1}) - $signed({1'b0, mean_s1});

  // ==========================================================================
  // Stage 2: reciprocal square root of the variance
  // ==========================================================================
  reg                       valid_s2;
  reg         [ BEAT_W-1:0] beat_s2;
  reg                       update_s2;
  reg                       seed_s2;
  reg                       limit_s2;
  reg         [SHIFT_W-1:0] alpha_s2;
  reg         [ MEAN_W-1:0] mean_s2;
  reg         [  VAR_W-1:0] var_s2;
  reg         [ DIFF_W-1:0] diff_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      beat_s2   <= beat_s1;
      update_s2 <= update_s1;
      seed_s2   <= seed_s1;
      limit_s2  <= limit_s1;
      alpha_s2  <= alpha_s1;
      mean_s2   <= mean_s1;
      var_s2    <= var_s1;
      diff_s2   <= diff_s1;
    end
  end

  wire                   rsq_valid_s8;
  wire [ RSQ_MANT_W-1:0] rsq_mant_s8;
  wire [RSQ_SHIFT_W-1:0] rsq_shift_s8;
  wire [  TAG_W_RSQ-1:0] rsq_tag_s8;

  ovf_rsqrt #(
      .TAG_WIDTH(TAG_W_RSQ)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2),
      .in_value ({{(RSQ_IN_W - VAR_W) {1'b0}}, var_s2}),
      .in_tag   ({beat_s2, update_s2, seed_s2, limit_s2, alpha_s2, diff_s2, mean_s2, var_s2}),
      .out_valid(rsq_valid_s8),
      .out_mant (rsq_mant_s8),
      .out_shift(rsq_shift_s8),
      .out_tag  (rsq_tag_s8)
  );

  // ==========================================================================
  // Stages 8 and 9: z and sigma products
  // ==========================================================================
  wire [ BEAT_W-1:0] beat_s8;
  wire               update_s8;
  wire               seed_s8;
  wire               limit_s8;
  wire [SHIFT_W-1:0] alpha_s8;
  wire [ DIFF_W-1:0] diff_s8;
  wire [ MEAN_W-1:0] mean_s8;
  wire [  VAR_W-1:0] var_s8;

  assign {beat_s8, update_s8, seed_s8, limit_s8, alpha_s8, diff_s8, mean_s8, var_s8} = rsq_tag_s8;

  // Each product is split on the mantissa byte and summed in the next stage.
  wire signed [     DIFF_W+8:0] zprod_lo_s8 = $signed(diff_s8) * $signed({1'b0, rsq_mant_s8[7:0]});
  wire signed [     DIFF_W+8:0] zprod_hi_s8 = $signed(diff_s8) * $signed({1'b0, rsq_mant_s8[15:8]});
  wire        [      VAR_W+7:0] sprod_lo_s8 = var_s8 * rsq_mant_s8[7:0];
  wire        [      VAR_W+7:0] sprod_hi_s8 = var_s8 * rsq_mant_s8[15:8];

  reg                           valid_s9;
  reg         [     BEAT_W-1:0] beat_s9;
  reg                           update_s9;
  reg                           seed_s9;
  reg                           limit_s9;
  reg         [    SHIFT_W-1:0] alpha_s9;
  reg         [     DIFF_W-1:0] diff_s9;
  reg         [     MEAN_W-1:0] mean_s9;
  reg         [      VAR_W-1:0] var_s9;
  reg         [RSQ_SHIFT_W-1:0] k_s9;
  reg         [     DIFF_W+8:0] zprod_lo_s9;
  reg         [     DIFF_W+8:0] zprod_hi_s9;
  reg         [      VAR_W+7:0] sprod_lo_s9;
  reg         [      VAR_W+7:0] sprod_hi_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s9 <= 1'b0;
    else valid_s9 <= rsq_valid_s8;
  end

  always @(posedge clk) begin
    if (rsq_valid_s8) begin
      beat_s9     <= beat_s8;
      update_s9   <= update_s8;
      seed_s9     <= seed_s8;
      limit_s9    <= limit_s8;
      alpha_s9    <= alpha_s8;
      diff_s9     <= diff_s8;
      mean_s9     <= mean_s8;
      var_s9      <= var_s8;
      k_s9        <= rsq_shift_s8;
      zprod_lo_s9 <= zprod_lo_s8;
      zprod_hi_s9 <= zprod_hi_s8;
      sprod_lo_s9 <= sprod_lo_s8;
      sprod_hi_s9 <= sprod_hi_s8;
    end
  end

  wire signed [ZPROD_W-1:0] zprod_hi_ext_s9 = {
    {(ZPROD_W - DIFF_W - 9) {zprod_hi_s9[DIFF_W+8]}}, zprod_hi_s9
  };
  wire signed [ZPROD_W-1:0] zprod_lo_ext_s9 = {
    {(ZPROD_W - DIFF_W - 9) {zprod_lo_s9[DIFF_W+8]}}, zprod_lo_s9
  };
  wire signed [ZPROD_W-1:0] zprod_s9 = (zprod_hi_ext_s9 <<< 8) + zprod_lo_ext_s9;
  wire [SPROD_W-1:0] sprod_s9 = ({sprod_hi_s9, 8'd0}) + {8'd0, sprod_lo_s9};

  // ==========================================================================
  // Stage 10: z and sigma scaling
  // ==========================================================================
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
  reg [ZPROD_W-1:0] zprod_s10;
  reg [SPROD_W-1:0] sprod_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s10 <= 1'b0;
    else valid_s10 <= valid_s9;
  end

  always @(posedge clk) begin
    if (valid_s9) begin
      beat_s10   <= beat_s9;
      update_s10 <= update_s9;
      seed_s10   <= seed_s9;
      limit_s10  <= limit_s9;
      alpha_s10  <= alpha_s9;
      diff_s10   <= diff_s9;
      mean_s10   <= mean_s9;
      var_s10    <= var_s9;
      k_s10      <= k_s9;
      zprod_s10  <= zprod_s9;
      sprod_s10  <= sprod_s9;
    end
  end

  wire [5:0] zshift_s10 = 6'd15 + {1'b0, k_s10};
  wire [5:0] sshift_s10 = 6'd11 + {1'b0, k_s10};
  wire signed [ZPROD_W-1:0] zscaled_s10 = $signed(zprod_s10) >>> zshift_s10;
  // A shift of at least 11 leaves the top bits clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPROD_W-1:0] sigma_full_s10 = sprod_s10 >> sshift_s10;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [Z_W-1:0] z_s10;
  always @(*) begin
    if (!update_s10 || seed_s10) z_s10 = {Z_W{1'b0}};
    else if (zscaled_s10 > $signed({{(ZPROD_W - Z_W) {1'b0}}, Z_MAX})) z_s10 = Z_MAX;
    else if (zscaled_s10 < $signed({{(ZPROD_W - Z_W) {1'b1}}, Z_MIN})) z_s10 = Z_MIN;
    else z_s10 = zscaled_s10[Z_W-1:0];
  end

  // ==========================================================================
  // Stage 11: output and clip limit product
  // ==========================================================================
  reg               valid_s11;
  reg [ BEAT_W-1:0] beat_s11;
  reg               update_s11;
  reg               seed_s11;
  reg               limit_s11;
  reg [SHIFT_W-1:0] alpha_s11;
  reg [ DIFF_W-1:0] diff_s11;
  reg [ MEAN_W-1:0] mean_s11;
  reg [  VAR_W-1:0] var_s11;
  reg [SIGMA_W-1:0] sigma_s11;
  reg [    Z_W-1:0] z_s11;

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
      sigma_s11  <= sigma_full_s10[SIGMA_W-1:0];
      z_s11      <= z_s10;
    end
  end

  localparam integer SIGMA_LO_W = SIGMA_W / 2;
  localparam integer SIGMA_HI_W = SIGMA_W - SIGMA_LO_W;

  wire [SIGMA_LO_W+CLIP_W-1:0] lprod_lo_s11 = sigma_s11[SIGMA_LO_W-1:0] * act_clip;
  wire [SIGMA_HI_W+CLIP_W-1:0] lprod_hi_s11 = sigma_s11[SIGMA_W-1:SIGMA_LO_W] * act_clip;

  // ==========================================================================
  // Stages 12 and 13: clip limit and limited difference
  // ==========================================================================
  reg                          valid_s12;
  reg                          seed_s12;
  reg                          limit_s12;
  reg  [          SHIFT_W-1:0] alpha_s12;
  reg  [           MEAN_W-1:0] sample_x_s12;
  reg  [       RAM_ADDR_W-1:0] addr_s12;
  reg                          bank_s12;
  reg  [           DIFF_W-1:0] diff_s12;
  reg  [           MEAN_W-1:0] mean_s12;
  reg  [            VAR_W-1:0] var_s12;
  reg  [SIGMA_LO_W+CLIP_W-1:0] lprod_lo_s12;
  reg  [SIGMA_HI_W+CLIP_W-1:0] lprod_hi_s12;

  wire [           BEAM_W-1:0] beam_s11 = beat_s11[CHAN_W+EPOCH_W+SAMPLE_W+:BEAM_W];
  wire [           CHAN_W-1:0] chan_s11 = beat_s11[EPOCH_W+SAMPLE_W+:CHAN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s12 <= 1'b0;
    else valid_s12 <= valid_s11 & update_s11;
  end

  always @(posedge clk) begin
    if (valid_s11) begin
      seed_s12     <= seed_s11;
      limit_s12    <= limit_s11;
      alpha_s12    <= alpha_s11;
      sample_x_s12 <= {beat_s11[SAMPLE_W-1:0], 8'd0};
      addr_s12     <= {beam_s11, chan_s11[CHAN_W-1:1]};
      bank_s12     <= chan_s11[0];
      diff_s12     <= diff_s11;
      mean_s12     <= mean_s11;
      var_s12      <= var_s11;
      lprod_lo_s12 <= lprod_lo_s11;
      lprod_hi_s12 <= lprod_hi_s11;
    end
  end

  // The low four bits are the fraction of the Q4.4 clip and are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LPROD_W-1:0] lprod_s12 = ({lprod_hi_s12, {SIGMA_LO_W{1'b0}}}) + {{SIGMA_HI_W{1'b0}}, lprod_lo_s12};
  /* verilator lint_on UNUSEDSIGNAL */

  reg valid_s13;
  reg seed_s13;
  reg limit_s13;
  reg [SHIFT_W-1:0] alpha_s13;
  reg [MEAN_W-1:0] sample_x_s13;
  reg [RAM_ADDR_W-1:0] addr_s13;
  reg bank_s13;
  reg [DIFF_W-1:0] diff_s13;
  reg [MEAN_W-1:0] mean_s13;
  reg [VAR_W-1:0] var_s13;
  reg [LIMIT_W-1:0] climit_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s13 <= 1'b0;
    else valid_s13 <= valid_s12;
  end

  always @(posedge clk) begin
    if (valid_s12) begin
      seed_s13     <= seed_s12;
      limit_s13    <= limit_s12;
      alpha_s13    <= alpha_s12;
      sample_x_s13 <= sample_x_s12;
      addr_s13     <= addr_s12;
      bank_s13     <= bank_s12;
      diff_s13     <= diff_s12;
      mean_s13     <= mean_s12;
      var_s13      <= var_s12;
      climit_s13   <= lprod_s12[LPROD_W-1:4];
    end
  end

  wire signed [LIMIT_W:0] diff_wide_s13 = {{(LIMIT_W + 1 - DIFF_W) {diff_s13[DIFF_W-1]}}, diff_s13};
  wire signed [LIMIT_W:0] climit_pos_s13 = $signed({1'b0, climit_s13});
  wire signed [LIMIT_W:0] climit_neg_s13 = -climit_pos_s13;

  reg signed [DIFF_W-1:0] dlim_s13;
  always @(*) begin
    if (!limit_s13) dlim_s13 = diff_s13;
    else if (diff_wide_s13 > climit_pos_s13) dlim_s13 = climit_pos_s13[DIFF_W-1:0];
    else if (diff_wide_s13 < climit_neg_s13) dlim_s13 = climit_neg_s13[DIFF_W-1:0];
    else dlim_s13 = diff_s13;
  end

  // ==========================================================================
  // Stage 14: mean update and square products
  // ==========================================================================
  reg                  valid_s14;
  reg                  seed_s14;
  reg [   SHIFT_W-1:0] alpha_s14;
  reg [    MEAN_W-1:0] sample_x_s14;
  reg [RAM_ADDR_W-1:0] addr_s14;
  reg                  bank_s14;
  reg [    DIFF_W-1:0] dlim_s14;
  reg [    MEAN_W-1:0] mean_s14;
  reg [     VAR_W-1:0] var_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s14 <= 1'b0;
    else valid_s14 <= valid_s13;
  end

  always @(posedge clk) begin
    if (valid_s13) begin
      seed_s14     <= seed_s13;
      alpha_s14    <= alpha_s13;
      sample_x_s14 <= sample_x_s13;
      addr_s14     <= addr_s13;
      bank_s14     <= bank_s13;
      dlim_s14     <= dlim_s13;
      mean_s14     <= mean_s13;
      var_s14      <= var_s13;
    end
  end

  wire signed [DIFF_W-1:0] dstep_s14 = $signed(dlim_s14) >>> alpha_s14;
  wire signed [MEAN_W+1:0] mean_sum_s14 = $signed({2'b00, mean_s14}) + dstep_s14;

  reg [MEAN_W-1:0] mean_next_s14;
  always @(*) begin
    if (seed_s14) mean_next_s14 = sample_x_s14;
    else if (mean_sum_s14 < 0) mean_next_s14 = {MEAN_W{1'b0}};
    else if (mean_sum_s14[MEAN_W]) mean_next_s14 = {MEAN_W{1'b1}};
    else mean_next_s14 = mean_sum_s14[MEAN_W-1:0];
  end

  // D' = hi x 2^9 + lo, hi signed and lo unsigned
  wire signed [    DIFF_W+9:0] sq_lo_s14 = $signed(dlim_s14) * $signed({1'b0, dlim_s14[8:0]});
  wire signed [    DIFF_W+7:0] sq_hi_s14 = $signed(dlim_s14) * $signed(dlim_s14[DIFF_W-1:9]);

  // ==========================================================================
  // Stages 15 to 17: variance update
  // ==========================================================================
  reg                          valid_s15;
  reg                          seed_s15;
  reg         [   SHIFT_W-1:0] alpha_s15;
  reg         [RAM_ADDR_W-1:0] addr_s15;
  reg                          bank_s15;
  reg         [    MEAN_W-1:0] mean_next_s15;
  reg         [     VAR_W-1:0] var_s15;
  reg         [    DIFF_W+9:0] sq_lo_s15;
  reg         [    DIFF_W+7:0] sq_hi_s15;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s15 <= 1'b0;
    else valid_s15 <= valid_s14;
  end

  always @(posedge clk) begin
    if (valid_s14) begin
      seed_s15      <= seed_s14;
      alpha_s15     <= alpha_s14;
      addr_s15      <= addr_s14;
      bank_s15      <= bank_s14;
      mean_next_s15 <= mean_next_s14;
      var_s15       <= var_s14;
      sq_lo_s15     <= sq_lo_s14;
      sq_hi_s15     <= sq_hi_s14;
    end
  end

  // D' x D' is below 2^32, so the sum fits without its carry. Its low byte
  // is dropped by the variance term.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SQ_W-1:0] sq_hi_ext_s15 = {{(SQ_W - DIFF_W - 8) {sq_hi_s15[DIFF_W+7]}}, sq_hi_s15};
  wire signed [SQ_W-1:0] sq_lo_ext_s15 = {{(SQ_W - DIFF_W - 10) {sq_lo_s15[DIFF_W+9]}}, sq_lo_s15};
  wire signed [SQ_W-1:0] square_s15 = (sq_hi_ext_s15 <<< 9) + sq_lo_ext_s15;
  /* verilator lint_on UNUSEDSIGNAL */

  reg valid_s16;
  reg seed_s16;
  reg [SHIFT_W-1:0] alpha_s16;
  reg [RAM_ADDR_W-1:0] addr_s16;
  reg bank_s16;
  reg [MEAN_W-1:0] mean_next_s16;
  reg [VAR_W-1:0] var_s16;
  reg [SQ_W-9:0] square_s16;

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
      square_s16    <= square_s15[SQ_W-1:8];
    end
  end

  wire signed [VSTEP_W-1:0] vdelta_s16 = $signed(
      {1'b0, square_s16}
  ) - $signed(
      {{(VSTEP_W - VAR_W) {1'b0}}, var_s16}
  );
  wire signed [VSTEP_W-1:0] vstep_s16 = vdelta_s16 >>> alpha_s16;

  reg valid_s17;
  reg seed_s17;
  reg [RAM_ADDR_W-1:0] addr_s17;
  reg bank_s17;
  reg [MEAN_W-1:0] mean_next_s17;
  reg [VAR_W-1:0] var_s17;
  reg [VSTEP_W-1:0] vstep_s17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s17 <= 1'b0;
    else valid_s17 <= valid_s16;
  end

  always @(posedge clk) begin
    if (valid_s16) begin
      seed_s17      <= seed_s16;
      addr_s17      <= addr_s16;
      bank_s17      <= bank_s16;
      mean_next_s17 <= mean_next_s16;
      var_s17       <= var_s16;
      vstep_s17     <= vstep_s16;
    end
  end

  wire signed [VSTEP_W:0] var_sum_s17 = $signed(
      {{(VSTEP_W + 1 - VAR_W) {1'b0}}, var_s17}
  ) + $signed(
      vstep_s17
  );
  wire signed [VSTEP_W:0] var_min_s17 = $signed({{(VSTEP_W + 1 - VAR_W) {1'b0}}, act_var_min});
  wire signed [VSTEP_W:0] var_max_s17 = $signed({{(VSTEP_W + 1 - VAR_W) {1'b0}}, VAR_MAX});

  reg [VAR_W-1:0] var_next_s17;
  always @(*) begin
    if (seed_s17) var_next_s17 = act_var_min;
    else if (var_sum_s17 < var_min_s17) var_next_s17 = act_var_min;
    else if (var_sum_s17 > var_max_s17) var_next_s17 = VAR_MAX;
    else var_next_s17 = var_sum_s17[VAR_W-1:0];
  end

  // ==========================================================================
  // Stage 18: write-back
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_en_s18 <= 1'b0;
    else wr_en_s18 <= valid_s17;
  end

  always @(posedge clk) begin
    if (valid_s17) begin
      wr_bank_s18 <= bank_s17;
      wr_addr_s18 <= addr_s17;
      wr_data_s18 <= {mean_next_s17, var_next_s17};
    end
  end

  // Beats in the pipeline, for the epoch drain
  wire [1:0] pipe_exits = {1'b0, valid_s11 & ~update_s11} + {1'b0, wr_en_s18};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_in_flight <= {FLIGHT_W{1'b0}};
    else
      pipe_in_flight <= pipe_in_flight + {{(FLIGHT_W - 1) {1'b0}}, ing_take}
                        - {{(FLIGHT_W - 2) {1'b0}}, pipe_exits};
  end

  // ==========================================================================
  // Output buffer with credits
  // ==========================================================================
  wire                 out_push = valid_s11;
  wire                 out_pop = nst_valid & nst_ready;
  // The credits keep the FIFO from filling, so its ready and count are
  // left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 out_in_ready;
  wire [OUT_CNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    OUT_W-1:0] out_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_credit_used <= {OUT_CNT_W{1'b0}};
    else if (ing_take && !out_pop) out_credit_used <= out_credit_used + 1'b1;
    else if (!ing_take && out_pop) out_credit_used <= out_credit_used - 1'b1;
  end

  ovf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  ({beat_s11, z_s11}),
      .out_valid(nst_valid),
      .out_ready(nst_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {nst_mark, nst_cfg, nst_gap, nst_blank, nst_beam, nst_chan, nst_epoch, nst_x, nst_z} = out_data;

endmodule
