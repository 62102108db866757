// ----------------------------------------------------------------------------
// ovf_ram_fifo.v: show-ahead FIFO on a single-port RAM
// ----------------------------------------------------------------------------
module ovf_ram_fifo #(
    parameter integer WIDTH      = 256,
    parameter integer DEPTH      = 32,
    parameter integer IN_STAGES  = 0,
    parameter integer OUT_STAGES = 0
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
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer LATENCY = 1 + IN_STAGES + OUT_STAGES;
  localparam integer HEAD_DEPTH = LATENCY + 2;
  localparam integer HEAD_PTR_W = $clog2(HEAD_DEPTH);
  localparam integer HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam integer PENDING_W = $clog2(LATENCY + 1);

  localparam integer DEPTH_LAST = DEPTH - 1;
  localparam integer HEAD_LAST = HEAD_DEPTH - 1;

  localparam [ADDR_W-1:0] ADDR_LAST = DEPTH_LAST[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [HEAD_PTR_W-1:0] HEAD_PTR_LAST = HEAD_LAST[HEAD_PTR_W-1:0];
  localparam [HEAD_PTR_W-1:0] HEAD_PTR_ONE = 1;
  localparam [HEAD_COUNT_W-1:0] HEAD_FULL = HEAD_DEPTH[HEAD_COUNT_W-1:0];
  localparam [HEAD_COUNT_W-1:0] HEAD_ONE = 1;
  localparam [PENDING_W-1:0] PENDING_ONE = 1;

  input clk;
  input rst_n;
  input in_valid;
  output in_ready;
  input [WIDTH-1:0] in_data;
  output out_valid;
  input out_ready;
  output [WIDTH-1:0] out_data;
  output [COUNT_W-1:0] count;

  // ==========================================================================
  // Signals
  // ==========================================================================
  reg     [     COUNT_W-1:0] fifo_count;
  reg                        fifo_full;
  reg     [     COUNT_W-1:0] ram_count;
  reg     [      ADDR_W-1:0] ram_wr_addr;
  reg     [      ADDR_W-1:0] ram_rd_addr;
  reg     [     LATENCY-1:0] read_pipe;
  reg     [   PENDING_W-1:0] read_pending;
  reg     [       WIDTH-1:0] head_mem     [0:HEAD_DEPTH-1];
  reg     [  HEAD_PTR_W-1:0] head_wr_ptr;
  reg     [  HEAD_PTR_W-1:0] head_rd_ptr;
  reg     [HEAD_COUNT_W-1:0] head_count;
  reg                        head_valid;

  wire                       fifo_push;
  wire                       fifo_pop;
  wire                       head_room;
  wire                       head_bypass;
  wire                       head_write;
  wire    [       WIDTH-1:0] head_wdata;
  wire    [  HEAD_COUNT_W:0] head_claimed;
  wire                       read_return;
  wire                       read_issue;
  wire                       ram_write;
  wire                       ram_ce;
  wire    [      ADDR_W-1:0] ram_addr;
  wire    [       WIDTH-1:0] ram_rdata;
  integer                    stage;

  // ==========================================================================
  // Routing
  // ==========================================================================
  // in_ready depends on the stored count only, as in ovf_fifo, so a full FIFO
  // refuses a push even in a cycle that pops.
  assign in_ready = ~fifo_full;
  assign out_valid = head_valid;
  assign fifo_push = in_valid & ~fifo_full;
  assign fifo_pop = out_ready & head_valid;

  // A push goes straight to the head while nothing older waits in the RAM
  // or in its read pipeline, so an idle FIFO passes one word per cycle. The
  // RAM requests use registered state and in_valid only, never out_ready,
  // which keeps the consumer's logic off the RAM's input pins. The head
  // holds one word more than the read latency covers to allow for that.
  assign head_room = (head_count != HEAD_FULL);
  assign head_bypass = fifo_push & (ram_count == {COUNT_W{1'b0}}) &
      (read_pending == {PENDING_W{1'b0}}) & head_room;
  assign ram_write = fifo_push & ~head_bypass;

  // The RAM has one port and a write cannot wait, so the write wins. A read
  // is issued only when the head will have a slot for its data.
  assign head_claimed = {1'b0, head_count} +
      {{(HEAD_COUNT_W + 1 - PENDING_W) {1'b0}}, read_pending};
  assign read_issue = (ram_count != {COUNT_W{1'b0}}) & ~ram_write &
      (head_claimed < {1'b0, HEAD_FULL});
  assign read_return = read_pipe[LATENCY-1];

  assign ram_ce = ram_write | read_issue;
  assign ram_addr = ram_write ? ram_wr_addr : ram_rd_addr;

  // ==========================================================================
  // Storage
  // ==========================================================================
  ovf_sram_sp #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .IN_STAGES (IN_STAGES),
      .OUT_STAGES(OUT_STAGES)
  ) u_ram (
      .clk  (clk),
      .sleep(1'b0),
      .ce   (ram_ce),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(in_data),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Counts and RAM pointers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count   <= {COUNT_W{1'b0}};
      fifo_full    <= 1'b0;
      ram_count    <= {COUNT_W{1'b0}};
      ram_wr_addr  <= {ADDR_W{1'b0}};
      ram_rd_addr  <= {ADDR_W{1'b0}};
      read_pipe    <= {LATENCY{1'b0}};
      read_pending <= {PENDING_W{1'b0}};
    end else begin
      case ({
        fifo_push, fifo_pop
      })
        2'b10: begin
          fifo_count <= fifo_count + COUNT_ONE;
          fifo_full  <= (fifo_count == COUNT_FULL - COUNT_ONE);
        end
        2'b01: begin
          fifo_count <= fifo_count - COUNT_ONE;
          fifo_full  <= 1'b0;
        end
        default: begin
          fifo_count <= fifo_count;
        end
      endcase

      case ({
        ram_write, read_issue
      })
        2'b10:   ram_count <= ram_count + COUNT_ONE;
        2'b01:   ram_count <= ram_count - COUNT_ONE;
        default: ram_count <= ram_count;
      endcase

      if (ram_write) begin
        ram_wr_addr <= (ram_wr_addr == ADDR_LAST) ? {ADDR_W{1'b0}} : ram_wr_addr + ADDR_ONE;
      end
      if (read_issue) begin
        ram_rd_addr <= (ram_rd_addr == ADDR_LAST) ? {ADDR_W{1'b0}} : ram_rd_addr + ADDR_ONE;
      end

      read_pipe[0] <= read_issue;
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        read_pipe[stage] <= read_pipe[stage-1];
      end
      case ({
        read_issue, read_return
      })
        2'b10:   read_pending <= read_pending + PENDING_ONE;
        2'b01:   read_pending <= read_pending - PENDING_ONE;
        default: read_pending <= read_pending;
      endcase
    end
  end

  // ==========================================================================
  // Head
  // ==========================================================================
  // Returning RAM data and a bypassing push never meet, because a bypass
  // needs an empty read pipeline.
  assign head_write = head_bypass | read_return;
  assign head_wdata = read_return ? ram_rdata : in_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wr_ptr <= {HEAD_PTR_W{1'b0}};
      head_rd_ptr <= {HEAD_PTR_W{1'b0}};
      head_count  <= {HEAD_COUNT_W{1'b0}};
      head_valid  <= 1'b0;
    end else begin
      if (head_write) begin
        head_wr_ptr <= (head_wr_ptr == HEAD_PTR_LAST) ? {HEAD_PTR_W{1'b0}} :
            head_wr_ptr + HEAD_PTR_ONE;
      end
      if (fifo_pop) begin
        head_rd_ptr <= (head_rd_ptr == HEAD_PTR_LAST) ? {HEAD_PTR_W{1'b0}} :
            head_rd_ptr + HEAD_PTR_ONE;
      end
      case ({
        head_write, fifo_pop
      })
        2'b10: begin
          head_count <= head_count + HEAD_ONE;
          head_valid <= 1'b1;
        end
        2'b01: begin
          head_count <= head_count - HEAD_ONE;
          head_valid <= (head_count != HEAD_ONE);
        end
        default: begin
          head_count <= head_count;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (head_write) begin
      head_mem[head_wr_ptr] <= head_wdata;
    end
  end

  assign out_data = head_mem[head_rd_ptr];
  assign count    = fifo_count;

endmodule
