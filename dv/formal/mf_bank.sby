# ----------------------------------------------------------------------------
# mf_bank.sby: matched-filter table bank select proof
# ----------------------------------------------------------------------------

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
# A cut value is free in every cycle, so the cuts only add behaviours and a pass
# holds for the unit as written.
cutpoint -blackbox
prep -flatten -top ovf_mf_bank_formal
cutpoint w:u_dut.g_stream*.mf_seeded w:u_dut.g_stream*.mf_age
memory_map
opt -full
# Without SYNTHESIS the clock gate is a latch. One left after the cuts means that a
# flop on a gated beam clock is still in the one-clock model.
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
