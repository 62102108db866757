+incdir+rtl/include
-f rtl/common/common.f
rtl/state_mem/ovf_xor_hash.v
rtl/state_mem/ovf_state_bank.v
rtl/state_mem/ovf_state_mem.v
