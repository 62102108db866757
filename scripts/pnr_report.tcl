# ----------------------------------------------------------------------------
# pnr_report.tcl: per-corner slack, limits, routing and port clocks after layout
# ----------------------------------------------------------------------------
# Runs inside the flow's final report, with the routed design and its
# parasitics loaded. check_pnr.py reads the files written here and fails on
# any line it does not know.

set report_file $::env(REPORTS_DIR)/6_ovf_signoff.rpt
set report [open $report_file w]

# The flow sources this file inside a procedure, so the channel is passed in.
proc report_value {channel name value} {
  puts $channel [format "%-24s %s" $name $value]
}

# ============================================================================
# Design size
# ============================================================================
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core_area [expr {([$core xMax] - [$core xMin]) * ([$core yMax] - [$core yMin]) / $dbu / $dbu}]

set logic_cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr logic_cells
  }
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] / $dbu / $dbu}]
}
report_value $report design $::env(DESIGN_NAME)
report_value $report cells $logic_cells
report_value $report macros $macros
report_value $report cell_area_um2 [format "%.1f" $cell_area]
report_value $report core_area_um2 [format "%.1f" $core_area]

# ============================================================================
# Routing
# ============================================================================
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
report_value $report unrouted_nets $unrouted
report_value $report design_is_routed [design_is_routed]

# ============================================================================
# Slack per corner
# ============================================================================
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  report_value $report "setup_slack_$corner" [sta::format_time [sta::worst_slack_scene $scene max] 2]
  report_value $report "hold_slack_$corner" [sta::format_time [sta::worst_slack_scene $scene min] 2]
  report_value $report "setup_tns_$corner" [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 2]
  report_value $report "hold_tns_$corner" [sta::format_time [sta::total_negative_slack_scene_cmd $scene min] 2]
}

# ============================================================================
# Slew and capacitance limits
# ============================================================================
# The counts cover every pin of every corner, clock nets included; the
# violators themselves are listed in 6_ovf_drv.rpt.
report_value $report max_slew_violations [sta::max_slew_violation_count]
report_value $report max_cap_violations [sta::max_capacitance_violation_count]
report_check_types -max_slew -max_capacitance -violators > $::env(REPORTS_DIR)/6_ovf_drv.rpt

close $report

# ============================================================================
# Port clock after clock tree synthesis
# ============================================================================
# The port delays only mean what the SDC says if clk_io still carries its
# source latency here, so the hold path from the inputs and the tree's own
# latency are kept for check_pnr.py to compare.
set port_file $::env(REPORTS_DIR)/6_ovf_port_clock.rpt
report_clock_latency -clocks [get_clocks clk] > $port_file
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -from [all_inputs -no_clocks] -format full_clock_expanded \
    -scenes $corner >> $port_file
}

# ============================================================================
# Timing checks
# ============================================================================
# check_setup prints nothing when clean, so a title line tells a clean run
# from one that never happened.
set check_file $::env(REPORTS_DIR)/6_ovf_check_setup.rpt
set check [open $check_file w]
puts $check "check_setup $::env(DESIGN_NAME)"
close $check
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops \
  -generated_clocks >> $check_file
