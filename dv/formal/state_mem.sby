# ----------------------------------------------------------------------------
# state_mem.sby: state-memory ordering and fixed-delay proofs
# ----------------------------------------------------------------------------
# flow: ovf_state_mem with 2 lanes, 4 banks, read delay 8, one request and
#       one read data stage in each RAM, write buffers of 8. Every accepted
#       read returns once at exactly the read delay and the stall always
#       clears. Unbounded, abc pdr.
# bank: ovf_state_bank with 2 lanes, read delay 10 as on the chip, and the
#       top level's stall and ready. Every read reaches its lane and slot by
#       the read delay, once, with the latest older write, across the RAM
#       stages. Unbounded, k-induction of depth 3 over the helper invariants
#       in the wrapper.
# data: ovf_state_mem as in flow, data of the tracked read. Bounded, 13
#       cycles from reset, abc bmc3, which checks reads accepted at the
#       first three tick values.
# Paths are relative to the repository root, where sby is started.

[tasks]
flow
bank
data

[options]
flow: mode prove
bank: mode prove
bank: depth 3
data: mode bmc
data: depth 13
multiclock off

[engines]
flow: abc pdr
bank: smtbmc yices
data: abc bmc3

[script]
flow: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_xor_hash.v ovf_state_bank.v ovf_state_mem.v ovf_state_mem_formal.sv --top ovf_state_mem_formal -G CHECK_DATA=0
data: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_xor_hash.v ovf_state_bank.v ovf_state_mem.v ovf_state_mem_formal.sv --top ovf_state_mem_formal -G CHECK_FLOW=0
bank: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_state_bank.v ovf_state_bank_formal.sv --top ovf_state_bank_formal -G BANKS=4
flow: prep -top ovf_state_mem_formal
data: prep -top ovf_state_mem_formal
bank: prep -top ovf_state_bank_formal
async2sync

[files]
rtl/include/ovf_params.vh
rtl/common/ovf_sram_sp.v
rtl/state_mem/ovf_xor_hash.v
rtl/state_mem/ovf_state_bank.v
rtl/state_mem/ovf_state_mem.v
dv/formal/ovf_state_mem_formal.sv
dv/formal/ovf_state_bank_formal.sv
