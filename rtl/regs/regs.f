+incdir+rtl/include
-f rtl/common/common.f
rtl/regs/ovf_regs.v
