# ----------------------------------------------------------------------------
# macro_clock_gates.tcl: drive strength of the macro clock gates
# ----------------------------------------------------------------------------
# The clock gate wrapper (ovf_clock_gate) instantiates the smallest gate,
# ICGx1, because clock tree synthesis buffers the fan-out of a gate that
# drives flops. A gate in front of a macro drives that macro's clock pin
# alone (25 fF) with no buffer after it, and with its wire the x1 cell
# reaches about 514 ps of slew at the slow corner against the library's
# 320 ps limit. Before clock tree synthesis, every ICGx1 whose gated clock
# reaches only macro pins is therefore resized to ICGx4, which meets the
# limit up to 92 fF. The detailed placement that follows clock tree
# synthesis legalizes the wider cells. Sourced through PRE_CTS_TCL.
set ovf_block [ord::get_db_block]
set ovf_resized 0
foreach inst [$ovf_block getInsts] {
  if {[[$inst getMaster] getName] ne "ICGx1_ASAP7_75t_R"} {
    continue
  }
  set net [[$inst findITerm GCLK] getNet]
  if {$net eq "NULL"} {
    continue
  }
  set sinks 0
  set macro_sinks 0
  foreach iterm [$net getITerms] {
    if {[$iterm getInst] eq $inst} {
      continue
    }
    incr sinks
    if {[[[$iterm getInst] getMaster] isBlock]} {
      incr macro_sinks
    }
  }
  if {$sinks > 0 && $sinks == $macro_sinks} {
    replace_cell [$inst getName] ICGx4_ASAP7_75t_R
    incr ovf_resized
  }
}
puts "macro_clock_gates: $ovf_resized macro clock gates resized from ICGx1 to ICGx4"
