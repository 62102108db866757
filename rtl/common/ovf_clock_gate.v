// ----------------------------------------------------------------------------
// ovf_clock_gate.v: latch-based clock gate with test enable
// ----------------------------------------------------------------------------
module ovf_clock_gate (
    clk,
    en,
    test_en,
    gclk
);

  input clk;
  input en;
  input test_en;
  output gclk;

`ifdef SYNTHESIS
  // ASAP7 integrated clock gate (latch, precontrol test enable)
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  // The enable latch is transparent while clk is low, so the gated clock
  // never glitches. This is the one intended latch of the design.
  reg enable_latch;

  always @(clk or en or test_en) begin
    if (!clk) begin
      enable_latch = en | test_en;
    end
  end

  assign gclk = clk & enable_latch;
`endif

endmodule
