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
