// ----------------------------------------------------------------------------
// ovf_ingest.v: spectrum parsing and round assembly
// ----------------------------------------------------------------------------
module ovf_ingest #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    cfg_epoch,
    cfg_beam_en,
    cfg_spp,
    cfg_time_epoch,
    ing_valid,
    ing_ready,
    ing_mark,
    ing_cfg,
    ing_beam,
    ing_chan,
    ing_gap,
    ing_blank,
    ing_epoch,
    ing_x,
    ing_rt_valid,
    ing_rt_ready,
    ing_rt_time,
    ing_lost,
    ing_evt_spectra,
    ing_evt_round,
    ing_evt_gap_filled,
    ing_evt_late,
    ing_evt_resync,
    ing_evt_lost,
    ing_evt_bad_packet,
    ing_evt_disabled,
    ing_evt_stall
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer BEAT_W = CHAN_W - 3;
  localparam integer RS_ADDR_W = 1 + BEAM_W + BEAT_W;
  localparam integer RS_DEPTH = 1 << RS_ADDR_W;
  localparam integer ROUNDS_W = $clog2(GAP_FILL_MAX + 1);
  localparam integer RQ_DEPTH = 4;
  localparam integer RQ_COUNT_W = $clog2(RQ_DEPTH + 1);

  // round queue entry fields
  localparam integer RQ_SEQ_LSB = 0;
  localparam integer RQ_ROUNDS_LSB = RQ_SEQ_LSB + SEQ_W;
  localparam integer RQ_HAS_BUF = RQ_ROUNDS_LSB + ROUNDS_W;
  localparam integer RQ_BUF = RQ_HAS_BUF + 1;
  localparam integer RQ_DATA_LSB = RQ_BUF + 1;
  localparam integer RQ_RESYNC = RQ_DATA_LSB + N_BEAM;
  localparam integer RQ_EPOCH_LSB = RQ_RESYNC + 1;
  localparam integer RQ_W = RQ_EPOCH_LSB + EPOCH_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input [63:0] s_axis_tdata;
  input s_axis_tvalid;
  output s_axis_tready;
  input s_axis_tlast;
  input [EPOCH_W-1:0] cfg_epoch;
  input [31:0] cfg_beam_en;
  input [31:0] cfg_spp;
  input [TIME_W-1:0] cfg_time_epoch;
  output ing_valid;
  input ing_ready;
  output ing_mark;
  output ing_cfg;
  output [BEAM_W-1:0] ing_beam;
  output [CHAN_W-1:0] ing_chan;
  output ing_gap;
  output ing_blank;
  output [EPOCH_W-1:0] ing_epoch;
  output [SAMPLE_W-1:0] ing_x;
  output ing_rt_valid;
  input ing_rt_ready;
  output [TIME_W-1:0] ing_rt_time;
  output [N_BEAM-1:0] ing_lost;
  output ing_evt_spectra;
  output ing_evt_round;
  output ing_evt_gap_filled;
  output ing_evt_late;
  output ing_evt_resync;
  output ing_evt_lost;
  output ing_evt_bad_packet;
  output ing_evt_disabled;
  output ing_evt_stall;

  // ==========================================================================
  // Internal buses
  // ==========================================================================
  wire sk_valid;
  wire sk_ready;
  wire [63:0] sk_data;
  wire sk_last;
  wire sk_held;
  wire sk_idle;
  wire em_out_held;

  wire [N_BEAM-1:0] act_beam_en;
  wire buf_release;
  wire buf_release_id;

  wire rs_wr_en;
  wire [RS_ADDR_W-1:0] rs_wr_addr;
  wire [63:0] rs_wr_data;
  wire rs_rd_req;
  wire [RS_ADDR_W-1:0] rs_rd_addr;
  wire [63:0] rs_rd_data;

  wire rq_push;
  wire [SEQ_W-1:0] rq_in_seq;
  wire [ROUNDS_W-1:0] rq_in_rounds;
  wire rq_in_has_buf;
  wire rq_in_buf;
  wire [N_BEAM-1:0] rq_in_data;
  wire rq_in_resync;
  wire [EPOCH_W-1:0] rq_in_epoch;
  // The parser reserves queue room before a packet can close a round, so
  // in_ready is checked by the bound assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rq_valid;
  wire rq_ready;
  wire [RQ_W-1:0] rq_out;
  wire [RQ_COUNT_W-1:0] rq_count;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  ovf_ingest_skid #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_skid (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .sk_valid     (sk_valid),
      .sk_ready     (sk_ready),
      .sk_data      (sk_data),
      .sk_last      (sk_last),
      .sk_held      (sk_held),
      .sk_idle      (sk_idle)
  );

  // ==========================================================================
  // Parser and round state
  // ==========================================================================
  ovf_ingest_parse #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_parse (
      .clk           (clk),
      .rst_n         (rst_n),
      .sk_data       (sk_data),
      .sk_valid      (sk_valid),
      .sk_ready      (sk_ready),
      .sk_last       (sk_last),
      .sk_held       (sk_held),
      .sk_idle       (sk_idle),
      .cfg_epoch     (cfg_epoch),
      .act_beam_en   (act_beam_en),
      .rq_count      (rq_count),
      .buf_release   (buf_release),
      .buf_release_id(buf_release_id),
      .em_out_held   (em_out_held),
      .rs_wr_en      (rs_wr_en),
      .rs_wr_addr    (rs_wr_addr),
      .rs_wr_data    (rs_wr_data),
      .rq_push       (rq_push),
      .rq_seq        (rq_in_seq),
      .rq_rounds     (rq_in_rounds),
      .rq_has_buf    (rq_in_has_buf),
      .rq_buf        (rq_in_buf),
      .rq_data       (rq_in_data),
      .rq_resync     (rq_in_resync),
      .rq_epoch      (rq_in_epoch),
      .evt_spectra   (ing_evt_spectra),
      .evt_late      (ing_evt_late),
      .evt_resync    (ing_evt_resync),
      .evt_bad_packet(ing_evt_bad_packet),
      .evt_disabled  (ing_evt_disabled),
      .evt_stall     (ing_evt_stall)
  );

  // ==========================================================================
  // Round store
  // ==========================================================================
  // Writes of the parser win the single port, because the emitter prefetches
  // and can always wait a cycle.
  wire rs_rd_grant = rs_rd_req & ~rs_wr_en;

  ovf_sram_sp #(
      .WIDTH(64),
      .DEPTH(RS_DEPTH)
  ) u_round_store (
      .clk  (clk),
      .sleep(1'b0),
      .ce   (rs_wr_en | rs_rd_req),
      .we   (rs_wr_en),
      .addr (rs_wr_en ? rs_wr_addr : rs_rd_addr),
      .wdata(rs_wr_data),
      .rdata(rs_rd_data)
  );

  // ==========================================================================
  // Round queue
  // ==========================================================================
  ovf_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(RQ_DEPTH)
  ) u_round_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rq_push),
      .in_ready(rq_in_ready),
      .in_data({
        rq_in_epoch, rq_in_resync, rq_in_data, rq_in_buf, rq_in_has_buf, rq_in_rounds, rq_in_seq
      }),
      .out_valid(rq_valid),
      .out_ready(rq_ready),
      .out_data(rq_out),
      .count(rq_count)
  );

  // ==========================================================================
  // Emitter
  // ==========================================================================
  ovf_ingest_emit #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_emit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_epoch     (cfg_epoch),
      .cfg_beam_en   (cfg_beam_en),
      .cfg_spp       (cfg_spp),
      .cfg_time_epoch(cfg_time_epoch),
      .rq_valid      (rq_valid),
      .rq_ready      (rq_ready),
      .rq_seq        (rq_out[RQ_SEQ_LSB+:SEQ_W]),
      .rq_rounds     (rq_out[RQ_ROUNDS_LSB+:ROUNDS_W]),
      .rq_has_buf    (rq_out[RQ_HAS_BUF]),
      .rq_buf        (rq_out[RQ_BUF]),
      .rq_data       (rq_out[RQ_DATA_LSB+:N_BEAM]),
      .rq_resync     (rq_out[RQ_RESYNC]),
      .rq_epoch      (rq_out[RQ_EPOCH_LSB+:EPOCH_W]),
      .rs_rd_req     (rs_rd_req),
      .rs_rd_addr    (rs_rd_addr),
      .rs_rd_grant   (rs_rd_grant),
      .rs_rd_data    (rs_rd_data),
      .buf_release   (buf_release),
      .buf_release_id(buf_release_id),
      .act_beam_en   (act_beam_en),
      .ing_valid     (ing_valid),
      .ing_ready     (ing_ready),
      .ing_mark      (ing_mark),
      .ing_cfg       (ing_cfg),
      .ing_beam      (ing_beam),
      .ing_chan      (ing_chan),
      .ing_gap       (ing_gap),
      .ing_blank     (ing_blank),
      .ing_epoch     (ing_epoch),
      .ing_x         (ing_x),
      .ing_rt_valid  (ing_rt_valid),
      .ing_rt_ready  (ing_rt_ready),
      .ing_rt_time   (ing_rt_time),
      .ing_lost      (ing_lost),
      .em_out_held   (em_out_held),
      .evt_round     (ing_evt_round),
      .evt_gap_filled(ing_evt_gap_filled),
      .evt_lost      (ing_evt_lost)
  );

endmodule
