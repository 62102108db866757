// ----------------------------------------------------------------------------
// ovf_fifo_chk.sv: FIFO handshake, count and order assertions
// ----------------------------------------------------------------------------
module ovf_fifo_chk #(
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

  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input rst_n;
  input in_valid;
  input in_ready;
  input [WIDTH-1:0] in_data;
  input out_valid;
  input out_ready;
  input [WIDTH-1:0] out_data;
  input [COUNT_W-1:0] count;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= 32'd0;
      popped <= 32'd0;
    end else begin
      if (push) begin
        expected[pushed%DEPTH] <= in_data;
        pushed <= pushed + 32'd1;
      end
      if (pop) begin
        popped <= popped + 32'd1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_count_bound :
  assert property (@(posedge clk) disable iff (!armed) count <= DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!armed) (count == DEPTH) |-> !in_ready);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!armed) (count == 0) |-> !out_valid);

  a_valid_when_stored :
  assert property (@(posedge clk) disable iff (!armed) (count != 0) |-> out_valid);

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!armed) (count < DEPTH) |-> in_ready);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!armed) count == (pushed - popped));

  a_head_order :
  assert property (@(posedge clk) disable iff (!armed) pop |-> out_data == expected[popped%DEPTH]);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!armed)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind ovf_fifo ovf_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
