// ----------------------------------------------------------------------------
// ovf_live_flag.v: out-of-reset flag for ready outputs
// ----------------------------------------------------------------------------
module ovf_live_flag (
    clk,
    rst_n,
    live
);

  input clk;
  input rst_n;
  output live;

  // Ready outputs are gated with this flop instead of the synchronized reset,
  // so the reset net drives flop reset pins only and never a data path.
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign live = live_q;

endmodule
