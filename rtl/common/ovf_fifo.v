// ----------------------------------------------------------------------------
// ovf_fifo.v: show-ahead synchronous FIFO in flops
// ----------------------------------------------------------------------------
module ovf_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  localparam integer DEPTH_LAST = DEPTH - 1;

  localparam [PTR_W-1:0] PTR_LAST = DEPTH_LAST[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  input clk;
  input rst_n;
  input in_valid;
  output in_ready;
  input [WIDTH-1:0] in_data;
  output out_valid;
  input out_ready;
  output [WIDTH-1:0] out_data;
  output [COUNT_W-1:0] count;

  reg  [  WIDTH-1:0] fifo_mem        [0:DEPTH-1];
  reg  [  PTR_W-1:0] fifo_wr_ptr;
  reg  [  PTR_W-1:0] fifo_rd_ptr;
  reg  [COUNT_W-1:0] fifo_count;
  reg                fifo_full;
  reg                fifo_nonempty;
  reg  [COUNT_W-1:0] fifo_count_next;

  wire               fifo_push;
  wire               fifo_pop;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // in_ready depends on the stored count only, never on out_ready, so a full
  // FIFO refuses a push even in a cycle that pops. This keeps ready paths
  // registered; DEPTH >= 2 is needed for one word per cycle.
  assign in_ready  = ~fifo_full;
  assign out_valid = fifo_nonempty;
  assign fifo_push = in_valid & ~fifo_full;
  assign fifo_pop  = out_ready & fifo_nonempty;

  always @(*) begin
    case ({
      fifo_push, fifo_pop
    })
      2'b10:   fifo_count_next = fifo_count + COUNT_ONE;
      2'b01:   fifo_count_next = fifo_count - COUNT_ONE;
      default: fifo_count_next = fifo_count;
    endcase
  end

  // ==========================================================================
  // Pointers and flags
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr   <= {PTR_W{1'b0}};
      fifo_rd_ptr   <= {PTR_W{1'b0}};
      fifo_count    <= {COUNT_W{1'b0}};
      fifo_full     <= 1'b0;
      fifo_nonempty <= 1'b0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + PTR_ONE;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + PTR_ONE;
      end
      fifo_count    <= fifo_count_next;
      fifo_full     <= (fifo_count_next == COUNT_FULL);
      fifo_nonempty <= (fifo_count_next != {COUNT_W{1'b0}});
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= in_data;
    end
  end

  assign out_data = fifo_mem[fifo_rd_ptr];
  assign count    = fifo_count;

endmodule
