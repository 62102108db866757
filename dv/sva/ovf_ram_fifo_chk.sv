// ----------------------------------------------------------------------------
// ovf_ram_fifo_chk.sv: RAM FIFO handshake, occupancy and order assertions
// ----------------------------------------------------------------------------
module ovf_ram_fifo_chk #(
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
    count,
    ram_count,
    read_pending,
    head_count,
    ram_ce,
    ram_write,
    read_issue,
    head_bypass
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer LATENCY = 1 + IN_STAGES + OUT_STAGES;
  localparam integer HEAD_DEPTH = LATENCY + 2;
  localparam integer HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam integer PENDING_W = $clog2(LATENCY + 1);

  input clk;
  input rst_n;
  input in_valid;
  input in_ready;
  input [WIDTH-1:0] in_data;
  input out_valid;
  input out_ready;
  input [WIDTH-1:0] out_data;
  input [COUNT_W-1:0] count;
  input [COUNT_W-1:0] ram_count;
  input [PENDING_W-1:0] read_pending;
  input [HEAD_COUNT_W-1:0] head_count;
  input ram_ce;
  input ram_write;
  input read_issue;
  input head_bypass;

  // Armed from the first reset
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .armed     (armed)
  );

  wire push = in_valid & in_ready;
  wire pop = out_valid & out_ready;

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // Words are kept by their push number, so the expected head is the word
  // pushed exactly pops-so-far ago.
  reg [WIDTH-1:0] expected[0:DEPTH-1];
  reg [31:0] pushed;
  reg [31:0] popped;
  int quiet_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed       <= 32'd0;
      popped       <= 32'd0;
      quiet_cycles <= 0;
    end else begin
      if (push) begin
        expected[pushed%DEPTH] <= in_data;
        pushed <= pushed + 32'd1;
      end
      if (pop) begin
        popped <= popped + 32'd1;
      end
      quiet_cycles <= (ram_write || out_valid || count == 0) ? 0 : quiet_cycles + 1;
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!armed) in_ready == (int'(count) < DEPTH));

  a_valid_when_stored :
  assert property (@(posedge clk) disable iff (!armed) out_valid |-> count != 0);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!armed) 32'(count) == pushed - popped);

  a_head_order :
  assert property (@(posedge clk) disable iff (!armed) pop |-> out_data == expected[popped%DEPTH]);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!armed)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({in_ready, out_valid, count}));

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_bound :
  assert property (@(posedge clk) disable iff (!armed) int'(count) <= DEPTH);

  a_count_split :
  assert property (@(posedge clk) disable iff (!armed)
      int'(count) == int'(ram_count) + int'(read_pending) + int'(head_count));

  a_head_bound :
  assert property (@(posedge clk) disable iff (!armed)
      int'(head_count) + int'(read_pending) <= HEAD_DEPTH);

  a_head_flag :
  assert property (@(posedge clk) disable iff (!armed) out_valid == (head_count != 0));

  // A write has priority on the one RAM port, and a bypass only happens with
  // nothing older in the RAM or its read pipeline.
  a_one_access :
  assert property (@(posedge clk) disable iff (!armed)
      ram_ce == (ram_write || read_issue) && !(ram_write && read_issue));

  a_write_room :
  assert property (@(posedge clk) disable iff (!armed) ram_write |-> int'(ram_count) < DEPTH);

  a_bypass_order :
  assert property (@(posedge clk) disable iff (!armed)
      head_bypass |-> ram_count == 0 && read_pending == 0);

  // Without a write the head refills within the read latency plus one cycle.
  a_refill :
  assert property (@(posedge clk) disable iff (!armed) quiet_cycles <= LATENCY + 1 || count == 0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_ram_full :
  cover property (@(posedge clk) disable iff (!armed) int'(ram_count) == DEPTH - HEAD_DEPTH);

  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!armed) int'(count) == DEPTH && out_ready);

endmodule

bind ovf_ram_fifo ovf_ram_fifo_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .IN_STAGES (IN_STAGES),
    .OUT_STAGES(OUT_STAGES)
) u_ram_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .count       (count),
    .ram_count   (ram_count),
    .read_pending(read_pending),
    .head_count  (head_count),
    .ram_ce      (ram_ce),
    .ram_write   (ram_write),
    .read_issue  (read_issue),
    .head_bypass (head_bypass)
);
