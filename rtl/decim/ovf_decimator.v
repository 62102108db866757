// ----------------------------------------------------------------------------
// ovf_decimator.v: resolution sums, engine jobs and time table
// ----------------------------------------------------------------------------
module ovf_decimator #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    test_en,
    nrq_valid,
    nrq_ready,
    nrq_mark,
    nrq_cfg,
    nrq_beam,
    nrq_chan,
    nrq_gap,
    nrq_blank,
    nrq_epoch,
    nrq_q,
    rtq_valid,
    rtq_ready,
    rtq_time,
    cfg_res_en,
    dec_jb_valid,
    dec_jb_slot,
    dec_jb_beam,
    dec_jb_word,
    dec_jb_data,
    dec_job_valid,
    dec_job_ready,
    dec_job_slot,
    dec_job_res,
    dec_job_rnd,
    dec_job_tag,
    dec_job_epoch,
    dec_job_beams,
    dec_job_blank,
    dec_job_gap,
    dec_job_cfg,
    eng_slot_free,
    clu_tag_retire,
    clu_time_tag,
    dec_time
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input test_en;
  input nrq_valid;
  output nrq_ready;
  input nrq_mark;
  input nrq_cfg;
  input [BEAM_W-1:0] nrq_beam;
  input [CHAN_W-1:0] nrq_chan;
  input nrq_gap;
  input nrq_blank;
  input [EPOCH_W-1:0] nrq_epoch;
  input [Q_W-1:0] nrq_q;
  input rtq_valid;
  output rtq_ready;
  input [TIME_W-1:0] rtq_time;
  // Only the resolution enables are read from the pending register.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_res_en;
  /* verilator lint_on UNUSEDSIGNAL */
  output dec_jb_valid;
  output [SLOT_W-1:0] dec_jb_slot;
  output [BEAM_W-1:0] dec_jb_beam;
  output [CHAN_W-5:0] dec_jb_word;
  output [63:0] dec_jb_data;
  output dec_job_valid;
  input dec_job_ready;
  output [SLOT_W-1:0] dec_job_slot;
  output [RES_W-1:0] dec_job_res;
  output [RND_W-1:0] dec_job_rnd;
  output [TAG_W-1:0] dec_job_tag;
  output [EPOCH_W-1:0] dec_job_epoch;
  output [N_BEAM-1:0] dec_job_beams;
  output [N_BEAM-1:0] dec_job_blank;
  output [N_BEAM-1:0] dec_job_gap;
  output dec_job_cfg;
  input eng_slot_free;
  input clu_tag_retire;
  input [TAG_W-1:0] clu_time_tag;
  output [TIME_W-1:0] dec_time;

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer FLAGS_W = N_RES * N_BEAM;
  localparam integer SLOTS_W = N_RES * SLOT_W;
  localparam integer IN_W = 4 + BEAM_W + CHAN_W + EPOCH_W + Q_W;

  // ==========================================================================
  // Input skid buffers
  // ==========================================================================
  // Both readies come from the skid buffers' own flops, so the credit and
  // epoch checks behind them stay off the paths into the requantizer and
  // the round time queue.
  wire dec_live_q;

  ovf_live_flag u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (dec_live_q)
  );

  wire               in_skid_ready;
  wire               in_valid;
  wire               in_ready;
  wire               in_mark;
  wire               in_cfg;
  wire [ BEAM_W-1:0] in_beam;
  wire [ CHAN_W-1:0] in_chan;
  wire               in_gap;
  wire               in_blank;
  wire [EPOCH_W-1:0] in_epoch;
  wire [    Q_W-1:0] in_q;
  // The skid buffers' counts are left to the FIFO checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        1:0] in_skid_count;
  wire [        1:0] rt_skid_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign nrq_ready = dec_live_q & in_skid_ready;

  ovf_fifo #(
      .WIDTH(IN_W),
      .DEPTH(2)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nrq_valid & dec_live_q),
      .in_ready (in_skid_ready),
      .in_data  ({nrq_mark, nrq_cfg, nrq_gap, nrq_blank, nrq_beam, nrq_chan, nrq_epoch, nrq_q}),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data ({in_mark, in_cfg, in_gap, in_blank, in_beam, in_chan, in_epoch, in_q}),
      .count    (in_skid_count)
  );

  wire              rt_skid_ready;
  wire              rt_valid;
  wire              rt_ready;
  wire [TIME_W-1:0] rt_time;

  assign rtq_ready = dec_live_q & rt_skid_ready;

  ovf_fifo #(
      .WIDTH(TIME_W),
      .DEPTH(2)
  ) u_rt_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rtq_valid & dec_live_q),
      .in_ready (rt_skid_ready),
      .in_data  (rtq_time),
      .out_valid(rt_valid),
      .out_ready(rt_ready),
      .out_data (rt_time),
      .count    (rt_skid_count)
  );

  // ==========================================================================
  // Round state, credits and slots
  // ==========================================================================
  wire               rec_busy;
  wire [  N_RES-1:0] res_en_act;
  wire               beat_take;
  wire               beat_sample;
  wire               beat_mark;
  wire [ BEAM_W-1:0] beat_beam;
  wire [ CHAN_W-1:0] beat_chan;
  wire [    Q_W-1:0] beat_q;
  wire [  N_RES-1:0] beat_fresh;
  wire [  N_RES-1:0] beat_wmask;
  wire [SLOTS_W-1:0] beat_slots;
  wire               mark_take;
  wire               mark_round;
  wire [  N_RES-1:0] mark_jobs;
  wire [  RND_W-1:0] mark_rnd;
  wire [EPOCH_W-1:0] mark_epoch;
  wire [ N_BEAM-1:0] mark_beams;
  wire [FLAGS_W-1:0] mark_gap;
  wire [FLAGS_W-1:0] mark_blank;
  wire [SLOTS_W-1:0] mark_slots;
  wire [ TIME_W-1:0] mark_time;

  ovf_decim_round #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_round (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_mark       (in_mark),
      .in_cfg        (in_cfg),
      .in_beam       (in_beam),
      .in_chan       (in_chan),
      .in_gap        (in_gap),
      .in_blank      (in_blank),
      .in_epoch      (in_epoch),
      .in_q          (in_q),
      .rt_valid      (rt_valid),
      .rt_ready      (rt_ready),
      .rt_time       (rt_time),
      .cfg_res_en    (cfg_res_en[N_RES-1:0]),
      .eng_slot_free (eng_slot_free),
      .clu_tag_retire(clu_tag_retire),
      .rec_busy      (rec_busy),
      .res_en_act    (res_en_act),
      .beat_take     (beat_take),
      .beat_sample   (beat_sample),
      .beat_mark     (beat_mark),
      .beat_beam     (beat_beam),
      .beat_chan     (beat_chan),
      .beat_q        (beat_q),
      .beat_fresh    (beat_fresh),
      .beat_wmask    (beat_wmask),
      .beat_slots    (beat_slots),
      .mark_take     (mark_take),
      .mark_round    (mark_round),
      .mark_jobs     (mark_jobs),
      .mark_rnd      (mark_rnd),
      .mark_epoch    (mark_epoch),
      .mark_beams    (mark_beams),
      .mark_gap      (mark_gap),
      .mark_blank    (mark_blank),
      .mark_slots    (mark_slots),
      .mark_time     (mark_time)
  );

  // ==========================================================================
  // Running sums and job-buffer words
  // ==========================================================================
  wire valid_d3;
  wire mark_d3;
  wire hold_busy;

  ovf_decim_sums #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_sums (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (test_en),
      .res_en_act  (res_en_act),
      .beat_take   (beat_take),
      .beat_sample (beat_sample),
      .beat_mark   (beat_mark),
      .beat_beam   (beat_beam),
      .beat_chan   (beat_chan),
      .beat_q      (beat_q),
      .beat_fresh  (beat_fresh),
      .beat_wmask  (beat_wmask),
      .beat_slots  (beat_slots),
      .valid_d3    (valid_d3),
      .mark_d3     (mark_d3),
      .hold_busy   (hold_busy),
      .dec_jb_valid(dec_jb_valid),
      .dec_jb_slot (dec_jb_slot),
      .dec_jb_beam (dec_jb_beam),
      .dec_jb_word (dec_jb_word),
      .dec_jb_data (dec_jb_data)
  );

  // ==========================================================================
  // Job issue and time table
  // ==========================================================================
  ovf_decim_jobs #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_jobs (
      .clk          (clk),
      .rst_n        (rst_n),
      .mark_take    (mark_take),
      .mark_round   (mark_round),
      .mark_jobs    (mark_jobs),
      .mark_rnd     (mark_rnd),
      .mark_epoch   (mark_epoch),
      .mark_beams   (mark_beams),
      .mark_gap     (mark_gap),
      .mark_blank   (mark_blank),
      .mark_slots   (mark_slots),
      .mark_time    (mark_time),
      .valid_d3     (valid_d3),
      .mark_d3      (mark_d3),
      .hold_busy    (hold_busy),
      .rec_busy     (rec_busy),
      .dec_job_valid(dec_job_valid),
      .dec_job_ready(dec_job_ready),
      .dec_job_slot (dec_job_slot),
      .dec_job_res  (dec_job_res),
      .dec_job_rnd  (dec_job_rnd),
      .dec_job_tag  (dec_job_tag),
      .dec_job_epoch(dec_job_epoch),
      .dec_job_beams(dec_job_beams),
      .dec_job_blank(dec_job_blank),
      .dec_job_gap  (dec_job_gap),
      .dec_job_cfg  (dec_job_cfg),
      .clu_time_tag (clu_time_tag),
      .dec_time     (dec_time)
  );

endmodule
