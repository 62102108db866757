# ----------------------------------------------------------------------------
# power_report.tcl: unit power at WC from top-level activity
# ----------------------------------------------------------------------------
# Run through the flow's run target, so that the platform and the unit's
# routed results are found as in the flow itself.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

read_saif -scope $::env(OVF_SCOPE) $::env(OVF_SAIF)

set report_file $::env(OVF_POWER_REPORT)
report_power -scene $::env(CORNER) -format json > $report_file.json
report_power -scene $::env(CORNER) > $report_file
report_activity_annotation >> $report_file
