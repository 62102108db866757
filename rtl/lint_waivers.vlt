// ----------------------------------------------------------------------------
// lint_waivers.vlt: Verilator lint waivers with reasons
// ----------------------------------------------------------------------------
`verilator_config

// Shared constant files: every module that includes one uses a subset.
lint_off -rule UNUSEDPARAM -file "*ovf_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*ovf_regs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*ovf_norm_sizes.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*ovf_cluster_entry.vh" -match "*"

// The enable latch of the clock gate is the one intended latch.
lint_off -rule LATCH -file "*ovf_clock_gate.v" -match "*enable_latch*"

// Reciprocal square root: bits below the kept result are dropped by design
// (normalizing shift output above bit 15, product bits below 2^15).
lint_off -rule UNUSEDSIGNAL -file "*ovf_rsqrt.v" -match "*rsq_scaled_s0*"
lint_off -rule UNUSEDSIGNAL -file "*ovf_rsqrt.v" -match "*rsq_part_lo_s3*"
lint_off -rule UNUSEDSIGNAL -file "*ovf_rsqrt.v" -match "*rsq_sum_s3*"

// Observation outputs left open at the top: the FIFO fill level of the round
// time queue and the engine lane count serve the unit checkers only.
lint_off -rule UNUSEDSIGNAL -file "*ovf_top.v" -match "*'rtq_count'*"
lint_off -rule UNUSEDSIGNAL -file "*ovf_top.v" -match "*'eng_lanes_issued'*"
