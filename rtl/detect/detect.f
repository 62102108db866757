+incdir+rtl/include
-f rtl/common/common.f
rtl/detect/ovf_mf_mult.v
rtl/detect/ovf_mf_box.v
rtl/detect/ovf_mf_stats.v
rtl/detect/ovf_mf_snr.v
rtl/detect/ovf_mf_ram.v
rtl/detect/ovf_mf_tables.v
rtl/detect/ovf_mf.v
rtl/detect/ovf_peak.v
rtl/detect/ovf_oldest.v
rtl/detect/ovf_cluster_slots.v
rtl/detect/ovf_cluster_order.v
rtl/detect/ovf_cluster_view.v
rtl/detect/ovf_cluster_scan.v
rtl/detect/ovf_cluster_merge.v
rtl/detect/ovf_cluster_emit.v
rtl/detect/ovf_cluster.v
