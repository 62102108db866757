# ----------------------------------------------------------------------------
# dma.sby: host-ring publication, error, drain and drop-count proofs
# ----------------------------------------------------------------------------
# One task: ovf_dma with a ring of 1, 2 or 4 slots and the AXI4 slave
# constrained only by the AXI4 rules. Unbounded, k-induction of depth 8
# over the helper invariants in the wrapper. SYNTHESIS is undefined so that
# the record FIFO's RAM is read as the wrapper's flop array, because the
# fakeram macros have no model here. Paths are relative to the repository
# root, where sby is started.
[options]
mode prove
depth 8
multiclock off

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -I. ovf_sram_sp.v ovf_ram_fifo.v ovf_live_flag.v ovf_dma.v ovf_dma_formal.sv --top ovf_dma_formal
prep -top ovf_dma_formal
async2sync

[files]
rtl/include/ovf_params.vh
rtl/include/ovf_regs.vh
rtl/common/ovf_sram_sp.v
rtl/common/ovf_ram_fifo.v
rtl/common/ovf_live_flag.v
rtl/output/ovf_dma.v
dv/formal/ovf_dma_formal.sv
