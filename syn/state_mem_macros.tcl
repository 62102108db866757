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
set macro_width   20.33
set halo          2.0
set pitch         [expr {$macro_width + 2 * $halo}]
set row_y         4.16
set left_x        4.052
set right_x       263.012

# Banks 0 and 1 left of the middle channel, pins on their right edge
# Banks 2 and 3 right of it, pins on their left edge
foreach {bank first_x orientation} [list 0 $left_x MY 1 [expr {$left_x + 4 * $pitch}] MY \
                                         2 $right_x R0 3 [expr {$right_x + 4 * $pitch}] R0] {
  for {set beam 0} {$beam < 4} {incr beam} {
    set name "g_bank\\\[$bank\\\].u_bank.g_beam\\\[$beam\\\].u_ram.g_macro.g_row\\\[0\\\].g_col\\\[0\\\].u_macro.g_2048x39.u_ram"
    place_macro -macro_name $name \
      -location [list [expr {$first_x + $beam * $pitch}] $row_y] \
      -orientation $orientation
  }
}
