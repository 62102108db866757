+incdir+rtl/include
+incdir+rtl/common
rtl/common/ovf_sram_sp.v
rtl/common/ovf_sram_macro.v
rtl/common/ovf_clock_gate.v
rtl/common/ovf_reset_sync.v
rtl/common/ovf_live_flag.v
rtl/common/ovf_fifo.v
rtl/common/ovf_ram_fifo.v
rtl/common/ovf_rsqrt.v
