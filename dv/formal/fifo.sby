# ----------------------------------------------------------------------------
# fifo.sby: ovf_fifo order and flag proofs
# ----------------------------------------------------------------------------
# Every accepted word leaves once, in order, with its data, and the count and
# flags match a reference count, at depths 1, 2, 4 and 5 with 4-bit words.
# Unbounded, abc pdr. Paths are relative to the repository root.

[tasks]
depth1
depth2
depth4
depth5

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
depth1: read_slang -DSYNTHESIS ovf_fifo.v ovf_fifo_formal.sv --top ovf_fifo_formal -G DEPTH=1
depth2: read_slang -DSYNTHESIS ovf_fifo.v ovf_fifo_formal.sv --top ovf_fifo_formal -G DEPTH=2
depth4: read_slang -DSYNTHESIS ovf_fifo.v ovf_fifo_formal.sv --top ovf_fifo_formal -G DEPTH=4
depth5: read_slang -DSYNTHESIS ovf_fifo.v ovf_fifo_formal.sv --top ovf_fifo_formal -G DEPTH=5
prep -top ovf_fifo_formal
async2sync

[files]
rtl/common/ovf_fifo.v
dv/formal/ovf_fifo_formal.sv
