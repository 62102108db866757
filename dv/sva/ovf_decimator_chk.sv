// ----------------------------------------------------------------------------
// ovf_decimator_chk.sv: decimator handshake, credit and staging assertions
// ----------------------------------------------------------------------------
module ovf_decimator_chk #(
    parameter integer N_RES      = 5,
    parameter integer JOB_SLOTS  = 8,
    parameter integer JOB_TAGS   = 32,
    parameter integer SLOT_CNT_W = 4,
    parameter integer TAG_CNT_W  = 6,
    parameter integer IN_W       = 1,
    parameter integer JOB_W      = 1
) (
    clk,
    rst_n,
    nrq_valid,
    nrq_ready,
    nrq_mark,
    nrq_cfg,
    nrq_payload,
    rtq_valid,
    rtq_ready,
    in_valid,
    in_ready,
    in_mark,
    in_cfg,
    rt_valid,
    rt_ready,
    dec_job_valid,
    dec_job_ready,
    dec_job_payload,
    eng_slot_free,
    clu_tag_retire,
    free_slots,
    free_tags,
    stage_done,
    hold_valid,
    hold_pick,
    rec_busy,
    ram_rd,
    ram_wr,
    hold_wr_valid,
    job_push,
    job_in_ready
);

  input clk;
  input rst_n;
  input nrq_valid;
  input nrq_ready;
  input nrq_mark;
  input nrq_cfg;
  input [IN_W-1:0] nrq_payload;
  input rtq_valid;
  input rtq_ready;
  input in_valid;
  input in_ready;
  input in_mark;
  input in_cfg;
  input rt_valid;
  input rt_ready;
  input dec_job_valid;
  input dec_job_ready;
  input [JOB_W-1:0] dec_job_payload;
  input eng_slot_free;
  input clu_tag_retire;
  input [SLOT_CNT_W-1:0] free_slots;
  input [TAG_CNT_W-1:0] free_tags;
  input [N_RES-1:0] stage_done;
  input [N_RES-1:0] hold_valid;
  input [N_RES-1:0] hold_pick;
  input rec_busy;
  input [1:0] ram_rd;
  input [1:0] ram_wr;
  input [1:0] hold_wr_valid;
  input job_push;
  input job_in_ready;

  wire in_take = in_valid & in_ready;

  // ==========================================================================
  // Reset and handshakes
  // ==========================================================================
  // Armed from the first reset
  logic reset_seen;
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !nrq_ready && !rtq_ready);

  a_no_job_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !dec_job_valid);

  a_nrq_held :
  assert property (@(posedge clk) disable iff (!armed)
      nrq_valid && !nrq_ready |=> nrq_valid && $stable(
      nrq_payload
  ));

  a_job_held :
  assert property (@(posedge clk) disable iff (!armed)
      dec_job_valid && !dec_job_ready |=> dec_job_valid && $stable(
      dec_job_payload
  ));

  // Behind the skid buffers, the round time is taken exactly with a round
  // marker.
  a_time_with_round_marker :
  assert property (@(posedge clk) disable iff (!armed)
      rt_ready |-> rt_valid && in_take && in_mark && !in_cfg);

  a_round_marker_takes_time :
  assert property (@(posedge clk) disable iff (!armed)
      in_take && in_mark && !in_cfg |-> rt_ready);

  // no ready in the first cycle after reset
  a_no_ready_after_reset :
  assert property (@(posedge clk) disable iff (!armed)
      $rose(rst_n) |-> !nrq_ready && !rtq_ready);

  // ==========================================================================
  // Credits
  // ==========================================================================
  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!armed) free_slots <= JOB_SLOTS);

  a_tags_bounded :
  assert property (@(posedge clk) disable iff (!armed) free_tags <= JOB_TAGS);

  a_slot_free_owed :
  assert property (@(posedge clk) disable iff (!armed) eng_slot_free |-> free_slots < JOB_SLOTS);

  a_tag_retire_owed :
  assert property (@(posedge clk) disable iff (!armed) clu_tag_retire |-> free_tags < JOB_TAGS);

  a_job_push_accepted :
  assert property (@(posedge clk) disable iff (!armed) job_push |-> job_in_ready);

  // ==========================================================================
  // Job-buffer staging and RAM banks
  // ==========================================================================
  // A finished word never overwrites one still waiting for the write port.
  a_hold_not_overwritten :
  assert property (@(posedge clk) disable iff (!armed) (stage_done & hold_valid & ~hold_pick) == '0);

  a_one_pick :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(hold_pick));

  a_bank_hold_alone :
  assert property (@(posedge clk) disable iff (!armed) (hold_wr_valid & (ram_rd | ram_wr)) == 2'b00);

endmodule

bind ovf_decimator ovf_decimator_chk #(
    .N_RES     (N_RES),
    .JOB_SLOTS (JOB_SLOTS),
    .JOB_TAGS  (JOB_TAGS),
    .SLOT_CNT_W($clog2(JOB_SLOTS + 1)),
    .TAG_CNT_W ($clog2(JOB_TAGS + 1)),
    .IN_W      (4 + BEAM_W + CHAN_W + EPOCH_W + Q_W),
    .JOB_W     (SLOT_W + RES_W + RND_W + TAG_W + EPOCH_W + 3 * N_BEAM + 1)
) u_decimator_chk (
    .clk(clk),
    .rst_n(rst_n),
    .nrq_valid(nrq_valid),
    .nrq_ready(nrq_ready),
    .nrq_mark(nrq_mark),
    .nrq_cfg(nrq_cfg),
    .nrq_payload({nrq_mark, nrq_cfg, nrq_gap, nrq_blank, nrq_beam, nrq_chan, nrq_epoch, nrq_q}),
    .rtq_valid(rtq_valid),
    .rtq_ready(rtq_ready),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_mark(in_mark),
    .in_cfg(in_cfg),
    .rt_valid(rt_valid),
    .rt_ready(rt_ready),
    .dec_job_valid(dec_job_valid),
    .dec_job_ready(dec_job_ready),
    .dec_job_payload({
      dec_job_slot,
      dec_job_res,
      dec_job_rnd,
      dec_job_tag,
      dec_job_epoch,
      dec_job_beams,
      dec_job_blank,
      dec_job_gap,
      dec_job_cfg
    }),
    .eng_slot_free(eng_slot_free),
    .clu_tag_retire(clu_tag_retire),
    .free_slots(u_round.free_slots),
    .free_tags(u_round.free_tags),
    .stage_done({N_RES{u_sums.valid_d3 & u_sums.word_end_d3}} & u_sums.wmask_d3),
    .hold_valid(u_sums.hold_valid),
    .hold_pick(u_sums.hold_pick),
    .rec_busy(rec_busy),
    .ram_rd(u_sums.ram_rd),
    .ram_wr(u_sums.ram_wr),
    .hold_wr_valid(u_sums.hold_wr_valid),
    .job_push(u_jobs.issue_go),
    .job_in_ready(u_jobs.job_in_ready)
);
