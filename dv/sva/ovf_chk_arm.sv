// ----------------------------------------------------------------------------
// ovf_chk_arm.sv: checker enable from the first reset
// ----------------------------------------------------------------------------
module ovf_chk_arm (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen,
    output logic armed
);

  // The flag alone starts from an initial value, because the unit's state is
  // random until its first reset. It is set at the first clock edge in reset,
  // so reset checks guarded by it skip that edge, which is the one that clears
  // the flops when the reset starts low without a falling edge.
  logic seen;

  initial seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b1;
    end
  end

  assign reset_seen = seen;
  assign armed = rst_n && seen;

endmodule
