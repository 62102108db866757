+incdir+rtl/include
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/ingest/ingest.f
-f rtl/norm/norm.f
-f rtl/rfi/rfi.f
-f rtl/decim/decim.f
-f rtl/engine/engine.f
-f rtl/state_mem/state_mem.f
-f rtl/detect/detect.f
-f rtl/output/output.f
rtl/top/ovf_top.v
