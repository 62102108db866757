// ----------------------------------------------------------------------------
// ovf_dma_chk.sv: AXI4 master and ring index assertions
// ----------------------------------------------------------------------------
module ovf_dma_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    reg_dma_ctrl,
    reg_dma_rd_idx,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    dma_wr_idx,
    dma_err,
    dma_drain,
    dma_outstanding,
    dma_issue_ptr,
    launch,
    reg_dma_base,
    reg_dma_err_clear,
    clu_rec_valid,
    dma_evt_record,
    dma_evt_drop,
    dma_evt_axi_err,
    fifo_count,
    dma_w_active,
    dma_drop_debt
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  localparam integer BEATS = RECORD_W / AXI_DATA_W;

  input logic clk;
  input logic rst_n;
  input logic [31:0] reg_dma_ctrl;
  input logic [15:0] reg_dma_rd_idx;
  input logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [AXI_DATA_W-1:0] m_axi_wdata;
  input logic m_axi_wlast;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [1:0] m_axi_bresp;
  input logic [15:0] dma_wr_idx;
  input logic dma_err;
  input logic dma_drain;
  input logic [$clog2(DMA_OUTSTANDING+1)-1:0] dma_outstanding;
  input logic [15:0] dma_issue_ptr;
  input logic launch;
  input logic [AXI_ADDR_W-1:0] reg_dma_base;
  input logic reg_dma_err_clear;
  input logic clu_rec_valid;
  input logic dma_evt_record;
  input logic dma_evt_drop;
  input logic dma_evt_axi_err;
  input logic [$clog2(RECORD_FIFO_DEPTH+1)-1:0] fifo_count;
  input logic dma_w_active;
  input logic [5:0] dma_drop_debt;

  // ==========================================================================
  // Port-side counts
  // ==========================================================================
  int beat_count;
  int aw_sent;
  int w_sent;
  int b_seen;
  logic [15:0] ring_size;

  assign ring_size = 16'd1 << reg_dma_ctrl[DMA_LOG2_LSB+:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= 0;
      aw_sent    <= 0;
      w_sent     <= 0;
      b_seen     <= 0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) begin
        beat_count <= m_axi_wlast ? 0 : beat_count + 1;
        if (m_axi_wlast) w_sent <= w_sent + 1;
      end
      if (m_axi_awvalid && m_axi_awready) aw_sent <= aw_sent + 1;
      if (m_axi_bvalid && m_axi_bready) b_seen <= b_seen + 1;
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // Armed from the first reset
  logic reset_seen;
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  a_reset_quiet :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_awvalid |-> int'(m_axi_awlen) == BEATS - 1 && m_axi_awsize == 3'd3 &&
      m_axi_awburst == 2'b01 && m_axi_awaddr[4:0] == 5'd0);

  // bursts of 32 bytes at 32-byte alignment never cross a 4 KB boundary
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_awvalid |-> m_axi_awaddr[11:0] <= 12'hFE0);

  a_wlast_fourth :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_wvalid |-> m_axi_wlast == (beat_count == BEATS - 1));

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready, dma_err, dma_drain, dma_wr_idx}
  ));

  // ==========================================================================
  // Outstanding bursts and indices
  // ==========================================================================
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!armed) int'(dma_outstanding) <= DMA_OUTSTANDING);

  a_outstanding_ports :
  assert property (@(posedge clk) disable iff (!armed)
      aw_sent - b_seen <= DMA_OUTSTANDING && w_sent - b_seen <= DMA_OUTSTANDING);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_bvalid && m_axi_bready |-> dma_outstanding != 0);

  a_wr_idx_monotonic :
  assert property (@(posedge clk) disable iff (!armed) dma_wr_idx == $past(
      dma_wr_idx
  ) || dma_wr_idx == $past(
      dma_wr_idx
  ) + 16'd1);

  a_wr_idx_frozen :
  assert property (@(posedge clk) disable iff (!armed) $past(
      dma_err
  ) || $past(
      dma_drain
  ) |-> dma_wr_idx == $past(
      dma_wr_idx
  ));

  a_wr_idx_behind_issue :
  assert property (@(posedge clk) disable iff (!armed)
      !dma_drain |-> int'(16'(dma_issue_ptr - dma_wr_idx)) <= DMA_OUTSTANDING);

  a_launch_room :
  assert property (@(posedge clk) disable iff (!armed)
      launch |-> 16'(dma_issue_ptr - reg_dma_rd_idx) < ring_size && !dma_err && !dma_drain);

  // ==========================================================================
  // Reference ring
  // ==========================================================================
  // Bursts are numbered by ring index as they appear on AW. A response
  // publishes while no error is set and no drain runs, and a clear drains
  // the bursts then outstanding.
  logic [15:0] ref_issue;
  logic [15:0] ref_wr;
  logic ref_err;
  int ref_drain;
  int ref_out;
  logic [15:0] ref_queue[$];
  logic aw_wait;
  logic prev_halted;
  logic prev_publish;
  logic prev_first_err;
  logic [15:0] prev_rd;
  int balance;

  wire aw_new = m_axi_awvalid && !aw_wait;
  wire b_done = m_axi_bvalid && m_axi_bready;
  wire ref_halted = ref_err || (ref_drain != 0);
  wire ref_publish = b_done && (m_axi_bresp == 2'b00) && !ref_halted;
  wire ref_first_err = b_done && (m_axi_bresp != 2'b00) && !ref_halted;
  wire ref_clear = reg_dma_err_clear && ref_err;
  wire [15:0] slot_mask = ring_size - 16'd1;
  wire [15:0] queue_head = (ref_queue.size() != 0) ? ref_queue[0] : 16'd0;
  wire  [ 6:0] full_margin = (int'(fifo_count) > RECORD_FIFO_DEPTH - 2) ?
      7'(int'(fifo_count) - (RECORD_FIFO_DEPTH - 2)) : 7'd0;
  wire [6:0] debt_bound = 7'(dma_drop_debt) + full_margin + 7'(dma_outstanding) - 7'(dma_w_active);
  wire         quiet = (fifo_count == 0) && (dma_outstanding == 0) && !dma_w_active &&
      (dma_drop_debt == 0) && !dma_evt_record;
  int out_left;

  assign out_left = ref_out + int'(aw_new) - int'(b_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_issue <= 16'd0;
      ref_wr    <= 16'd0;
      ref_err   <= 1'b0;
      ref_drain <= 0;
      ref_out   <= 0;
      ref_queue.delete();
      aw_wait        <= 1'b0;
      prev_halted    <= 1'b0;
      prev_publish   <= 1'b0;
      prev_first_err <= 1'b0;
      prev_rd        <= 16'd0;
      balance        <= 0;
    end else begin
      aw_wait        <= m_axi_awvalid && !m_axi_awready;
      prev_halted    <= ref_halted;
      prev_publish   <= ref_publish;
      prev_first_err <= ref_first_err;
      prev_rd        <= reg_dma_rd_idx;
      balance        <= balance + int'(clu_rec_valid) - int'(dma_evt_record) - int'(dma_evt_drop);
      ref_out        <= out_left;

      if (b_done && ref_queue.size() != 0) begin
        void'(ref_queue.pop_front());
      end
      if (aw_new) begin
        ref_queue.push_back(ref_issue);
        ref_issue <= ref_issue + 16'd1;
      end
      if (ref_publish) begin
        ref_wr <= ref_wr + 16'd1;
      end

      if (ref_first_err) begin
        ref_err <= 1'b1;
      end else if (ref_clear) begin
        ref_err   <= 1'b0;
        ref_drain <= out_left;
        if (out_left == 0) begin
          ref_issue <= ref_wr;
        end
      end else if (b_done && (ref_drain != 0)) begin
        ref_drain <= ref_drain - 1;
        if (ref_drain == 1) begin
          ref_issue <= ref_wr;
        end
      end
    end
  end

  // ==========================================================================
  // Ring rules
  // ==========================================================================
  a_burst_allowed :
  assert property (@(posedge clk) disable iff (!armed) aw_new |-> !prev_halted);

  a_burst_slot :
  assert property (@(posedge clk) disable iff (!armed)
      aw_new |-> m_axi_awaddr == reg_dma_base + {32'd0, 11'd0, ref_issue & slot_mask, 5'd0});

  a_burst_room :
  assert property (@(posedge clk) disable iff (!armed)
      aw_new |-> 16'(ref_issue - prev_rd) < ring_size);

  a_read_behind :
  assert property (@(posedge clk) disable iff (!armed) 16'(ref_wr - reg_dma_rd_idx) <= ring_size);

  a_response_order :
  assert property (@(posedge clk) disable iff (!armed)
      b_done |-> ref_queue.size() != 0 && ref_out <= DMA_OUTSTANDING);

  a_publish_own :
  assert property (@(posedge clk) disable iff (!armed) ref_publish |-> queue_head == ref_wr);

  a_wr_idx_ref :
  assert property (@(posedge clk) disable iff (!armed) dma_wr_idx == ref_wr);

  a_err_ref :
  assert property (@(posedge clk) disable iff (!armed) dma_err == ref_err);

  a_drain_ref :
  assert property (@(posedge clk) disable iff (!armed) dma_drain == (!ref_err && (ref_drain != 0)));

  a_evt_record :
  assert property (@(posedge clk) disable iff (!armed) dma_evt_record == prev_publish);

  a_evt_axi_err :
  assert property (@(posedge clk) disable iff (!armed) dma_evt_axi_err == prev_first_err);

  // ==========================================================================
  // Record accounting
  // ==========================================================================
  a_records_balance :
  assert property (@(posedge clk) disable iff (!armed) quiet |-> balance == 0);

  a_drop_debt_bound :
  assert property (@(posedge clk) disable iff (!armed) debt_bound <= 7'd10);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // record flags are on the second beat of each burst
  c_record_gap :
  cover property (@(posedge clk) disable iff (!armed)
      m_axi_wvalid && m_axi_wready && beat_count == 1 && m_axi_wdata[56+REC_FLAG_GAP]);

  c_record_early :
  cover property (@(posedge clk) disable iff (!armed)
      m_axi_wvalid && m_axi_wready && beat_count == 1 && m_axi_wdata[56+REC_FLAG_EARLY]);

  c_record_triggered :
  cover property (@(posedge clk) disable iff (!armed)
      m_axi_wvalid && m_axi_wready && beat_count == 1 && m_axi_wdata[56+REC_FLAG_TRIGGERED]);

  c_axi_okay :
  cover property (@(posedge clk) disable iff (!armed)
      m_axi_bvalid && m_axi_bready && m_axi_bresp == 2'b00);

  c_axi_slverr :
  cover property (@(posedge clk) disable iff (!armed)
      m_axi_bvalid && m_axi_bready && m_axi_bresp == 2'b10);

  c_four_outstanding :
  cover property (@(posedge clk) disable iff (!armed) int'(dma_outstanding) == DMA_OUTSTANDING);

endmodule

bind ovf_dma ovf_dma_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_dma_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .reg_dma_ctrl     (reg_dma_ctrl),
    .reg_dma_rd_idx   (reg_dma_rd_idx),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_bresp      (m_axi_bresp),
    .dma_wr_idx       (dma_wr_idx),
    .dma_err          (dma_err),
    .dma_drain        (dma_drain),
    .dma_outstanding  (dma_outstanding),
    .dma_issue_ptr    (dma_issue_ptr),
    .launch           (launch),
    .reg_dma_base     (reg_dma_base),
    .reg_dma_err_clear(reg_dma_err_clear),
    .clu_rec_valid    (clu_rec_valid),
    .dma_evt_record   (dma_evt_record),
    .dma_evt_drop     (dma_evt_drop),
    .dma_evt_axi_err  (dma_evt_axi_err),
    .fifo_count       (fifo_count),
    .dma_w_active     (dma_w_active),
    .dma_drop_debt    (dma_drop_debt)
);
