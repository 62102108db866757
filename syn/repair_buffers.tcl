# ----------------------------------------------------------------------------
# repair_buffers.tcl: buffer allowance and output target of timing repair
# ----------------------------------------------------------------------------
# Sourced through PRE_CTS_TCL (syn/pre_cts.tcl) and PRE_GLOBAL_ROUTE_TCL, the
# two steps that repair hold. Both settings only make timing repair work
# harder. The SDC that the flow writes after each step, and that sign-off
# reads, is left as the constraint file gives it.
#
# OVF_MAX_BUFFER_PERCENT: the flow calls repair_timing without
# -max_buffer_percent, so hold repair stops once it has inserted 20% of the
# instance count in buffers. Where it is set, the flow's helper passes it on.
#
# OVF_OUTPUT_HOLD_UNCERTAINTY (ps): where set, hold repair sees this hold
# uncertainty on the paths from clk to the port clock clk_io, that is on the
# outputs, in place of the SDC's hold margin, and the SDC's value is restored
# as soon as repair returns. It is for a unit whose outputs lose more hold
# slack between the parasitic estimate that repair works from and the routed
# layout than HOLD_SLACK_MARGIN covers (syn/config.mk).
if {([info exists ::env(OVF_MAX_BUFFER_PERCENT)]
     || [info exists ::env(OVF_OUTPUT_HOLD_UNCERTAINTY)])
    && [info commands ovf_repair_timing_flow] eq ""} {
  rename repair_timing_helper ovf_repair_timing_flow

  proc repair_timing_helper {args} {
    if {[info exists ::env(OVF_MAX_BUFFER_PERCENT)]} {
      lappend args -max_buffer_percent $::env(OVF_MAX_BUFFER_PERCENT)
    }
    if {![info exists ::env(OVF_OUTPUT_HOLD_UNCERTAINTY)]} {
      return [ovf_repair_timing_flow {*}$args]
    }
    set from [get_clocks clk]
    set to   [get_clocks clk_io]
    if {[llength $from] != 1 || [llength $to] != 1} {
      error "repair_buffers: OVF_OUTPUT_HOLD_UNCERTAINTY needs the clocks clk and clk_io"
    }
    puts "repair_buffers: hold uncertainty clk to clk_io $::env(OVF_OUTPUT_HOLD_UNCERTAINTY) ps during repair"
    set_clock_uncertainty -from $from -to $to -hold $::env(OVF_OUTPUT_HOLD_UNCERTAINTY)
    catch {ovf_repair_timing_flow {*}$args} result options
    unset_clock_uncertainty -from $from -to $to -hold
    puts "repair_buffers: hold uncertainty clk to clk_io restored to the SDC's"
    return -options $options $result
  }
}
