# ----------------------------------------------------------------------------
# state_mem.sby: state-memory ordering and fixed-delay proofs
# ----------------------------------------------------------------------------
# Every task runs at 4 banks, 2 beams, read delay 10, write buffers of 8
# and one request and one read data stage in each RAM, and every task is
# unbounded.
# flow:  ovf_state_mem with 2 lanes. Every accepted read returns once at
#        exactly the read delay and the stall always clears. abc pdr.
# bank:  ovf_state_bank with 4 lanes under the top level's stall, ready,
#        tick and sleep. Every return belongs to a read the bank holds, and
#        every read reaches its lane and slot once, by the read delay, with
#        the latest older write. k-induction of depth 3.
# slots: ovf_state_mem with 4 lanes, each bank replaced by
#        ovf_state_bank_stub, which keeps only the return contract that
#        the bank task proves. No two banks meet on one return slot, and a
#        read leaves with the latest older write. k-induction of depth 4.
# Paths are relative to the repository root, where sby is started.

[tasks]
flow         flow_proof
bank         bank_proof
slots        slots_proof

[options]
flow_proof: mode prove
bank_proof: mode prove
bank_proof: depth 3
slots_proof: mode prove
slots_proof: depth 4
multiclock off

[engines]
flow_proof: abc pdr
bank_proof: smtbmc yices
slots_proof: smtbmc yices

[script]
flow: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_xor_hash.v ovf_state_bank.v ovf_state_mem.v ovf_state_mem_formal.sv --top ovf_state_mem_formal -G CHECK_SLOTS=0
bank: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_state_bank.v ovf_state_bank_formal.sv --top ovf_state_bank_formal -G BANKS=4 -G LANES=4
slots: read_slang -DSYNTHESIS -I. ovf_xor_hash.v ovf_state_bank_stub.sv ovf_state_mem.v ovf_state_mem_formal.sv --top ovf_state_mem_formal -G CHECK_FLOW=0 -G LANES=4
flow_proof: prep -top ovf_state_mem_formal
bank_proof: prep -top ovf_state_bank_formal
slots_proof: hierarchy -top ovf_state_mem_formal
slots_proof: proc
slots_proof: flatten
slots_proof: setundef -undriven -anyseq
slots_proof: prep -top ovf_state_mem_formal
async2sync

[files]
rtl/include/ovf_params.vh
rtl/common/ovf_sram_sp.v
rtl/state_mem/ovf_xor_hash.v
rtl/state_mem/ovf_state_bank.v
rtl/state_mem/ovf_state_mem.v
dv/formal/ovf_state_mem_formal.sv
dv/formal/ovf_state_bank_formal.sv
dv/formal/ovf_state_bank_stub.sv
