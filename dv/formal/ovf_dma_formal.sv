// ----------------------------------------------------------------------------
// ovf_dma_formal.sv: host-ring publication and drain proof
// ----------------------------------------------------------------------------
module ovf_dma_formal #(
    parameter integer LOG2_MAX    = 2,
    parameter integer CHECK_RING  = 1,
    parameter integer CHECK_COUNT = 1
) (
    clk,
    rst_n,
    rec_valid,
    enable,
    log2,
    read_step,
    err_clear,
    awready,
    wready,
    bvalid,
    bresp
);

  localparam integer N_BEAM = 4;
  localparam integer N_CHAN = 64;
  localparam integer N_DM = 128;
  localparam integer STREAM_WORDS = 6144;

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer IDX_W = 16;
  localparam integer BEATS = RECORD_W / AXI_DATA_W;
  localparam integer BEAT_W = $clog2(BEATS);
  localparam integer REC_SHIFT = $clog2(RECORD_W / 8);
  localparam integer OPEN_W = 4;
  localparam integer QUEUE_AW = 3;
  localparam integer QUEUE_DEPTH = 1 << QUEUE_AW;
  localparam integer BALANCE_W = 10;
  localparam integer DEBT_BOUND = 10;

  localparam [AXI_ADDR_W-1:0] BASE = 64'h0000_0012_3456_7780;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [OPEN_W-1:0] OPEN_ONE = 1;
  localparam [IDX_W-1:0] IDX_ONE = 1;
  localparam [IDX_W-1:0] OUT_MAX = DMA_OUTSTANDING;

  input wire clk;
  input wire rst_n;
  input wire rec_valid;
  input wire enable;
  input wire [3:0] log2;
  input wire [2:0] read_step;
  input wire err_clear;
  input wire awready;
  input wire wready;
  input wire bvalid;
  input wire [1:0] bresp;

  // ==========================================================================
  // Device
  // ==========================================================================
  reg  [     IDX_W-1:0] rd_idx;
  wire [          31:0] ctrl;
  wire [AXI_ADDR_W-1:0] awaddr;
  wire                  awvalid;
  wire                  wlast;
  wire                  wvalid;
  wire                  bready;
  wire [     IDX_W-1:0] wr_idx;
  wire                  dma_err;
  wire                  dma_drain;
  wire                  evt_record;
  wire                  evt_drop;
  wire                  evt_axi_err;

  assign ctrl = ({31'd0, enable} << DMA_EN) | ({28'd0, log2} << DMA_LOG2_LSB);

  // Record data only reaches WDATA, which no property reads, so it is tied
  // off to keep the record data out of the proof.
  ovf_dma #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .clu_rec_valid    (rec_valid),
      .clu_rec_data     ({RECORD_W{1'b0}}),
      .reg_dma_ctrl     (ctrl),
      .reg_dma_base     (BASE),
      .reg_dma_rd_idx   (rd_idx),
      .reg_dma_err_clear(err_clear),
      .m_axi_awid       (),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (),
      .m_axi_awsize     (),
      .m_axi_awburst    (),
      .m_axi_awlock     (),
      .m_axi_awcache    (),
      .m_axi_awprot     (),
      .m_axi_awqos      (),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_wdata      (),
      .m_axi_wstrb      (),
      .m_axi_wlast      (wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_bid        ({AXI_ID_W{1'b0}}),
      .m_axi_bresp      (bresp),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .dma_wr_idx       (wr_idx),
      .dma_err          (dma_err),
      .dma_drain        (dma_drain),
      .dma_evt_record   (evt_record),
      .dma_evt_drop     (evt_drop),
      .dma_evt_axi_err  (evt_axi_err)
  );

  // ==========================================================================
  // Software and AXI4 slave
  // ==========================================================================
  // Software frees only published slots. The slave answers a burst only
  // after its address and last beat were accepted, and is reset with the
  // block.
  reg                   init = 1'b1;
  reg  [    OPEN_W-1:0] aw_open;
  reg  [    OPEN_W-1:0] w_open;
  reg  [      BEAT_W:0] beat;
  reg                   aw_wait;
  reg  [AXI_ADDR_W-1:0] aw_wait_addr;
  reg                   w_wait;
  reg                   w_wait_last;

  wire                  aw_done = awvalid && awready;
  wire                  w_done = wvalid && wready;
  wire                  b_done = bvalid && bready;
  wire                  aw_new = awvalid && !aw_wait;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_idx       <= {IDX_W{1'b0}};
      aw_open      <= {OPEN_W{1'b0}};
      w_open       <= {OPEN_W{1'b0}};
      beat         <= {(BEAT_W + 1) {1'b0}};
      aw_wait      <= 1'b0;
      aw_wait_addr <= {AXI_ADDR_W{1'b0}};
      w_wait       <= 1'b0;
      w_wait_last  <= 1'b0;
    end else begin
      rd_idx <= rd_idx + {{(IDX_W - 3) {1'b0}}, read_step};
      aw_open <= aw_open + {{(OPEN_W - 1) {1'b0}}, aw_done} - {{(OPEN_W - 1) {1'b0}}, b_done};
      w_open <= w_open + {{(OPEN_W - 1) {1'b0}}, w_done && wlast} - {{(OPEN_W - 1) {1'b0}}, b_done};
      if (w_done) begin
        beat <= wlast ? {(BEAT_W + 1) {1'b0}} : beat + 1'b1;
      end
      aw_wait      <= awvalid && !awready;
      aw_wait_addr <= awaddr;
      w_wait       <= wvalid && !wready;
      w_wait_last  <= wlast;
    end
  end

  always @* begin
    if (init) begin
      assume (!rst_n);
    end
    assume (read_step <= wr_idx - rd_idx);
    assume (log2 <= LOG2_MAX);
    if (!rst_n) begin
      assume (!bvalid);
    end
    if (bvalid) begin
      assume ((aw_open != {OPEN_W{1'b0}}) && (w_open != {OPEN_W{1'b0}}));
    end
  end

  // the ring size changes only while the block is in reset
  reg [3:0] held_log2;

  always @(posedge clk) begin
    held_log2 <= log2;
    if (!init && rst_n) begin
      assume (log2 == held_log2);
    end
  end

  // ==========================================================================
  // Reference ring
  // ==========================================================================
  // Bursts are numbered by their ring index as they appear on AW. A response
  // publishes when no error is set and no drain is running, and must then
  // belong to the burst at the published index.
  reg [IDX_W-1:0] ref_issue;
  reg [IDX_W-1:0] ref_wr;
  reg ref_err;
  reg [OPEN_W-1:0] ref_drain;
  reg [OPEN_W-1:0] ref_out;
  reg [IDX_W-1:0] queue[0:QUEUE_DEPTH-1];
  reg [QUEUE_AW:0] queue_head;
  reg [QUEUE_AW:0] queue_tail;
  reg prev_halted;
  reg [IDX_W-1:0] prev_rd;
  reg prev_publish;
  reg prev_first_err;
  reg [BALANCE_W-1:0] balance;

  wire [IDX_W-1:0] ring_size = {{(IDX_W - 1) {1'b0}}, 1'b1} << log2;
  wire [IDX_W-1:0] slot_mask = ring_size - IDX_ONE;
  wire [AXI_ADDR_W-1:0] expect_addr = BASE +
      {{(AXI_ADDR_W - IDX_W - REC_SHIFT) {1'b0}}, ref_issue & slot_mask, {REC_SHIFT{1'b0}}};
  wire halted = ref_err || (ref_drain != {OPEN_W{1'b0}});
  wire okay = (bresp == RESP_OKAY);
  wire publish = b_done && okay && !halted;
  wire first_err = b_done && !okay && !halted;
  wire clear = err_clear && ref_err;
  wire [OPEN_W-1:0] out_now = ref_out + {{(OPEN_W - 1) {1'b0}}, aw_new};
  wire [OPEN_W-1:0] out_left = out_now - {{(OPEN_W - 1) {1'b0}}, b_done};
  wire [IDX_W-1:0] head_index = queue[queue_head[QUEUE_AW-1:0]];
  wire [5:0] fifo_count = u_dma.fifo_count;
  wire [5:0] ram_count = u_dma.u_record_fifo.ram_count;
  wire [1:0] read_pending = u_dma.u_record_fifo.read_pending;
  wire [2:0] head_count = u_dma.u_record_fifo.head_count;
  wire [1:0] read_pipe = u_dma.u_record_fifo.read_pipe;
  wire [ BALANCE_W-1:0] in_flight = {{(BALANCE_W - 6) {1'b0}}, fifo_count} +
      {{(BALANCE_W - 3) {1'b0}}, u_dma.dma_outstanding} -
      {{(BALANCE_W - 1) {1'b0}}, u_dma.dma_w_active} +
      {{(BALANCE_W - 6) {1'b0}}, u_dma.dma_drop_debt} + {{(BALANCE_W - 1) {1'b0}}, evt_record};
  wire [5:0] full_margin = (fifo_count > 6'd30) ? fifo_count - 6'd30 : 6'd0;
  wire [           6:0] debt_bound = {1'b0, u_dma.dma_drop_debt} + {1'b0, full_margin} +
      {4'd0, u_dma.dma_outstanding} - {6'd0, u_dma.dma_w_active};
  wire                  quiet = (u_dma.fifo_count == 0) && (u_dma.dma_outstanding == 0) &&
      !u_dma.dma_w_active && (u_dma.dma_drop_debt == 0) && !evt_record;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_issue      <= {IDX_W{1'b0}};
      ref_wr         <= {IDX_W{1'b0}};
      ref_err        <= 1'b0;
      ref_drain      <= {OPEN_W{1'b0}};
      ref_out        <= {OPEN_W{1'b0}};
      queue_head     <= {(QUEUE_AW + 1) {1'b0}};
      queue_tail     <= {(QUEUE_AW + 1) {1'b0}};
      prev_halted    <= 1'b0;
      prev_rd        <= {IDX_W{1'b0}};
      prev_publish   <= 1'b0;
      prev_first_err <= 1'b0;
      balance        <= {BALANCE_W{1'b0}};
    end else begin
      prev_halted <= halted;
      prev_rd <= rd_idx;
      prev_publish <= publish;
      prev_first_err <= first_err;
      balance        <= balance + {{(BALANCE_W - 1) {1'b0}}, rec_valid} -
          {{(BALANCE_W - 1) {1'b0}}, evt_record} - {{(BALANCE_W - 1) {1'b0}}, evt_drop};

      ref_out <= out_left;
      if (aw_new) begin
        queue[queue_tail[QUEUE_AW-1:0]] <= ref_issue;
        queue_tail <= queue_tail + 1'b1;
        ref_issue <= ref_issue + IDX_ONE;
      end
      if (b_done) begin
        queue_head <= queue_head + 1'b1;
      end

      if (publish) begin
        ref_wr <= ref_wr + IDX_ONE;
      end

      if (first_err) begin
        ref_err <= 1'b1;
      end else if (clear) begin
        ref_err   <= 1'b0;
        ref_drain <= out_left;
        if (out_left == {OPEN_W{1'b0}}) begin
          ref_issue <= ref_wr;
        end
      end else if (b_done && (ref_drain != {OPEN_W{1'b0}})) begin
        ref_drain <= ref_drain - OPEN_ONE;
        if (ref_drain == OPEN_ONE) begin
          ref_issue <= ref_wr;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  generate
    if (CHECK_RING != 0) begin : g_ring
      always @* begin
        if (!init && rst_n) begin
          // AXI4 master rules
          if (aw_wait) begin
            assert (awvalid && (awaddr == aw_wait_addr));
          end
          if (w_wait) begin
            assert (wvalid && (wlast == w_wait_last));
          end
          if (wvalid) begin
            assert (wlast == (beat == BEATS - 1));
          end

          // bursts go to the issue index, only while issuing is allowed,
          // and never into a slot that software has not read
          if (aw_new) begin
            assert (!prev_halted);
            assert (awaddr == expect_addr);
            assert (ref_issue - prev_rd < ring_size);
          end
          assert (ref_wr - rd_idx <= ring_size);
          assert (ref_out <= DMA_OUTSTANDING);

          // a publishing response belongs to the burst at the published index
          if (publish) begin
            assert (head_index == ref_wr);
          end

          // published index, status and events
          assert (wr_idx == ref_wr);
          assert (dma_err == ref_err);
          assert (dma_drain == (!ref_err && (ref_drain != {OPEN_W{1'b0}})));
          assert (evt_record == prev_publish);
          assert (evt_axi_err == prev_first_err);
        end
      end

      // Helper invariants. They hold in every reachable state and make the
      // properties above inductive.
      wire [QUEUE_AW:0] occupancy = queue_tail - queue_head;
      wire [IDX_W-1:0] issue_ahead = ref_issue - ref_wr;
      wire [IDX_W-1:0] ptr_ahead = u_dma.dma_issue_ptr - ref_wr;
      reg [QUEUE_AW-1:0] entry;
      integer offset;

      always @* begin
        if (!init && rst_n) begin
          assert (occupancy == {1'b0, ref_out});
          assert (u_dma.dma_outstanding == ref_out + {{(OPEN_W - 1) {1'b0}}, aw_new});
          assert (u_dma.dma_issue_ptr == ref_issue + {{(IDX_W - 1) {1'b0}}, aw_new});
          assert (u_dma.dma_reload == halted);
          assert (!ref_err || (ref_drain == {OPEN_W{1'b0}}));
          assert (issue_ahead <= OUT_MAX);
          assert (ptr_ahead <= OUT_MAX);
          assert (ref_issue - rd_idx <= ring_size);
          assert (aw_open <= ref_out);
          assert (w_open <= ref_out);
          assert (aw_open + {{(OPEN_W - 1) {1'b0}}, aw_wait} == ref_out);
          assert (w_open + {{(OPEN_W - 1) {1'b0}}, u_dma.dma_w_active} +
                  {{(OPEN_W - 1) {1'b0}}, wvalid && wlast} ==
                  ref_out + {{(OPEN_W - 1) {1'b0}}, aw_new});
          if (wvalid && wlast) begin
            assert (beat == BEATS - 1);
            if (u_dma.dma_w_active) begin
              assert (u_dma.dma_beat == {BEAT_W{1'b0}});
            end
          end else if (u_dma.dma_w_active) begin
            assert ({1'b0, u_dma.dma_beat} == beat + {{BEAT_W{1'b0}}, wvalid});
          end else begin
            assert (!wvalid);
            assert (beat == {(BEAT_W + 1) {1'b0}});
          end
          if (aw_wait) begin
            assert (!aw_new);
          end
          if (!ref_err && (ref_drain != {OPEN_W{1'b0}})) begin
            assert (ref_drain == ref_out);
            assert (!aw_new);
          end
          if (!halted) begin
            assert (ref_issue == ref_wr + {{(IDX_W - OPEN_W) {1'b0}}, ref_out});
            if (ref_out != {OPEN_W{1'b0}}) begin
              assert (head_index == ref_wr);
            end
          end
          for (offset = 1; offset < QUEUE_DEPTH; offset = offset + 1) begin
            entry = queue_head[QUEUE_AW-1:0] + offset[QUEUE_AW-1:0];
            if (offset[QUEUE_AW:0] < occupancy) begin
              assert (queue[entry] == head_index + offset[IDX_W-1:0]);
            end
          end
          if (occupancy != {(QUEUE_AW + 1) {1'b0}}) begin
            assert (ref_issue == queue[queue_tail[QUEUE_AW-1:0]-1'b1] + IDX_ONE || halted);
          end
        end
      end
    end

    if (CHECK_COUNT != 0) begin : g_count
      always @* begin
        if (!init && rst_n) begin
          // every record is published or counted as dropped, exactly once
          if (quiet) begin
            assert (balance == {BALANCE_W{1'b0}});
          end

          // helper invariants: the records in flight, and a bound on the drop
          // debt that keeps it from saturating
          assert (balance == in_flight);
          assert (debt_bound <= DEBT_BOUND);
          assert (fifo_count <= RECORD_FIFO_DEPTH);
          assert (u_dma.u_record_fifo.fifo_full == (fifo_count == RECORD_FIFO_DEPTH));
          assert (u_dma.u_record_fifo.head_valid == (head_count != 3'd0));
          assert (fifo_count == ram_count + {4'd0, read_pending} + {3'd0, head_count});
          assert ({1'b0, head_count} + {2'd0, read_pending} <= 4'd4);
          assert (read_pending == {1'b0, read_pipe[0]} + {1'b0, read_pipe[1]});
          assert (ram_count <= fifo_count);
          assert (u_dma.dma_outstanding <= DMA_OUTSTANDING);
          assert (!u_dma.dma_w_active || (u_dma.dma_outstanding != 0));
          assert (!u_dma.dma_w_active || u_dma.u_record_fifo.head_valid);
          assert (u_dma.dma_reload == halted);
          assert (!ref_err || (ref_drain == {OPEN_W{1'b0}}));
          assert (u_dma.dma_err == ref_err);
        end
      end
    end
  endgenerate

endmodule
