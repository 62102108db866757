# ----------------------------------------------------------------------------
# macro_clock_gates.tcl: drive strength of the macro clock gates
# ----------------------------------------------------------------------------
# A gate in front of a macro drives its clock pin alone, with no buffer from
# clock tree synthesis after it, and an ICGx1 reached 514 ps of slew there
# against a 320 ps limit. Such gates are resized to ICGx4 before clock tree
# synthesis, whose detailed placement then legalizes them.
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
