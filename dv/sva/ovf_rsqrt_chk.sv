// ----------------------------------------------------------------------------
// ovf_rsqrt_chk.sv: reciprocal square root latency assertions
// ----------------------------------------------------------------------------
module ovf_rsqrt_chk #(
    parameter integer STAGES  = 6,
    parameter integer LATENCY = 6
) (
    clk,
    rst_n,
    in_valid,
    out_valid
);

  input clk;
  input rst_n;
  input in_valid;
  input out_valid;

  // Armed from the first reset
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .armed     (armed)
  );

  // The datapath depth is fixed in the RTL and must equal the shared latency.
  initial begin
    a_stages_match_latency : assert (STAGES == LATENCY);
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!armed) in_valid |-> ##LATENCY out_valid);

  a_no_spurious_output :
  assert property (@(posedge clk) disable iff (!armed) out_valid |-> $past(in_valid, LATENCY));

endmodule

bind ovf_rsqrt ovf_rsqrt_chk #(
    .STAGES (RSQ_STAGES),
    .LATENCY(RSQRT_LATENCY)
) u_rsqrt_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
