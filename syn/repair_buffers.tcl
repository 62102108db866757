# ----------------------------------------------------------------------------
# repair_buffers.tcl: buffer allowance of the flow's timing repair
# ----------------------------------------------------------------------------
# The flow calls repair_timing without -max_buffer_percent, so hold repair
# stops once it has inserted 20% of the instance count in buffers. Where
# OVF_MAX_BUFFER_PERCENT is set, the flow's helper is wrapped to pass it on.
# Sourced through PRE_CTS_TCL (syn/pre_cts.tcl) and PRE_GLOBAL_ROUTE_TCL, the
# two steps that repair hold.
if {[info exists ::env(OVF_MAX_BUFFER_PERCENT)]
    && [info commands ovf_repair_timing_flow] eq ""} {
  rename repair_timing_helper ovf_repair_timing_flow

  proc repair_timing_helper {args} {
    ovf_repair_timing_flow {*}$args -max_buffer_percent $::env(OVF_MAX_BUFFER_PERCENT)
  }
}
