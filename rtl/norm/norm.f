+incdir+rtl/include
+incdir+rtl/norm
-f rtl/common/common.f
rtl/norm/ovf_norm_score.v
rtl/norm/ovf_norm_update.v
rtl/norm/ovf_norm_stats.v
rtl/norm/ovf_norm_requant.v
