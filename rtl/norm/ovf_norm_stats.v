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
  `include "ovf_norm_sizes.vh"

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
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer FLIGHT_W = 5;
  localparam integer TAG_W_RSQ = BEAT_W + 3 + SHIFT_W + DIFF_W + MEAN_W + VAR_W;
  localparam integer OUT_W = BEAT_W + Z_W;

  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH[OUT_CNT_W-1:0];
  localparam integer LAST_CHAN_NUM = N_CHAN - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_CHAN_NUM[CHAN_W-1:0];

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

  wire                  wr_en_s19;
  wire                  wr_bank_s19;
  wire [RAM_ADDR_W-1:0] wr_addr_s19;
  wire [    STAT_W-1:0] wr_data_s19;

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
      assign ram_wr[bank] = wr_en_s19 & (wr_bank_s19 == bank);
      assign bank_ce = ram_rd[bank] | ram_wr[bank] | hold_valid[bank];
      assign bank_we = ~ram_rd[bank] & (ram_wr[bank] | hold_valid[bank]);
      assign bank_addr    = ram_rd[bank] ? rd_addr_s0 : hold_valid[bank] ? hold_addr[bank] : wr_addr_s19;
      assign bank_wdata = hold_valid[bank] ? hold_data[bank] : wr_data_s19;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) hold_valid[bank] <= 1'b0;
        else hold_valid[bank] <= ram_rd[bank] & ram_wr[bank];
      end

      always @(posedge clk) begin
        if (ram_rd[bank] && ram_wr[bank]) begin
          hold_addr[bank] <= wr_addr_s19;
          hold_data[bank] <= wr_data_s19;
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
  // Stages 9 to 12: z-score and sigma
  // ==========================================================================
  wire [BEAT_W-1:0] beat_s8;
  wire update_s8;
  wire seed_s8;
  wire limit_s8;
  wire [SHIFT_W-1:0] alpha_s8;
  wire [DIFF_W-1:0] diff_s8;
  wire [MEAN_W-1:0] mean_s8;
  wire [VAR_W-1:0] var_s8;

  assign {beat_s8, update_s8, seed_s8, limit_s8, alpha_s8, diff_s8, mean_s8, var_s8} = rsq_tag_s8;

  wire valid_s12;
  wire [BEAT_W-1:0] beat_s12;
  wire update_s12;
  wire seed_s12;
  wire limit_s12;
  wire [SHIFT_W-1:0] alpha_s12;
  wire [DIFF_W-1:0] diff_s12;
  wire [MEAN_W-1:0] mean_s12;
  wire [VAR_W-1:0] var_s12;
  wire [SIGMA_W-1:0] sigma_s12;
  wire [Z_W-1:0] z_s12;

  ovf_norm_score #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_score (
      .clk         (clk),
      .rst_n       (rst_n),
      .rsq_valid_s8(rsq_valid_s8),
      .rsq_mant_s8 (rsq_mant_s8),
      .rsq_shift_s8(rsq_shift_s8),
      .beat_s8     (beat_s8),
      .update_s8   (update_s8),
      .seed_s8     (seed_s8),
      .limit_s8    (limit_s8),
      .alpha_s8    (alpha_s8),
      .diff_s8     (diff_s8),
      .mean_s8     (mean_s8),
      .var_s8      (var_s8),
      .valid_s12   (valid_s12),
      .beat_s12    (beat_s12),
      .update_s12  (update_s12),
      .seed_s12    (seed_s12),
      .limit_s12   (limit_s12),
      .alpha_s12   (alpha_s12),
      .diff_s12    (diff_s12),
      .mean_s12    (mean_s12),
      .var_s12     (var_s12),
      .sigma_s12   (sigma_s12),
      .z_s12       (z_s12)
  );

  // ==========================================================================
  // Stages 12 to 19: statistics update and write-back
  // ==========================================================================
  wire [BEAM_W-1:0] beam_s12 = beat_s12[CHAN_W+EPOCH_W+SAMPLE_W+:BEAM_W];
  wire [CHAN_W-1:0] chan_s12 = beat_s12[EPOCH_W+SAMPLE_W+:CHAN_W];

  ovf_norm_update #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_update (
      .clk        (clk),
      .rst_n      (rst_n),
      .act_clip   (act_clip),
      .act_var_min(act_var_min),
      .valid_s12  (valid_s12),
      .update_s12 (update_s12),
      .seed_s12   (seed_s12),
      .limit_s12  (limit_s12),
      .alpha_s12  (alpha_s12),
      .beam_s12   (beam_s12),
      .chan_s12   (chan_s12),
      .x_s12      (beat_s12[SAMPLE_W-1:0]),
      .diff_s12   (diff_s12),
      .mean_s12   (mean_s12),
      .var_s12    (var_s12),
      .sigma_s12  (sigma_s12),
      .wr_en_s19  (wr_en_s19),
      .wr_bank_s19(wr_bank_s19),
      .wr_addr_s19(wr_addr_s19),
      .wr_data_s19(wr_data_s19)
  );

  // Beats in the pipeline, for the epoch drain
  wire [1:0] pipe_exits = {1'b0, valid_s12 & ~update_s12} + {1'b0, wr_en_s19};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_in_flight <= {FLIGHT_W{1'b0}};
    else
      pipe_in_flight <= pipe_in_flight + {{(FLIGHT_W - 1) {1'b0}}, ing_take}
                        - {{(FLIGHT_W - 2) {1'b0}}, pipe_exits};
  end

  // ==========================================================================
  // Output buffer with credits
  // ==========================================================================
  wire                 out_push = valid_s12;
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
      .in_data  ({beat_s12, z_s12}),
      .out_valid(nst_valid),
      .out_ready(nst_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {nst_mark, nst_cfg, nst_gap, nst_blank, nst_beam, nst_chan, nst_epoch, nst_x, nst_z} = out_data;

endmodule
