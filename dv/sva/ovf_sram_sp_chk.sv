// ----------------------------------------------------------------------------
// ovf_sram_sp_chk.sv: RAM wrapper access assertions
// ----------------------------------------------------------------------------
module ovf_sram_sp_chk #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    clk,
    sleep,
    ce,
    we,
    addr
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input sleep;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;

  // The wrapper has no reset, so the checks start after the first clock edge,
  // when the driving unit's reset has taken effect.
  reg armed = 1'b0;

  always @(posedge clk) begin
    armed <= 1'b1;
  end

  a_no_access_asleep :
  assert property (@(posedge clk) disable iff (!armed) !(ce && sleep));

  a_known_control :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({ce, sleep}));

  a_known_access :
  assert property (@(posedge clk) disable iff (!armed) ce |-> !$isunknown({we, addr}));

  a_address_range :
  assert property (@(posedge clk) disable iff (!armed) ce |-> addr < DEPTH);

endmodule

bind ovf_sram_sp ovf_sram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sram_sp_chk (
    .clk  (clk),
    .sleep(sleep),
    .ce   (ce),
    .we   (we),
    .addr (addr)
);

// ============================================================================
// Macro clock
// ============================================================================
// Each macro of the wrapper gets an edge of its gated clock in exactly the
// cycles in which its chip enable is high. The gated edges are counted by a
// toggle, and the toggle's value one edge of clk earlier marks whether the
// last cycle had one.
module ovf_sram_macro_chk (
    clk,
    macro_clk,
    ce
);

  input clk;
  input macro_clk;
  input ce;

  // The enable latch and the flops behind ce start random, so the checks
  // start after two edges of clk.
  reg  [1:0] warmup = 2'b00;
  reg        edge_toggle = 1'b0;
  reg        toggle_before = 1'b0;
  wire       armed = warmup[1];
  wire       gated_edge;

  always @(posedge clk) begin
    warmup <= {warmup[0], 1'b1};
    toggle_before <= edge_toggle;
  end

  always @(posedge macro_clk) begin
    edge_toggle <= ~edge_toggle;
  end

  assign gated_edge = edge_toggle != toggle_before;

  a_macro_edge_is_access :
  assert property (@(posedge clk) disable iff (!armed) gated_edge == $past(ce));

endmodule

bind ovf_sram_macro ovf_sram_macro_chk u_sram_macro_chk (
    .clk      (clk),
    .macro_clk(macro_clk),
    .ce       (ce)
);
