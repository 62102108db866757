// ----------------------------------------------------------------------------
// ovf_fakeram_chk.sv: macro clock pin assertions
// ----------------------------------------------------------------------------
// Bound to the macro models, so the edges are those at the clock pin of each
// fakeram7 instance, whatever net drives it. The file sits apart from the
// checkers that every top-level build compiles, because only builds with the
// macro models can bind it.
module ovf_fakeram_chk (
    clk,
    ce_in,
    we_in
);

  input clk;
  input ce_in;
  input we_in;

  // The flops behind ce_in start random, so the checks start at the third
  // edge of the pin.
  reg  [1:0] warmup = 2'b00;
  wire       armed = warmup[1];

  always @(posedge clk) begin
    warmup <= {warmup[0], 1'b1};
  end

  a_pin_edge_is_access :
  assert property (@(posedge clk) disable iff (!armed) ce_in);

  a_known_pin_access :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({ce_in, we_in}));

endmodule

bind ovf_fakeram_model ovf_fakeram_chk u_fakeram_chk (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
