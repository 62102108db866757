// ----------------------------------------------------------------------------
// ovf_dma.v: record FIFO and AXI4 host-ring writer
// ----------------------------------------------------------------------------
module ovf_dma #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    clu_rec_valid,
    clu_rec_data,
    reg_dma_ctrl,
    reg_dma_base,
    reg_dma_rd_idx,
    reg_dma_err_clear,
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
    m_axi_bready,
    dma_wr_idx,
    dma_err,
    dma_drain,
    dma_evt_record,
    dma_evt_drop,
    dma_evt_axi_err
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer IDX_W = 16;
  localparam integer LOG2_W = 4;
  localparam integer BEATS = RECORD_W / AXI_DATA_W;
  localparam integer BEAT_W = $clog2(BEATS);
  localparam integer REC_SHIFT = $clog2(RECORD_W / 8);
  localparam integer OUT_W = $clog2(DMA_OUTSTANDING + 1);
  localparam integer FCOUNT_W = $clog2(RECORD_FIFO_DEPTH + 1);
  localparam integer DEBT_W = 6;
  // The record input comes straight from a port, so the RAM request is
  // registered to keep the macro pins out of the port's hold window.
  localparam integer FIFO_IN_STAGES = 1;
  localparam integer FIFO_OUT_STAGES = 0;

  localparam integer LEN_VALUE = BEATS - 1;
  localparam [7:0] AXI_LEN = LEN_VALUE[7:0];
  localparam [2:0] AXI_SIZE = 3'd3;
  localparam [1:0] AXI_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [1:0] RESP_OKAY = 2'b00;

  localparam [BEAT_W-1:0] BEAT_LAST = LEN_VALUE[BEAT_W-1:0];
  localparam [OUT_W-1:0] OUT_MAX = DMA_OUTSTANDING[OUT_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire clu_rec_valid;
  input wire [RECORD_W-1:0] clu_rec_data;
  input wire [31:0] reg_dma_ctrl;
  input wire [AXI_ADDR_W-1:0] reg_dma_base;
  input wire [IDX_W-1:0] reg_dma_rd_idx;
  input wire reg_dma_err_clear;
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output reg [AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output reg [AXI_DATA_W-1:0] m_axi_wdata;
  output wire [AXI_DATA_W/8-1:0] m_axi_wstrb;
  output reg m_axi_wlast;
  output reg m_axi_wvalid;
  input wire m_axi_wready;
  // Every burst uses ID 0, so the response ID carries nothing to check.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ID_W-1:0] m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output reg [IDX_W-1:0] dma_wr_idx;
  output reg dma_err;
  output wire dma_drain;
  output reg dma_evt_record;
  output wire dma_evt_drop;
  output reg dma_evt_axi_err;

  // ==========================================================================
  // Signals
  // ==========================================================================
  wire                dma_enable;
  wire [  LOG2_W-1:0] dma_log2;
  wire [   IDX_W-1:0] dma_ring_size;
  wire [   IDX_W-1:0] dma_slot_mask;

  reg  [   IDX_W-1:0] dma_issue_ptr;
  reg                 dma_reload;
  reg  [   OUT_W-1:0] dma_outstanding;
  reg                 dma_w_active;
  reg  [  BEAT_W-1:0] dma_beat;
  reg  [  DEBT_W-1:0] dma_drop_debt;

  wire                dma_ring_full;
  wire                dma_halted;

  wire                fifo_in_valid;
  wire                fifo_in_ready;
  wire                fifo_out_valid;
  wire                fifo_out_ready;
  wire [RECORD_W-1:0] fifo_out_data;
  // The full test uses in_ready, so the FIFO count is left to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FCOUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                rec_take;
  wire                rec_drop;
  wire                head_drop;
  wire                launch;
  wire                aw_done;
  wire                w_load;
  wire                b_done;
  wire                b_okay;
  wire                b_publish;
  wire                b_drop;
  wire [   OUT_W-1:0] out_left;
  wire [         1:0] drop_new;

  // ==========================================================================
  // Ring registers
  // ==========================================================================
  assign dma_enable = reg_dma_ctrl[DMA_EN];
  assign dma_log2 = reg_dma_ctrl[DMA_LOG2_LSB+:LOG2_W];
  assign dma_ring_size = {{(IDX_W - 1) {1'b0}}, 1'b1} << dma_log2;
  assign dma_slot_mask = dma_ring_size - {{(IDX_W - 1) {1'b0}}, 1'b1};

  assign dma_ring_full = ((dma_issue_ptr - reg_dma_rd_idx) >= dma_ring_size);
  assign dma_halted = dma_err || dma_reload;
  assign dma_drain = dma_reload && !dma_err;

  // ==========================================================================
  // Record FIFO
  // ==========================================================================
  assign rec_take = clu_rec_valid && fifo_in_ready;
  assign rec_drop = clu_rec_valid && !fifo_in_ready;
  assign fifo_in_valid = rec_take;

  // A head record that cannot be written now is dropped, one per cycle
  assign head_drop = fifo_out_valid && !dma_w_active &&
      (!dma_enable || dma_halted || dma_ring_full);
  assign fifo_out_ready = head_drop || (w_load && (dma_beat == BEAT_LAST));

  // The FIFO RAM is a macro in synthesis. Its head sits in flops, so the
  // beat select below reads registers, not the macro outputs.
  ovf_ram_fifo #(
      .WIDTH     (RECORD_W),
      .DEPTH     (RECORD_FIFO_DEPTH),
      .IN_STAGES (FIFO_IN_STAGES),
      .OUT_STAGES(FIFO_OUT_STAGES)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (clu_rec_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Launch
  // ==========================================================================
  // A launch commits the head record to the slot at the issue pointer. Its
  // address goes to the AW register and its beats are read from the FIFO
  // head, so AW and W run independently. The next launch waits until every
  // beat of this one has left the FIFO and the AW register is free.
  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign launch  = dma_enable && !dma_halted && fifo_out_valid && !dma_w_active &&
      !dma_ring_full && (dma_outstanding != OUT_MAX) && (!m_axi_awvalid || m_axi_awready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= {AXI_ADDR_W{1'b0}};
    end else if (launch) begin
      // DMA_BASE is aligned to the ring, so the slot offset is ORed in
      // rather than added, which keeps a 64-bit carry chain off this path.
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr  <= reg_dma_base |
          {{(AXI_ADDR_W - IDX_W - REC_SHIFT) {1'b0}}, (dma_issue_ptr & dma_slot_mask),
           {REC_SHIFT{1'b0}}};
    end else if (aw_done) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  // ==========================================================================
  // Write data
  // ==========================================================================
  // Beats are loaded into the output register from the FIFO head. The head
  // pops with its last beat, which may still wait in the register.
  assign w_load = dma_w_active && (!m_axi_wvalid || m_axi_wready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_w_active <= 1'b0;
      dma_beat     <= {BEAT_W{1'b0}};
      m_axi_wvalid <= 1'b0;
      m_axi_wlast  <= 1'b0;
      m_axi_wdata  <= {AXI_DATA_W{1'b0}};
    end else begin
      if (launch) begin
        dma_w_active <= 1'b1;
        dma_beat     <= {BEAT_W{1'b0}};
      end else if (w_load) begin
        dma_beat <= dma_beat + {{(BEAT_W - 1) {1'b0}}, 1'b1};
        if (dma_beat == BEAT_LAST) begin
          dma_w_active <= 1'b0;
        end
      end

      if (w_load) begin
        m_axi_wvalid <= 1'b1;
        m_axi_wlast  <= (dma_beat == BEAT_LAST);
        m_axi_wdata  <= fifo_out_data[dma_beat*AXI_DATA_W+:AXI_DATA_W];
      end else if (m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
        m_axi_wlast  <= 1'b0;
      end
    end
  end

  wire dma_live_q;

  ovf_live_flag u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (dma_live_q)
  );

  // ==========================================================================
  // Responses and indices
  // ==========================================================================
  // Responses are always taken once the unit is out of reset
  assign m_axi_bready = dma_live_q;

  // Responses return in order. One is published only while no error is set
  // and no reload is waiting, so a burst outstanding at an error or at its
  // clear can never publish a slot. The reload waits for every such burst.
  assign b_done    = m_axi_bvalid && m_axi_bready;
  assign b_okay    = (m_axi_bresp == RESP_OKAY);
  assign b_publish = b_done && b_okay && !dma_halted;
  assign b_drop    = b_done && !b_publish;

  // Bursts left once this cycle's response is taken. No launch happens while
  // issuing is halted, which is the only time this count is used.
  assign out_left  = dma_outstanding - {{(OUT_W - 1) {1'b0}}, b_done};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_outstanding <= {OUT_W{1'b0}};
      dma_issue_ptr   <= {IDX_W{1'b0}};
      dma_wr_idx      <= {IDX_W{1'b0}};
      dma_err         <= 1'b0;
      dma_reload      <= 1'b0;
      dma_evt_record  <= 1'b0;
      dma_evt_axi_err <= 1'b0;
    end else begin
      dma_evt_record  <= b_publish;
      dma_evt_axi_err <= b_done && !b_okay && !dma_halted;

      case ({
        launch, b_done
      })
        2'b10:   dma_outstanding <= dma_outstanding + {{(OUT_W - 1) {1'b0}}, 1'b1};
        2'b01:   dma_outstanding <= dma_outstanding - {{(OUT_W - 1) {1'b0}}, 1'b1};
        default: dma_outstanding <= dma_outstanding;
      endcase

      if (b_publish) begin
        dma_wr_idx <= dma_wr_idx + {{(IDX_W - 1) {1'b0}}, 1'b1};
      end

      // Only the first error counts. Responses of bursts outstanding after it
      // are discarded, so a clear always wins in its own cycle. The issue
      // pointer reloads as the last of those bursts returns, or at the clear
      // when none is left.
      if (b_done && !b_okay && !dma_halted) begin
        dma_err    <= 1'b1;
        dma_reload <= 1'b1;
      end else if ((dma_err && reg_dma_err_clear) || dma_drain) begin
        dma_err <= 1'b0;
        if (out_left == {OUT_W{1'b0}}) begin
          dma_reload    <= 1'b0;
          dma_issue_ptr <= dma_wr_idx;
        end
      end

      if (launch) begin
        dma_issue_ptr <= dma_issue_ptr + {{(IDX_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ==========================================================================
  // Drop events
  // ==========================================================================
  // Up to three records can be dropped in one cycle (an arrival, the head
  // and a response), so drops are kept as a debt paid one per cycle.
  assign drop_new = {1'b0, rec_drop} + {1'b0, head_drop} + {1'b0, b_drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_drop_debt <= {DEBT_W{1'b0}};
    end else if (!(&dma_drop_debt)) begin
      dma_drop_debt <= dma_drop_debt + {{(DEBT_W - 2) {1'b0}}, drop_new} -
          {{(DEBT_W - 1) {1'b0}}, (dma_drop_debt != {DEBT_W{1'b0}})};
    end else begin
      dma_drop_debt <= dma_drop_debt - {{(DEBT_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign dma_evt_drop = (dma_drop_debt != {DEBT_W{1'b0}});

  // ==========================================================================
  // Fixed AXI fields
  // ==========================================================================
  assign m_axi_awid    = {AXI_ID_W{1'b0}};
  assign m_axi_awlen   = AXI_LEN;
  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign m_axi_wstrb   = {(AXI_DATA_W / 8) {1'b1}};

endmodule
