+incdir+rtl/include
-f rtl/common/common.f
rtl/engine/ovf_dd_bank_fifo.v
rtl/engine/ovf_dd_plan.v
rtl/engine/ovf_dd_jobbuf.v
rtl/engine/ovf_dd_stream_state.v
rtl/engine/ovf_dd_seq.v
rtl/engine/ovf_dd_issue.v
rtl/engine/ovf_dd_lane.v
rtl/engine/ovf_dd_trial_out.v
rtl/engine/ovf_dd_engine.v
