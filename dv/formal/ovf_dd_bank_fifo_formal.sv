// ----------------------------------------------------------------------------
// ovf_dd_bank_fifo_formal.sv: level FIFO order and count proof
// ----------------------------------------------------------------------------
module ovf_dd_bank_fifo_formal #(
    parameter integer WIDTH = 2,
    parameter integer DEPTH = 16,
    parameter integer FILL_BOUND = 6,
    parameter integer CHECK_ORDER = 1,
    parameter integer CHECK_COUNT = 1
) (
    clk,
    rst_n,
    flush,
    push_valid,
    push_data,
    pop_count
);

  localparam integer N_BEAM = 2;
  localparam integer N_CHAN = 2;
  localparam integer N_DM = 2;
  localparam integer STREAM_WORDS = 1;

  `include "ovf_params.vh"

  localparam integer LANES = ENGINE_LANES;
  localparam integer LCNT_W = $clog2(LANES + 1);
  localparam integer BANKS = 2 * ENGINE_LANES;
  localparam integer PF_W = $clog2(2 * BANKS);
  localparam integer CNT_W = $clog2(DEPTH + 2 * BANKS + 1) + 1;
  localparam integer WAIT_W = 4;
  localparam integer BSEL_W = $clog2(BANKS);
  localparam integer PF_DEPTH = 2 * BANKS;
  localparam integer SHADOW_AW = 6;
  localparam integer SHADOW_DEPTH = 1 << SHADOW_AW;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [LANES-1:0] push_valid;
  input wire [LANES*WIDTH-1:0] push_data;
  input wire [LCNT_W-1:0] pop_count;

  wire [     LCNT_W-1:0] push_drop;
  wire [LANES*WIDTH-1:0] head_data;
  wire [         PF_W:0] avail;
  wire [      CNT_W-1:0] total;

  ovf_dd_bank_fifo #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_data (push_data),
      .push_drop (push_drop),
      .pop_count (pop_count),
      .head_data (head_data),
      .avail     (avail),
      .total     (total)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The issue unit pops at most the prefetched values.
  reg init = 1'b1;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  always @* begin
    if (init) begin
      assume (!rst_n);
    end
    assume (pop_count <= LANES);
    assume ({{(PF_W + 1 - LCNT_W) {1'b0}}, pop_count} <= avail);
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Accepted pushes, in lane order, are written to a shadow queue indexed by
  // their running number. The head window must show the shadow queue.
  reg     [LCNT_W-1:0] push_n;
  reg     [LCNT_W-1:0] push_acc;
  reg     [ WIDTH-1:0] push_value[0:LANES-1];
  integer              lane;

  always @* begin
    push_n = {LCNT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      push_value[lane] = {WIDTH{1'b0}};
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (push_valid[lane]) begin
        push_value[push_n[LCNT_W-2:0]] = push_data[lane*WIDTH+:WIDTH];
        push_n = push_n + 1'b1;
      end
    end
    push_acc = push_n - push_drop;
  end

  reg [CNT_W-1:0] ref_total;
  reg [WAIT_W-1:0] starve;
  reg [WIDTH-1:0] shadow[0:SHADOW_DEPTH-1];
  reg [SHADOW_AW-1:0] shadow_head;
  reg [SHADOW_AW-1:0] shadow_tail;

  wire [CNT_W-1:0] pops = {{(CNT_W - LCNT_W) {1'b0}}, pop_count};
  wire wr_phase = u_fifo.bf_wr_phase;
  wire [CNT_W-1:0] ram_fill = {
    {(CNT_W - $clog2(DEPTH) - 1) {1'b0}}, u_fifo.bf_wr_idx - u_fifo.bf_rd_idx
  };
  wire [CNT_W-1:0] stage_n = {{(CNT_W - LCNT_W) {1'b0}}, u_fifo.bf_stage_n};
  wire [CNT_W-1:0] pf_fill = {{(CNT_W - PF_W - 1) {1'b0}}, avail};
  wire [CNT_W-1:0] fill_n = {{(CNT_W - $clog2(BANKS + 1)) {1'b0}}, u_fifo.bf_fill_n};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_total   <= {CNT_W{1'b0}};
      starve      <= {WAIT_W{1'b0}};
      shadow_head <= {SHADOW_AW{1'b0}};
      shadow_tail <= {SHADOW_AW{1'b0}};
    end else if (flush) begin
      ref_total   <= {CNT_W{1'b0}};
      starve      <= {WAIT_W{1'b0}};
      shadow_head <= {SHADOW_AW{1'b0}};
      shadow_tail <= {SHADOW_AW{1'b0}};
    end else begin
      ref_total   <= ref_total + {{(CNT_W - LCNT_W) {1'b0}}, push_acc} - pops;
      shadow_head <= shadow_head + {{(SHADOW_AW - LCNT_W) {1'b0}}, pop_count};
      shadow_tail <= shadow_tail + {{(SHADOW_AW - LCNT_W) {1'b0}}, push_acc};
      if ((ref_total != {CNT_W{1'b0}}) && (avail == {(PF_W + 1) {1'b0}})) begin
        starve <= starve + 1'b1;
      end else begin
        starve <= {WAIT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!flush && (lane < push_acc)) begin
        shadow[shadow_tail+lane[SHADOW_AW-1:0]] <= push_value[lane];
      end
    end
  end

  // ==========================================================================
  // Storage seen by the proof
  // ==========================================================================
  // Values sit, oldest first, in the prefetch buffer, in the bank read
  // registers of the fill in flight, in the banks and in the staging slots.
  wire [BANKS*WIDTH-1:0] bank_rdata;
  wire [BANKS*WIDTH-1:0] bank_word0;
  wire [BANKS*WIDTH-1:0] bank_word1;

  genvar bank_g;
  generate
    for (bank_g = 0; bank_g < BANKS; bank_g = bank_g + 1) begin : g_peek
      assign bank_rdata[bank_g*WIDTH+:WIDTH] = u_fifo.g_bank[bank_g].u_ram.g_array.rdata_reg;
      assign bank_word0[bank_g*WIDTH+:WIDTH] = u_fifo.g_bank[bank_g].u_ram.g_array.mem[0];
      assign bank_word1[bank_g*WIDTH+:WIDTH] = u_fifo.g_bank[bank_g].u_ram.g_array.mem[1];
    end
  endgenerate

  reg     [       PF_W-1:0] pf_index;
  reg     [     BSEL_W-1:0] bank_index;
  reg     [$clog2(DEPTH):0] element;
  reg     [  SHADOW_AW-1:0] shadow_index;
  reg     [      WIDTH-1:0] stored;
  reg                       order_bad;
  integer                   offset;

  always @* begin
    order_bad = 1'b0;
    pf_index = {PF_W{1'b0}};
    bank_index = {BSEL_W{1'b0}};
    element = {($clog2(DEPTH) + 1) {1'b0}};
    shadow_index = {SHADOW_AW{1'b0}};
    stored = {WIDTH{1'b0}};

    for (offset = 0; offset < PF_DEPTH; offset = offset + 1) begin
      pf_index = u_fifo.bf_pf_rp[PF_W-1:0] + offset[PF_W-1:0];
      shadow_index = shadow_head + offset[SHADOW_AW-1:0];
      if ((offset < pf_fill) && (u_fifo.bf_pf[pf_index] != shadow[shadow_index])) begin
        order_bad = 1'b1;
      end
    end

    for (offset = 0; offset < BANKS; offset = offset + 1) begin
      bank_index   = u_fifo.bf_fill_bank + offset[BSEL_W-1:0];
      shadow_index = shadow_head + pf_fill[SHADOW_AW-1:0] + offset[SHADOW_AW-1:0];
      if ((offset < fill_n) && (bank_rdata[bank_index*WIDTH+:WIDTH] != shadow[shadow_index])) begin
        order_bad = 1'b1;
      end
    end

    for (offset = 0; offset < DEPTH; offset = offset + 1) begin
      element = u_fifo.bf_rd_idx + offset[$clog2(DEPTH):0];
      bank_index = element[BSEL_W-1:0];
      stored = element[BSEL_W] ? bank_word1[bank_index*WIDTH+:WIDTH] :
          bank_word0[bank_index*WIDTH+:WIDTH];
      shadow_index = shadow_head + pf_fill[SHADOW_AW-1:0] + fill_n[SHADOW_AW-1:0] +
          offset[SHADOW_AW-1:0];
      if ((offset < ram_fill) && (stored != shadow[shadow_index])) begin
        order_bad = 1'b1;
      end
    end

    for (offset = 0; offset < LANES; offset = offset + 1) begin
      shadow_index = shadow_head + pf_fill[SHADOW_AW-1:0] + fill_n[SHADOW_AW-1:0] +
          ram_fill[SHADOW_AW-1:0] + offset[SHADOW_AW-1:0];
      if ((offset < stage_n) && (u_fifo.bf_stage[offset] != shadow[shadow_index])) begin
        order_bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  reg     [SHADOW_AW-1:0] head_index;
  integer                 head;

  always @* begin
    if (!init && rst_n) begin
      if (CHECK_COUNT != 0) begin
        // count exact, drops only at capacity
        assert (total == ref_total);
        assert (pf_fill <= ref_total);
        if (push_drop != {LCNT_W{1'b0}}) begin
          assert (ref_total + {{(CNT_W - LCNT_W) {1'b0}}, push_acc} >= DEPTH);
        end

        // a stored value reaches the head within the fill bound
        assert (starve < FILL_BOUND);

        // helper invariants: where the stored values sit
        assert (ram_fill <= DEPTH);
        assert (stage_n <= LANES);
        assert (pf_fill + fill_n <= PF_DEPTH);
        assert (fill_n <= BANKS);
        assert (ref_total == pf_fill + fill_n + ram_fill + stage_n);
        if (!wr_phase) begin
          assert (stage_n == {CNT_W{1'b0}});
          assert (fill_n == {CNT_W{1'b0}});
        end
        assert (u_fifo.bf_fill_bank == u_fifo.bf_rd_idx[BSEL_W-1:0] - u_fifo.bf_fill_n[BSEL_W-1:0]);
        assert (u_fifo.bf_pf_avail == u_fifo.bf_pf_wp - u_fifo.bf_pf_rp);
      end

      if (CHECK_ORDER != 0) begin
        // the head window shows the oldest values, in order
        for (head = 0; head < LANES; head = head + 1) begin
          head_index = shadow_head + head[SHADOW_AW-1:0];
          if (head < pf_fill) begin
            assert (head_data[head*WIDTH+:WIDTH] == shadow[head_index]);
          end
        end

        // helper invariants: every stored value equals its shadow
        assert (shadow_tail - shadow_head == ref_total[SHADOW_AW-1:0]);
        assert (!order_bad);
      end
    end
  end

endmodule
