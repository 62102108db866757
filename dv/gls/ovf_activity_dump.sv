// ----------------------------------------------------------------------------
// ovf_activity_dump.sv: switching activity dump for report_power
// ----------------------------------------------------------------------------
`timescale 1ps / 1ps

module ovf_activity_dump;

  localparam longint ClockPs = 1667;

  // The simulator's SAIF writer counts from time zero whenever the dump
  // starts and ignores $dumpoff, so the dump runs from reset and the run
  // ends with it.
  initial begin
    $dumpfile("activity.saif");
    $dumpvars(0);
    #(`OVF_DUMP_CYCLES * ClockPs);
    $finish;
  end

endmodule

bind ovf_top ovf_activity_dump u_activity_dump ();
