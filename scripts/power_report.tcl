# ----------------------------------------------------------------------------
# power_report.tcl: unit power at WC from top-level activity
# ----------------------------------------------------------------------------
# Run through the flow's run target, so that the platform and the unit's
# results are found as in the flow itself.

source $::env(SCRIPTS_DIR)/load.tcl

# A layout is read with its routed parasitics and propagated clocks. A
# netlist from synthesis has neither wires nor a clock tree, so its power
# counts pin loads only and an ideal clock.
set source $::env(OVF_POWER_SOURCE)
if {$source eq "layout"} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif {$source eq "netlist"} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  error "OVF_POWER_SOURCE must be layout or netlist, not $source"
}

# ============================================================================
# Activity from the dump
# ============================================================================
# read_saif finds the unit's ports only, because synthesis flattens the unit
# and renames nearly every net. Register outputs, macro outputs and the few
# nets that keep an RTL name are therefore annotated by name from the unit's
# toggle counts, and report_power propagates activity through the logic
# between them.
read_saif -scope $::env(OVF_SCOPE) $::env(OVF_SAIF)

set activity [dict create]
set file [open $::env(OVF_ACTIVITY)]
while {[gets $file line] >= 0} {
  lassign [split $line " "] name duty toggles
  dict set activity $name [list $duty $toggles]
}
close $file

set annotated [dict create]

proc annotate {pin name inverted} {
  upvar #0 activity activity annotated annotated
  if {![dict exists $activity $name] || [dict exists $annotated [get_full_name $pin]]} {
    return 0
  }
  lassign [dict get $activity $name] duty toggles
  if {$inverted} {
    set duty [expr {1.0 - $duty}]
  }
  set_power_activity -pins $pin -activity $toggles -duty $duty
  dict set annotated [get_full_name $pin] 1
  return 1
}

# Register outputs
# Synthesis names a flop after its RTL bit with the cell type appended
# (u_emit.em_seq[3]$_DFFE_PN0P_), and a QN output carries the inverse.
# all_registers also returns the macros, which are counted below.
set flops 0
set flops_from_dump 0
foreach pin [all_registers -output_pins] {
  set cell [get_cells -of_objects $pin]
  if {[get_property $cell is_memory]} {
    continue
  }
  incr flops
  if {[regexp {^(.*)\$_[A-Z0-9_]+_$} [get_full_name $cell] -> name]} {
    set inverted [string match "*N" [get_property $pin lib_pin_name]]
    incr flops_from_dump [annotate $pin $name $inverted]
  }
}

# Macro outputs
# The macro models are left out of the dump, so a macro's read data is taken
# from the rdata port of the ovf_sram_macro wrapper around it.
set macro_outputs 0
set macro_outputs_from_dump 0
foreach cell [get_cells -quiet -filter "is_memory"] {
  regsub {\.g_[0-9x]+\.u_ram$} [get_full_name $cell] "" wrapper
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    incr macro_outputs
    regsub {^rd_out} [get_property $pin lib_pin_name] "rdata" port
    incr macro_outputs_from_dump [annotate $pin "$wrapper.$port" 0]
  }
}

# Named nets
set named_nets_from_dump 0
foreach net [get_nets *] {
  set name [get_full_name $net]
  if {![dict exists $activity $name]} {
    continue
  }
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    incr named_nets_from_dump [annotate $pin $name 0]
  }
}

# Tie cells
# Their outputs would otherwise take the default input activity.
set constants [dict create]
foreach cell [get_cells -quiet -filter "ref_name =~ TIE*"] {
  set duty [string match "TIEHI*" [get_property $cell ref_name]]
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set_power_activity -pins $pin -activity 0 -duty $duty
    dict set constants [get_full_name $pin] 1
  }
}

# ============================================================================
# Reports
# ============================================================================
set report_file $::env(OVF_POWER_REPORT)
report_power -scene $::env(CORNER) -digits 4 -format json > $report_file.json
report_power -scene $::env(CORNER) -digits 4 > $report_file

# Every driver (cell output or input port) by the origin of its activity,
# which report_power has just propagated.
set origins [dict create dump 0]
set drivers [concat [get_pins -of_objects [get_cells *] -filter "direction == output"] \
               [all_inputs]]
foreach pin $drivers {
  set origin [lindex [get_property $pin activity] 2]
  if {[dict exists $annotated [get_full_name $pin]] || $origin eq "saif"} {
    set origin dump
  } elseif {[dict exists $constants [get_full_name $pin]]} {
    set origin constant
  }
  dict incr origins $origin
}

set report [open $report_file a]
puts $report "== activity"
puts $report "source $source"
puts $report "flops $flops from_dump $flops_from_dump"
puts $report "macro_outputs $macro_outputs from_dump $macro_outputs_from_dump"
puts $report "named_nets from_dump $named_nets_from_dump"
dict for {origin count} $origins {
  puts $report "drivers $origin $count"
}
close $report
