# ----------------------------------------------------------------------------
# elab.tcl: yosys elaboration report for make elab
# ----------------------------------------------------------------------------
# Environment: ELAB_TOP, ELAB_FILELIST, ELAB_PARAMS ("NAME=VALUE ..."),
# ELAB_REPORT (output file). scripts/check_elab.py reads the report.
yosys -import

set root     [file normalize [file join [file dirname [info script]] ..]]
set top      $::env(ELAB_TOP)
set filelist $::env(ELAB_FILELIST)
set report   $::env(ELAB_REPORT)

set sources  [exec python3 $root/scripts/filelist.py $filelist]
set includes [exec python3 $root/scripts/filelist.py --includes $filelist]

set slang_args [list --top $top --keep-hierarchy -U SYNTHESIS]
foreach dir $includes {
  lappend slang_args -I$dir
}
foreach param $::env(ELAB_PARAMS) {
  lappend slang_args -G $param
}

# ============================================================================
# Elaboration
# ============================================================================
yosys read_slang {*}$slang_args {*}$sources
yosys hierarchy -check -top $top
yosys proc

# ============================================================================
# Report
# ============================================================================
yosys tee -q -o $report log "== latches"
yosys tee -q -a $report select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*
yosys tee -q -a $report log "== check"
yosys flatten
yosys tee -q -a $report check
yosys tee -q -a $report log "== end"
