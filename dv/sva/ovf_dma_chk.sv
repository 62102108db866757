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
    dma_wr_idx,
    dma_err,
    dma_drain,
    dma_outstanding,
    dma_issue_ptr,
    launch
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
  input logic [15:0] dma_wr_idx;
  input logic dma_err;
  input logic dma_drain;
  input logic [$clog2(DMA_OUTSTANDING+1)-1:0] dma_outstanding;
  input logic [15:0] dma_issue_ptr;
  input logic launch;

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
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> int'(m_axi_awlen) == BEATS - 1 && m_axi_awsize == 3'd3 &&
      m_axi_awburst == 2'b01 && m_axi_awaddr[4:0] == 5'd0);

  // bursts of 32 bytes at 32-byte alignment never cross a 4 KB boundary
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr[11:0] <= 12'hFE0);

  a_wlast_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == (beat_count == BEATS - 1));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready, dma_err, dma_drain, dma_wr_idx}
  ));

  // ==========================================================================
  // Outstanding bursts and indices
  // ==========================================================================
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(dma_outstanding) <= DMA_OUTSTANDING);

  a_outstanding_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_sent - b_seen <= DMA_OUTSTANDING && w_sent - b_seen <= DMA_OUTSTANDING);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |-> dma_outstanding != 0);

  a_wr_idx_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wr_idx == $past(
      dma_wr_idx
  ) || dma_wr_idx == $past(
      dma_wr_idx
  ) + 16'd1);

  a_wr_idx_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      dma_err
  ) || $past(
      dma_drain
  ) |-> dma_wr_idx == $past(
      dma_wr_idx
  ));

  a_wr_idx_behind_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dma_drain |-> int'(16'(dma_issue_ptr - dma_wr_idx)) <= DMA_OUTSTANDING);

  a_launch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |-> 16'(dma_issue_ptr - reg_dma_rd_idx) < ring_size && !dma_err && !dma_drain);

endmodule

bind ovf_dma ovf_dma_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_dma_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_dma_ctrl   (reg_dma_ctrl),
    .reg_dma_rd_idx (reg_dma_rd_idx),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .dma_wr_idx     (dma_wr_idx),
    .dma_err        (dma_err),
    .dma_drain      (dma_drain),
    .dma_outstanding(dma_outstanding),
    .dma_issue_ptr  (dma_issue_ptr),
    .launch         (launch)
);
