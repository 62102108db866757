# ----------------------------------------------------------------------------
# state_mem_layout.sby: state-memory proofs at the layout's lanes and buffers
# ----------------------------------------------------------------------------
# The flow, bank and slots proofs of state_mem.sby with the 2 lanes and write
# buffers of 4 of the state memory's layout. Channel count, DM count and
# stream size stay at the small size, because they set only widths and RAM
# depth, and the layout's RAM depth maps to macros the proofs cannot look into.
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
flow: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_xor_hash.v ovf_state_bank.v ovf_state_mem.v ovf_state_mem_formal.sv --top ovf_state_mem_formal -G CHECK_SLOTS=0 -G LANES=2 -G WBUF_DEPTH=4
bank: read_slang -DSYNTHESIS -I. ovf_sram_sp.v ovf_state_bank.v ovf_state_bank_formal.sv --top ovf_state_bank_formal -G BANKS=4 -G LANES=2 -G WBUF_DEPTH=4
slots: read_slang -DSYNTHESIS -I. ovf_xor_hash.v ovf_state_bank_stub.sv ovf_state_mem.v ovf_state_mem_formal.sv --top ovf_state_mem_formal -G CHECK_FLOW=0 -G LANES=2 -G WBUF_DEPTH=4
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
