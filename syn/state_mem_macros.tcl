# ----------------------------------------------------------------------------
# state_mem_macros.tcl: ovf_state_mem macro row
# ----------------------------------------------------------------------------
# The fakeram pins sit on one side edge, with clk, ce_in, we_in and addr_in
# at the top and rd_out at the bottom. The macros are placed in one row on
# the bottom edge of the core, upright or mirrored about the vertical axis,
# so that the clock and address pins face the band of cells above the row.
# The macro placer turned most of them upside down, which left their clock
# pins 165 um from the nearest cell row, and hold at the address pins then
# failed by up to 255 ps at the fast corner.

# ============================================================================
# Row geometry
# ============================================================================
set block    [ord::get_db_block]
set dbu      [$block getDbUnitsPerMicron]
set core     [$block getCoreArea]
set core_x0  [expr {double([$core xMin]) / $dbu}]
set core_x1  [expr {double([$core xMax]) / $dbu}]
set core_y0  [expr {double([$core yMin]) / $dbu}]
set halo     2.0

# Macros by bank and beam
set pattern {^g_bank\\\[([0-9]+)\\\]\.u_bank\.g_beam\\\[([0-9]+)\\\]\..*\.u_ram$}
set macros   {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && [regexp $pattern [$inst getName] -> bank beam]} {
    lappend macros [list $bank $beam [$inst getName]]
  }
}
set macros   [lsort -integer -index 0 [lsort -integer -index 1 $macros]]
set count    [llength $macros]
if {$count == 0 || $count % 2 != 0} {
  error "state_mem_macros.tcl: expected an even number of bank macros, found $count"
}

set master   [[$block findInst [lindex $macros 0 2]] getMaster]
set width    [expr {double([$master getWidth]) / $dbu}]
set pitch    [expr {$width + 2 * $halo}]
set half     [expr {$count / 2}]
set row_y    [expr {$core_y0 + $halo}]
set left_x   [expr {$core_x0 + $halo}]
set right_x  [expr {$core_x1 - $halo - $width - ($half - 1) * $pitch}]

# ============================================================================
# Placement
# ============================================================================
# The lower half of the banks sits left of a channel of cells in the middle
# with its pins on the right edge, the upper half right of it with its pins
# on the left edge. The right group is aligned to the right edge of the core,
# so the channel takes whatever width the core leaves.
set index 0
foreach entry $macros {
  if {$index < $half} {
    set x           [expr {$left_x + $index * $pitch}]
    set orientation MY
  } else {
    set x           [expr {$right_x + ($index - $half) * $pitch}]
    set orientation R0
  }
  place_macro -macro_name [lindex $entry 2] \
    -location [list [format %.3f $x] [format %.3f $row_y]] \
    -orientation $orientation
  incr index
}
