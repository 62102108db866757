// ----------------------------------------------------------------------------
// ovf_bus_chk.sv: stream input and AXI4 write handshake assertions
// ----------------------------------------------------------------------------
module ovf_bus_chk (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);

  localparam integer COUNT_W = 32;

  input logic clk;
  input logic rst_n;
  input logic [63:0] s_axis_tdata;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;
  input logic [3:0] m_axi_awid;
  input logic [63:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_awlock;
  input logic [3:0] m_axi_awcache;
  input logic [2:0] m_axi_awprot;
  input logic [3:0] m_axi_awqos;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [63:0] m_axi_wdata;
  input logic [7:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [3:0] m_axi_bid;
  input logic [1:0] m_axi_bresp;
  input logic m_axi_bvalid;
  input logic m_axi_bready;

  // Armed from the first reset
  logic reset_seen;
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  // ==========================================================================
  // Stream input, driven by the testbench
  // ==========================================================================
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!armed)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  a_tpayload_stable :
  assert property (@(posedge clk) disable iff (!armed) s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ));

  // ==========================================================================
  // Write address and data, driven by the block
  // ==========================================================================
  logic [92:0] aw_payload;
  logic [72:0] w_payload;

  assign aw_payload = {
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos
  };
  assign w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  // Overlaps ovf_dma_chk deliberately, to cover every field at the top's ports
  a_awvalid_held :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_payload
  ));

  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_payload
  ));

  // ==========================================================================
  // Write responses, driven by the testbench
  // ==========================================================================
  logic [COUNT_W-1:0] addresses_taken;
  logic [COUNT_W-1:0] bursts_taken;
  logic [COUNT_W-1:0] responses_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses_taken <= '0;
      bursts_taken    <= '0;
      responses_taken <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) addresses_taken <= addresses_taken + 1'b1;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) bursts_taken <= bursts_taken + 1'b1;
      if (m_axi_bvalid && m_axi_bready) responses_taken <= responses_taken + 1'b1;
    end
  end

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bresp
  ) && $stable(
      m_axi_bid
  ));

  // A response needs its address and its last data beat taken at an earlier edge
  a_response_after_burst :
  assert property (@(posedge clk) disable iff (!armed)
      m_axi_bvalid |-> responses_taken < addresses_taken && responses_taken < bursts_taken);

endmodule

bind ovf_top ovf_bus_chk u_bus_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
