+incdir+rtl/include
-f rtl/common/common.f
rtl/decim/ovf_decim_round.v
rtl/decim/ovf_decim_sums.v
rtl/decim/ovf_decim_jobs.v
rtl/decim/ovf_decimator.v
