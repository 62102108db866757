+incdir+rtl/include
-f rtl/common/common.f
rtl/decim/ovf_decimator.v
