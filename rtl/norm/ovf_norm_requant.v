// ----------------------------------------------------------------------------
// ovf_norm_requant.v: zero-DM subtraction and 4-bit requantization
// ----------------------------------------------------------------------------
module ovf_norm_requant #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    rfi_valid,
    rfi_ready,
    rfi_mark,
    rfi_cfg,
    rfi_beam,
    rfi_chan,
    rfi_gap,
    rfi_blank,
    rfi_epoch,
    rfi_z,
    rfi_masked,
    cfg_req_ctrl,
    nrq_valid,
    nrq_ready,
    nrq_mark,
    nrq_cfg,
    nrq_beam,
    nrq_chan,
    nrq_gap,
    nrq_blank,
    nrq_epoch,
    nrq_q
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"
  `include "ovf_recip_table.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input rfi_valid;
  output rfi_ready;
  input rfi_mark;
  input rfi_cfg;
  input [BEAM_W-1:0] rfi_beam;
  input [CHAN_W-1:0] rfi_chan;
  input rfi_gap;
  input rfi_blank;
  input [EPOCH_W-1:0] rfi_epoch;
  input [Z_W-1:0] rfi_z;
  input rfi_masked;
  input [31:0] cfg_req_ctrl;
  output nrq_valid;
  input nrq_ready;
  output nrq_mark;
  output nrq_cfg;
  output [BEAM_W-1:0] nrq_beam;
  output [CHAN_W-1:0] nrq_chan;
  output nrq_gap;
  output nrq_blank;
  output [EPOCH_W-1:0] nrq_epoch;
  output [Q_W-1:0] nrq_q;

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer GAIN_W = 16;
  localparam integer SUM_W = Z_W + CHAN_W;
  localparam integer COUNT_W = CHAN_W + 1;
  localparam integer RECIP_W = 17;
  localparam integer RECIP_IDX_W = 11;
  localparam integer PROD0_W = SUM_W + RECIP_W + 1;
  localparam integer MEAN0_W = Z_W + 2;
  localparam integer DIFF_W = MEAN0_W + 1;
  localparam integer QPROD_W = DIFF_W + GAIN_W + 1;
  localparam integer ENTRY_W = Z_W + 1;
  localparam integer ITEM_DEPTH = 4;
  localparam integer ITEM_CNT_W = $clog2(ITEM_DEPTH + 1);
  localparam integer ITEM_W = 5 + BEAM_W + EPOCH_W + GAIN_W;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer META_W = 4 + BEAM_W + CHAN_W + EPOCH_W;
  localparam integer OUT_W = META_W + Q_W;

  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH[OUT_CNT_W-1:0];
  localparam integer LAST_CHAN_NUM = N_CHAN - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_CHAN_NUM[CHAN_W-1:0];

  localparam signed [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam signed [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};

  // ==========================================================================
  // Fill side
  // ==========================================================================
  reg  [   EPOCH_W-1:0] act_epoch;
  reg  [    GAIN_W-1:0] act_gain;
  reg                   act_zero_dm;
  reg                   fill_bank;
  reg  [           1:0] bank_full;
  reg  [     SUM_W-1:0] fill_sum;
  reg  [   COUNT_W-1:0] fill_count;

  wire                  item_in_ready;
  // The queue's own count is left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ITEM_CNT_W-1:0] item_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  epoch_change = rfi_epoch != act_epoch;

  // Out-of-reset flag
  wire                  nrq_live_q;

  ovf_live_flag u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (nrq_live_q)
  );

  assign rfi_ready = nrq_live_q & item_in_ready & (rfi_mark | ~bank_full[fill_bank]);

  wire               rfi_take = rfi_valid & rfi_ready;
  wire               sample_take = rfi_take & ~rfi_mark;
  wire               use_sample = ~rfi_gap & ~rfi_masked;
  wire               first_chan = rfi_chan == {CHAN_W{1'b0}};
  wire               last_chan = rfi_chan == LAST_CHAN;
  wire [ GAIN_W-1:0] eff_gain = epoch_change ? cfg_req_ctrl[REQ_GAIN_LSB+:GAIN_W] : act_gain;
  wire               eff_zero_dm = epoch_change ? cfg_req_ctrl[REQ_ZERO_DM] : act_zero_dm;

  wire [  SUM_W-1:0] sum_base = first_chan ? {SUM_W{1'b0}} : fill_sum;
  wire [COUNT_W-1:0] count_base = first_chan ? {COUNT_W{1'b0}} : fill_count;
  wire [  SUM_W-1:0] z_term = use_sample ? {{(SUM_W - Z_W) {rfi_z[Z_W-1]}}, rfi_z} : {SUM_W{1'b0}};
  wire [  SUM_W-1:0] sum_next = sum_base + z_term;
  wire [COUNT_W-1:0] count_next = count_base + {{(COUNT_W - 1) {1'b0}}, use_sample};
  wire               spectrum_done = sample_take & last_chan;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_epoch   <= {EPOCH_W{1'b0}};
      act_gain    <= RST_REQ_CTRL[REQ_GAIN_LSB+:GAIN_W];
      act_zero_dm <= RST_REQ_CTRL[REQ_ZERO_DM];
    end else if (rfi_take && epoch_change) begin
      act_epoch   <= rfi_epoch;
      act_gain    <= cfg_req_ctrl[REQ_GAIN_LSB+:GAIN_W];
      act_zero_dm <= cfg_req_ctrl[REQ_ZERO_DM];
    end
  end

  always @(posedge clk) begin
    if (sample_take) begin
      fill_sum   <= sum_next;
      fill_count <= count_next;
    end
  end

  // ==========================================================================
  // Item queue: spectra and markers in arrival order
  // ==========================================================================
  wire item_push = spectrum_done | (rfi_take & rfi_mark);
  wire [ITEM_W-1:0] item_in = {
    rfi_mark, rfi_cfg, rfi_gap, rfi_blank, fill_bank, rfi_beam, rfi_epoch, eff_gain
  };
  wire item_valid;
  wire item_pop;
  wire [ITEM_W-1:0] item_data;

  ovf_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_push),
      .in_ready (item_in_ready),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item_data),
      .count    (item_count)
  );

  wire               item_mark;
  wire               item_cfg;
  wire               item_gap;
  wire               item_blank;
  wire               item_bank;
  wire [ BEAM_W-1:0] item_beam;
  wire [EPOCH_W-1:0] item_epoch;
  wire [ GAIN_W-1:0] item_gain;

  assign {item_mark, item_cfg, item_gap, item_blank, item_bank, item_beam, item_epoch, item_gain} = item_data;

  // ==========================================================================
  // Zero-DM mean per bank
  // ==========================================================================
  // The mean is ready four cycles after the last sample, before the first
  // sample read from that bank reaches the subtraction in stage e3.
  reg               mz_valid_s1;
  reg [  SUM_W-1:0] mz_sum_s1;
  reg [COUNT_W-1:0] mz_count_s1;
  reg               mz_enable_s1;
  reg               mz_bank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mz_valid_s1 <= 1'b0;
    else mz_valid_s1 <= spectrum_done;
  end

  always @(posedge clk) begin
    if (spectrum_done) begin
      mz_sum_s1    <= sum_next;
      mz_count_s1  <= count_next;
      mz_enable_s1 <= eff_zero_dm & (count_next != {COUNT_W{1'b0}});
      mz_bank_s1   <= fill_bank;
    end
  end

  wire [RECIP_IDX_W-1:0] recip_index_s1;

  generate
    if (COUNT_W < RECIP_IDX_W) begin : g_index_pad
      assign recip_index_s1 = {{(RECIP_IDX_W - COUNT_W) {1'b0}}, mz_count_s1};
    end else begin : g_index_full
      assign recip_index_s1 = mz_count_s1[RECIP_IDX_W-1:0];
    end
  endgenerate

  reg               mz_valid_s2;
  reg [  SUM_W-1:0] mz_sum_s2;
  reg [RECIP_W-1:0] mz_recip_s2;
  reg               mz_enable_s2;
  reg               mz_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mz_valid_s2 <= 1'b0;
    else mz_valid_s2 <= mz_valid_s1;
  end

  always @(posedge clk) begin
    if (mz_valid_s1) begin
      mz_sum_s2    <= mz_sum_s1;
      mz_recip_s2  <= recip_lookup(recip_index_s1);
      mz_enable_s2 <= mz_enable_s1;
      mz_bank_s2   <= mz_bank_s1;
    end
  end

  wire signed [SUM_W+8:0] mz_prod_lo_s2 = $signed(mz_sum_s2) * $signed({1'b0, mz_recip_s2[7:0]});
  wire signed [SUM_W+9:0] mz_prod_hi_s2 = $signed(mz_sum_s2) * $signed({1'b0, mz_recip_s2[16:8]});

  reg                     mz_valid_s3;
  reg         [SUM_W+8:0] mz_prod_lo_s3;
  reg         [SUM_W+9:0] mz_prod_hi_s3;
  reg                     mz_enable_s3;
  reg                     mz_bank_s3;
  reg                     mz_negative_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mz_valid_s3 <= 1'b0;
    else mz_valid_s3 <= mz_valid_s2;
  end

  always @(posedge clk) begin
    if (mz_valid_s2) begin
      mz_prod_lo_s3 <= mz_prod_lo_s2;
      mz_prod_hi_s3 <= mz_prod_hi_s2;
      mz_enable_s3  <= mz_enable_s2;
      mz_bank_s3    <= mz_bank_s2;
      mz_negative_s3 <= mz_sum_s2[SUM_W-1];
    end
  end

  wire signed [PROD0_W-1:0] mz_prod_hi_ext_s3 = {
    {(PROD0_W - SUM_W - 10) {mz_prod_hi_s3[SUM_W+9]}}, mz_prod_hi_s3
  };
  wire signed [PROD0_W-1:0] mz_prod_lo_ext_s3 = {
    {(PROD0_W - SUM_W - 9) {mz_prod_lo_s3[SUM_W+8]}}, mz_prod_lo_s3
  };
  // Halves round away from zero. The reciprocal is positive, so the sum's
  // sign is the product's, and the half-up constant loses one when negative.
  wire signed [PROD0_W-1:0] mz_half_s3 = {{(PROD0_W - 16) {1'b0}}, 1'b1, 15'd0} - {{(PROD0_W - 1) {1'b0}}, mz_negative_s3};
  wire signed [PROD0_W-1:0] mz_prod_s3 = (mz_prod_hi_ext_s3 <<< 8) + mz_prod_lo_ext_s3 + mz_half_s3;
  // The mean stays within a few counts of the z range, so the bits above
  // MEAN0_W are sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD0_W-1:0] mz_mean_full_s3 = mz_prod_s3 >>> 16;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [MEAN0_W-1:0] bank_mean0[0:1];

  always @(posedge clk) begin
    if (mz_valid_s3)
      bank_mean0[mz_bank_s3] <= mz_enable_s3 ? mz_mean_full_s3[MEAN0_W-1:0] : {MEAN0_W{1'b0}};
  end

  // ==========================================================================
  // Spectrum buffer, two banks
  // ==========================================================================
  // The fill side writes only a bank that is not full and the emit side reads
  // only a full one, so the two never meet on one bank.
  reg  [   CHAN_W-1:0] emit_chan;
  reg  [OUT_CNT_W-1:0] out_credit_used;

  wire                 out_room = out_credit_used < OUT_FULL;
  wire                 emit_issue = item_valid & out_room;
  wire                 emit_read = emit_issue & ~item_mark;
  wire                 emit_last = item_mark | (emit_chan == LAST_CHAN);

  assign item_pop = emit_issue & emit_last;

  wire [ENTRY_W-1:0] ram_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_write = sample_take & (fill_bank == bank);
      wire bank_read = emit_read & (item_bank == bank);

      ovf_sram_sp #(
          .WIDTH(ENTRY_W),
          .DEPTH(N_CHAN)
      ) u_spectrum_ram (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (bank_write | bank_read),
          .we   (bank_write),
          .addr (bank_write ? rfi_chan : emit_chan),
          .wdata({use_sample, rfi_z}),
          .rdata(ram_rdata[bank])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank <= 1'b0;
      bank_full <= 2'b00;
      emit_chan <= {CHAN_W{1'b0}};
    end else begin
      if (spectrum_done) fill_bank <= ~fill_bank;
      if (spectrum_done) bank_full[fill_bank] <= 1'b1;
      if (emit_read && emit_last) bank_full[item_bank] <= 1'b0;
      if (emit_read) emit_chan <= emit_last ? {CHAN_W{1'b0}} : emit_chan + 1'b1;
    end
  end

  // ==========================================================================
  // Emit pipeline
  // ==========================================================================
  reg [META_W-1:0] meta_e1;
  reg valid_e1;
  reg read_e1;
  reg bank_e1;
  reg [GAIN_W-1:0] gain_e1;

  wire [META_W-1:0] meta_e0 = {
    item_mark,
    item_cfg,
    item_gap,
    item_blank,
    item_beam,
    item_mark ? {CHAN_W{1'b0}} : emit_chan,
    item_epoch
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_e1 <= 1'b0;
    else valid_e1 <= emit_issue;
  end

  always @(posedge clk) begin
    if (emit_issue) begin
      meta_e1 <= meta_e0;
      read_e1 <= emit_read;
      bank_e1 <= item_bank;
      gain_e1 <= item_gain;
    end
  end

  wire [ENTRY_W-1:0] entry_e1 = read_e1 ? ram_rdata[bank_e1] : {ENTRY_W{1'b0}};

  reg                valid_e2;
  reg  [ META_W-1:0] meta_e2;
  reg                bank_e2;
  reg  [ GAIN_W-1:0] gain_e2;
  reg  [ENTRY_W-1:0] entry_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_e2 <= 1'b0;
    else valid_e2 <= valid_e1;
  end

  always @(posedge clk) begin
    if (valid_e1) begin
      meta_e2  <= meta_e1;
      bank_e2  <= bank_e1;
      gain_e2  <= gain_e1;
      entry_e2 <= entry_e1;
    end
  end

  reg               valid_e3;
  reg [ META_W-1:0] meta_e3;
  reg               bank_e3;
  reg [ GAIN_W-1:0] gain_e3;
  reg [ENTRY_W-1:0] entry_e3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_e3 <= 1'b0;
    else valid_e3 <= valid_e2;
  end

  always @(posedge clk) begin
    if (valid_e2) begin
      meta_e3  <= meta_e2;
      bank_e3  <= bank_e2;
      gain_e3  <= gain_e2;
      entry_e3 <= entry_e2;
    end
  end

  wire signed [ DIFF_W-1:0] z_e3 = {{(DIFF_W - Z_W) {entry_e3[Z_W-1]}}, entry_e3[Z_W-1:0]};
  wire        [MEAN0_W-1:0] mean0_e3 = bank_mean0[bank_e3];
  wire signed [ DIFF_W-1:0] diff_e3 = z_e3 - {mean0_e3[MEAN0_W-1], mean0_e3};

  reg                       valid_e4;
  reg         [ META_W-1:0] meta_e4;
  reg                       use_e4;
  reg         [ GAIN_W-1:0] gain_e4;
  reg         [ DIFF_W-1:0] diff_e4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_e4 <= 1'b0;
    else valid_e4 <= valid_e3;
  end

  always @(posedge clk) begin
    if (valid_e3) begin
      meta_e4 <= meta_e3;
      use_e4  <= entry_e3[Z_W];
      gain_e4 <= gain_e3;
      diff_e4 <= diff_e3;
    end
  end

  wire signed [DIFF_W+8:0] qprod_lo_e4 = $signed(diff_e4) * $signed({1'b0, gain_e4[7:0]});
  wire signed [DIFF_W+8:0] qprod_hi_e4 = $signed(diff_e4) * $signed({1'b0, gain_e4[15:8]});

  reg                      valid_e5;
  reg         [META_W-1:0] meta_e5;
  reg                      use_e5;
  reg         [DIFF_W+8:0] qprod_lo_e5;
  reg         [DIFF_W+8:0] qprod_hi_e5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_e5 <= 1'b0;
    else valid_e5 <= valid_e4;
  end

  always @(posedge clk) begin
    if (valid_e4) begin
      meta_e5     <= meta_e4;
      use_e5      <= use_e4;
      qprod_lo_e5 <= qprod_lo_e4;
      qprod_hi_e5 <= qprod_hi_e4;
    end
  end

  wire signed [QPROD_W-1:0] qprod_hi_ext_e5 = {
    {(QPROD_W - DIFF_W - 9) {qprod_hi_e5[DIFF_W+8]}}, qprod_hi_e5
  };
  wire signed [QPROD_W-1:0] qprod_lo_ext_e5 = {
    {(QPROD_W - DIFF_W - 9) {qprod_lo_e5[DIFF_W+8]}}, qprod_lo_e5
  };
  wire signed [QPROD_W-1:0] qprod_e5 = (qprod_hi_ext_e5 <<< 8) + qprod_lo_ext_e5;

  reg valid_e6;
  reg [META_W-1:0] meta_e6;
  reg use_e6;
  reg [QPROD_W-1:0] qprod_e6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_e6 <= 1'b0;
    else valid_e6 <= valid_e5;
  end

  always @(posedge clk) begin
    if (valid_e5) begin
      meta_e6  <= meta_e5;
      use_e6   <= use_e5;
      qprod_e6 <= qprod_e5;
    end
  end

  // halves away from zero
  wire signed [QPROD_W-1:0] qhalf_e6 = {{(QPROD_W - 12) {1'b0}}, 1'b1, 11'd0} - {{(QPROD_W - 1) {1'b0}}, qprod_e6[QPROD_W-1]};
  wire signed [QPROD_W-1:0] qround_e6 = ($signed(qprod_e6) + qhalf_e6) >>> 12;

  reg signed [Q_W-1:0] q_e6;
  always @(*) begin
    if (!use_e6) q_e6 = {Q_W{1'b0}};
    else if (qround_e6 > $signed({{(QPROD_W - Q_W) {1'b0}}, Q_MAX})) q_e6 = Q_MAX;
    else if (qround_e6 < $signed({{(QPROD_W - Q_W) {1'b1}}, Q_MIN})) q_e6 = Q_MIN;
    else q_e6 = qround_e6[Q_W-1:0];
  end

  // ==========================================================================
  // Output buffer with credits
  // ==========================================================================
  wire                 out_pop = nrq_valid & nrq_ready;
  // The credits keep the FIFO from filling, so its ready and count are
  // left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 out_in_ready;
  wire [OUT_CNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    OUT_W-1:0] out_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_credit_used <= {OUT_CNT_W{1'b0}};
    else if (emit_issue && !out_pop) out_credit_used <= out_credit_used + 1'b1;
    else if (!emit_issue && out_pop) out_credit_used <= out_credit_used - 1'b1;
  end

  ovf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_e6),
      .in_ready (out_in_ready),
      .in_data  ({meta_e6, q_e6}),
      .out_valid(nrq_valid),
      .out_ready(nrq_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {nrq_mark, nrq_cfg, nrq_gap, nrq_blank, nrq_beam, nrq_chan, nrq_epoch, nrq_q} = out_data;

endmodule
