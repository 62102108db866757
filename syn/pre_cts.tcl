# ----------------------------------------------------------------------------
# pre_cts.tcl: steps before clock tree synthesis
# ----------------------------------------------------------------------------
# The flow sources one file through PRE_CTS_TCL, so this one gathers the
# buffer allowance of timing repair and the sizing of the macro clock gates.
set ovf_syn_dir [file dirname [info script]]
source [file join $ovf_syn_dir repair_buffers.tcl]
source [file join $ovf_syn_dir macro_clock_gates.tcl]
