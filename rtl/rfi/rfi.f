+incdir+rtl/include
-f rtl/common/common.f
rtl/rfi/ovf_rfi_sk.v
rtl/rfi/ovf_rfi_spec.v
rtl/rfi/ovf_rfi_front.v
rtl/rfi/ovf_rfi.v
