# ----------------------------------------------------------------------------
# constraint.sdc: 600 MHz clock, port delays, drive and load
# ----------------------------------------------------------------------------
# ASAP7 libraries work in picoseconds.

# ============================================================================
# Clock
# ============================================================================
set clk_period       1667
set setup_margin     50
set hold_margin      10
set io_max_delay     [expr {$clk_period * 0.30}]
set io_min_delay     40
set io_latency       [expr {[info exists ::env(OVF_IO_LATENCY)] ? $::env(OVF_IO_LATENCY) : 60}]
set io_driver        BUFx2_ASAP7_75t_R
set io_load          4

# The margins cover jitter and the skew left after clock tree synthesis.
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold $hold_margin [get_clocks clk]

# ============================================================================
# Port clock
# ============================================================================
# The neighbouring block's flops sit behind a clock tree like this one's, so
# the ports are timed against a virtual clock that carries the same insertion
# delay. It is given as source latency because network latency on a virtual
# clock is dropped once the clocks are propagated after clock tree synthesis.
# OVF_IO_LATENCY moves it to the tree that a unit actually gets.
create_clock -name clk_io -period $clk_period
set_clock_latency -source $io_latency [get_clocks clk_io]
set_clock_uncertainty -setup $setup_margin [get_clocks clk_io]
set_clock_uncertainty -hold $hold_margin [get_clocks clk_io]

# ============================================================================
# Port delays
# ============================================================================
# Every data port sits between flops of the neighbouring block, which takes
# 30 % of the cycle on the far side at the slow corner and at least 40 ps at
# the fast corner.
set_input_delay  -max $io_max_delay -clock clk_io [all_inputs -no_clocks]
set_input_delay  -min $io_min_delay -clock clk_io [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock clk_io [all_outputs]
set_output_delay -min $io_min_delay -clock clk_io [all_outputs]

# ============================================================================
# Port drive and load
# ============================================================================
# The flow gives its synthesis mapping a driver and a load, but not the SDC
# that timing repair and sign-off read, where an input would switch with an
# ideal edge and an output would drive nothing. Every input is therefore
# driven by a small buffer of the neighbouring block and every output loads
# a few of its pins and the wire to them (fF).
set_driving_cell -lib_cell $io_driver -pin Y [all_inputs -no_clocks]
set_load $io_load [all_outputs]

# ============================================================================
# Exceptions
# ============================================================================
# At the top, rst_n is asynchronous and only reaches the reset synchronizer,
# whose first stage may go metastable by design, so its path is not timed.
# A unit laid out alone gets rst_n from the last flop of that synchronizer,
# so there it keeps its port delays and recovery and removal are timed.
if {$::env(DESIGN_NAME) eq "ovf_top" && [llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# test_en only forces the clock gates open during scan shift, when the
# functional clock is slow, so the block is timed in functional mode with
# test_en held low. A false path would leave the gates' SE pins unconstrained.
if {[llength [get_ports -quiet test_en]] > 0} {
  set_case_analysis 0 [get_ports test_en]
}

# Resets are not buffered before placement, so make synth times data pins
# only (OVF_DATA_PINS_ONLY). From floorplan on, recovery and removal are timed.
if {[info exists ::env(OVF_DATA_PINS_ONLY)]} {
  set_false_path -to [all_registers -async_pins]
}
