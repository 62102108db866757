# ----------------------------------------------------------------------------
# dd_issue.sby: engine level and ring hazard proof
# ----------------------------------------------------------------------------
# ovf_dd_issue with 2 beams: a level's first operation issues only after
# every earlier write of its beam was released, a LAG-0 read never passes
# an open ring write of its base, and operations leave the queue in order.
# Bounded, 8 cycles from reset, smtbmc bitwuzla. Paths are relative to the
# repository root, where sby is started.
[options]
mode bmc
depth 8
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. ovf_dd_issue.v ovf_dd_issue_formal.sv --top ovf_dd_issue_formal
prep -top ovf_dd_issue_formal
async2sync
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/ovf_params.vh
rtl/engine/ovf_dd_issue.v
dv/formal/ovf_dd_issue_formal.sv
