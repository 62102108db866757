// ----------------------------------------------------------------------------
// ovf_bus_stub.sv: stream sink and AXI4 write master for bus models
// ----------------------------------------------------------------------------
module ovf_bus_stub (
    clk,
    rst_n,
    stub_ready_pattern,
    stub_bready_pattern,
    stub_bursts,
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

  localparam integer PATTERN_W = 16;
  localparam integer PHASE_W = 4;
  localparam integer COUNT_W = 16;
  localparam integer BEATS = 4;

  input logic clk;
  input logic rst_n;
  input logic [PATTERN_W-1:0] stub_ready_pattern;
  input logic [PATTERN_W-1:0] stub_bready_pattern;
  input logic [COUNT_W-1:0] stub_bursts;
  input logic [63:0] s_axis_tdata;
  input logic s_axis_tvalid;
  output logic s_axis_tready;
  input logic s_axis_tlast;
  output logic [3:0] m_axi_awid;
  output logic [63:0] m_axi_awaddr;
  output logic [7:0] m_axi_awlen;
  output logic [2:0] m_axi_awsize;
  output logic [1:0] m_axi_awburst;
  output logic m_axi_awlock;
  output logic [3:0] m_axi_awcache;
  output logic [2:0] m_axi_awprot;
  output logic [3:0] m_axi_awqos;
  output logic m_axi_awvalid;
  input logic m_axi_awready;
  output logic [63:0] m_axi_wdata;
  output logic [7:0] m_axi_wstrb;
  output logic m_axi_wlast;
  output logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [3:0] m_axi_bid;
  input logic [1:0] m_axi_bresp;
  input logic m_axi_bvalid;
  output logic m_axi_bready;

  // ==========================================================================
  // Ready patterns
  // ==========================================================================
  logic [PHASE_W-1:0] stub_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stub_phase    <= '0;
      s_axis_tready <= 1'b0;
      m_axi_bready  <= 1'b0;
    end else begin
      stub_phase    <= stub_phase + 1'b1;
      s_axis_tready <= stub_ready_pattern[stub_phase];
      m_axi_bready  <= stub_bready_pattern[stub_phase];
    end
  end

  // ==========================================================================
  // Write bursts
  // ==========================================================================
  // Addresses and data run independently, so data can lead its address.
  logic [COUNT_W-1:0] aw_issued;
  logic [COUNT_W+1:0] w_issued;
  logic aw_more;
  logic w_more;

  assign aw_more = aw_issued < stub_bursts;
  assign w_more  = w_issued < {stub_bursts, 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_issued     <= '0;
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= '0;
    end else if (!m_axi_awvalid || m_axi_awready) begin
      m_axi_awvalid <= aw_more;
      if (aw_more) begin
        m_axi_awaddr <= {{(64 - COUNT_W - 5) {1'b0}}, aw_issued, 5'd0};
        aw_issued    <= aw_issued + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_issued     <= '0;
      m_axi_wvalid <= 1'b0;
      m_axi_wdata  <= '0;
      m_axi_wlast  <= 1'b0;
    end else if (!m_axi_wvalid || m_axi_wready) begin
      m_axi_wvalid <= w_more;
      if (w_more) begin
        m_axi_wdata <= {{(64 - COUNT_W - 2) {1'b0}}, w_issued};
        m_axi_wlast <= w_issued[1:0] == 2'(BEATS - 1);
        w_issued    <= w_issued + 1'b1;
      end
    end
  end

  assign m_axi_awid    = 4'd0;
  assign m_axi_awlen   = 8'(BEATS - 1);
  assign m_axi_awsize  = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_wstrb   = 8'hFF;

endmodule

bind ovf_bus_stub ovf_bus_chk u_bus_chk (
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
