# ----------------------------------------------------------------------------
# dd_level_fifo.sby: engine level FIFO count, fill and order proofs
# ----------------------------------------------------------------------------
# count: total, drops at capacity and the fill bound of 6 cycles.
#        Unbounded, k-induction of depth 8.
# order: the head window against a shadow queue. Bounded, 8 cycles from
#        reset, abc bmc3.
# ovf_dd_bank_fifo with 16 words of 2 bits. Paths are relative to the
# repository root, where sby is started.
[tasks]
count
order

[options]
count: mode prove
count: depth 8
order: mode bmc
order: depth 8
multiclock off

[engines]
count: smtbmc yices
order: abc bmc3

[script]
count: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_dd_bank_fifo.v ovf_dd_bank_fifo_formal.sv --top ovf_dd_bank_fifo_formal -G CHECK_ORDER=0
order: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_dd_bank_fifo.v ovf_dd_bank_fifo_formal.sv --top ovf_dd_bank_fifo_formal -G CHECK_COUNT=0
prep -top ovf_dd_bank_fifo_formal
async2sync

[files]
rtl/include/ovf_params.vh
rtl/common/ovf_sram_sp.v
rtl/engine/ovf_dd_bank_fifo.v
dv/formal/ovf_dd_bank_fifo_formal.sv
