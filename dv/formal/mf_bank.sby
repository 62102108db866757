# ----------------------------------------------------------------------------
# mf_bank.sby: matched-filter table bank select proof
# ----------------------------------------------------------------------------
# The bank select of the seed and factor tables (tab_bank) changes only
# while no seed read is in stages 2 to 4 and no factor read is in stages 6
# to 8. Every input of ovf_mf is free and reset may come in any cycle after
# the first.
# small: layout size of ovf_mf (2 beams, 32 channels, 32 trials). The unit
#        needs more than 24 trials. Unbounded, abc pdr.
# test:  test size (4 beams, 64 channels, 128 trials). Unbounded, abc pdr.
# reach: a bank change after a seed read and a factor read, at the layout
#        size, is reached within 40 cycles, so neither the reset nor the
#        cuts leave the property without a case to check.
#
# Two cuts replace logic by values that are free in every cycle. A free
# value can take any value that the cut logic can produce, so the cuts only
# add behaviours and a pass holds for the unit as written.
# - ovf_mf_ram, ovf_mf_box, ovf_mf_stats and ovf_mf_snr are black boxes with
#   free outputs. They carry history, statistics and S/N data, which no
#   handshake, valid bit or bank select reads.
# - The seeded flags and ages of the streams are free. They are clocked by
#   the gated beam clocks, which a one-clock model would clock on every
#   cycle, and they only decide whether a trial reads a table.
# SYNTHESIS is undefined so that the table RAMs are flop arrays and the clock
# gate is its latch model. The script fails if a latch is left after the
# cuts, because a flop on a gated clock would then be in the model.
# Paths are relative to the repository root, where sby is started.

[tasks]
small
test
reach

[options]
small: mode prove
test: mode prove
reach: mode cover
reach: depth 40
multiclock off

[engines]
small: abc pdr
test: abc pdr
reach: smtbmc yices

[script]
small: read_slang -U SYNTHESIS -I. ovf_sram_sp.v ovf_clock_gate.v ovf_fifo.v ovf_rsqrt.v ovf_mf_mult.v ovf_mf_box.v ovf_mf_stats.v ovf_mf_snr.v ovf_mf_ram.v ovf_mf_tables.v ovf_mf.v ovf_mf_bank_formal.sv --top ovf_mf_bank_formal --blackboxed-module ovf_mf_ram --blackboxed-module ovf_mf_box --blackboxed-module ovf_mf_stats --blackboxed-module ovf_mf_snr
reach: read_slang -U SYNTHESIS -I. ovf_sram_sp.v ovf_clock_gate.v ovf_fifo.v ovf_rsqrt.v ovf_mf_mult.v ovf_mf_box.v ovf_mf_stats.v ovf_mf_snr.v ovf_mf_ram.v ovf_mf_tables.v ovf_mf.v ovf_mf_bank_formal.sv --top ovf_mf_bank_formal --blackboxed-module ovf_mf_ram --blackboxed-module ovf_mf_box --blackboxed-module ovf_mf_stats --blackboxed-module ovf_mf_snr
test: read_slang -U SYNTHESIS -I. ovf_sram_sp.v ovf_clock_gate.v ovf_fifo.v ovf_rsqrt.v ovf_mf_mult.v ovf_mf_box.v ovf_mf_stats.v ovf_mf_snr.v ovf_mf_ram.v ovf_mf_tables.v ovf_mf.v ovf_mf_bank_formal.sv --top ovf_mf_bank_formal --blackboxed-module ovf_mf_ram --blackboxed-module ovf_mf_box --blackboxed-module ovf_mf_stats --blackboxed-module ovf_mf_snr -G N_BEAM=4 -G N_CHAN=64 -G N_DM=128 -G STREAM_WORDS=6144
hierarchy -top ovf_mf_bank_formal
cutpoint -blackbox
prep -flatten -top ovf_mf_bank_formal
cutpoint w:u_dut.g_stream*.mf_seeded w:u_dut.g_stream*.mf_age
memory_map
opt -full
select -assert-none t:$dlatch
async2sync

[files]
rtl/include/ovf_params.vh
rtl/include/ovf_regs.vh
rtl/common/ovf_sram_sp.v
rtl/common/ovf_clock_gate.v
rtl/common/ovf_fifo.v
rtl/common/ovf_rsqrt_table.vh
rtl/common/ovf_rsqrt.v
rtl/detect/ovf_mf_mult.v
rtl/detect/ovf_mf_box.v
rtl/detect/ovf_mf_stats.v
rtl/detect/ovf_mf_snr.v
rtl/detect/ovf_mf_ram.v
rtl/detect/ovf_mf_tables.v
rtl/detect/ovf_mf.v
dv/formal/ovf_mf_bank_formal.sv
