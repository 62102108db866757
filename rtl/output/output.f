+incdir+rtl/include
-f rtl/common/common.f
rtl/output/ovf_trigger.v
rtl/output/ovf_dma.v
