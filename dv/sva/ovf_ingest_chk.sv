// ----------------------------------------------------------------------------
// ovf_ingest_chk.sv: ingest handshake and stream order assertions
// ----------------------------------------------------------------------------
module ovf_ingest_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    sk_valid,
    sk_ready,
    sk_data,
    sk_last,
    sk_spare_valid,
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
    ing_evt_stall,
    em_out_held,
    rnd_valid,
    hdr_take,
    closes_ahead,
    closes_resync,
    closes_full,
    idle_due,
    idle_go,
    idle_owed,
    idle_closed,
    rq_push,
    rq_in_ready,
    wq_push,
    wq_in_ready,
    rs_wr_en,
    rs_rd_grant,
    buf_busy,
    buf_release,
    buf_release_id
);

  `include "ovf_params.vh"

  localparam [CHAN_W-1:0] CHAN_LAST = {CHAN_W{1'b1}};
  localparam integer OWED_W = $clog2(IDLE_FILL_MAX + 1);
  localparam [31:0] FIRST_DUE = IDLE_ROUNDS * ROUND_CYCLES;
  localparam [31:0] LAST_DUE = (IDLE_ROUNDS + IDLE_FILL_MAX - 1) * ROUND_CYCLES;

  input clk;
  input rst_n;
  input s_axis_tvalid;
  input s_axis_tready;
  input s_axis_tlast;
  input sk_valid;
  input sk_ready;
  input [63:0] sk_data;
  input sk_last;
  input sk_spare_valid;
  input ing_valid;
  input ing_ready;
  input ing_mark;
  input ing_cfg;
  input [BEAM_W-1:0] ing_beam;
  input [CHAN_W-1:0] ing_chan;
  input ing_gap;
  input ing_blank;
  input [EPOCH_W-1:0] ing_epoch;
  input [SAMPLE_W-1:0] ing_x;
  input ing_rt_valid;
  input ing_rt_ready;
  input [TIME_W-1:0] ing_rt_time;
  input ing_evt_stall;
  input em_out_held;
  input rnd_valid;
  input hdr_take;
  input closes_ahead;
  input closes_resync;
  input closes_full;
  input idle_due;
  input idle_go;
  input [OWED_W-1:0] idle_owed;
  input idle_closed;
  input rq_push;
  input rq_in_ready;
  input wq_push;
  input wq_in_ready;
  input rs_wr_en;
  input rs_rd_grant;
  input [1:0] buf_busy;
  input buf_release;
  input buf_release_id;

  wire beat = ing_valid & ing_ready;

  // ==========================================================================
  // Previous accepted beat
  // ==========================================================================
  reg prev_seen;
  reg prev_sample;
  reg [BEAM_W-1:0] prev_beam;
  reg [CHAN_W-1:0] prev_chan;
  reg prev_gap;
  reg prev_blank;
  reg [EPOCH_W-1:0] prev_epoch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_seen   <= 1'b0;
      prev_sample <= 1'b0;
      prev_beam   <= {BEAM_W{1'b0}};
      prev_chan   <= {CHAN_W{1'b0}};
      prev_gap    <= 1'b0;
      prev_blank  <= 1'b0;
      prev_epoch  <= {EPOCH_W{1'b0}};
    end else if (beat) begin
      prev_seen   <= 1'b1;
      prev_sample <= ~ing_mark;
      prev_beam   <= ing_beam;
      prev_chan   <= ing_chan;
      prev_gap    <= ing_gap;
      prev_blank  <= ing_blank;
      prev_epoch  <= ing_epoch;
    end
  end

  wire mid_spectrum = prev_seen & prev_sample & (prev_chan != CHAN_LAST);

  // ==========================================================================
  // Reset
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
  assert property (@(posedge clk) reset_seen && !rst_n |-> !s_axis_tready);

  a_no_valid_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !ing_valid && !ing_rt_valid);

  // ==========================================================================
  // Input stage
  // ==========================================================================
  a_spare_full_not_ready :
  assert property (@(posedge clk) disable iff (!armed) sk_spare_valid |-> !s_axis_tready);

  a_ready_while_spare_free :
  assert property (@(posedge clk) disable iff (!armed)
      !sk_spare_valid && $past(rst_n) |-> s_axis_tready);

  a_stage_held :
  assert property (@(posedge clk) disable iff (!armed)
      sk_valid && !sk_ready |=> sk_valid && $stable({sk_data, sk_last}));

  c_spare_used :
  cover property (@(posedge clk) disable iff (!armed) sk_spare_valid);

  // ==========================================================================
  // Sample bus
  // ==========================================================================
  a_beat_held :
  assert property (@(posedge clk) disable iff (!armed)
      ing_valid && !ing_ready |=> ing_valid && $stable(
      {ing_mark, ing_cfg, ing_beam, ing_chan, ing_gap, ing_blank, ing_epoch, ing_x}
  ));

  a_spectrum_whole :
  assert property (@(posedge clk) disable iff (!armed)
      beat && mid_spectrum |-> !ing_mark && ing_beam == prev_beam && ing_chan == prev_chan + 1'b1
      && ing_gap == prev_gap && ing_blank == prev_blank && ing_epoch == prev_epoch);

  a_spectrum_starts_at_zero :
  assert property (@(posedge clk) disable iff (!armed)
      beat && !ing_mark && !mid_spectrum |-> ing_chan == {CHAN_W{1'b0}});

  a_beams_ascend :
  assert property (@(posedge clk) disable iff (!armed)
      beat && !ing_mark && !mid_spectrum && prev_seen && prev_sample |-> ing_beam > prev_beam);

  a_round_epoch :
  assert property (@(posedge clk) disable iff (!armed)
      beat && ing_mark && !ing_cfg && prev_seen && prev_sample |-> ing_epoch == prev_epoch);

  a_gap_sample_zero :
  assert property (@(posedge clk) disable iff (!armed) ing_valid && ing_gap |-> ing_x == 8'd0);

  // ==========================================================================
  // Round time push
  // ==========================================================================
  a_rt_with_marker :
  assert property (@(posedge clk) disable iff (!armed)
      ing_rt_valid == (beat && ing_mark && !ing_cfg));

  a_rt_room :
  assert property (@(posedge clk) disable iff (!armed) ing_rt_valid |-> ing_rt_ready);

  a_rt_ready_kept :
  assert property (@(posedge clk) disable iff (!armed)
      ing_valid && ing_mark && !ing_cfg |-> ing_rt_ready);

  // ==========================================================================
  // Internal queues and buffers
  // ==========================================================================
  a_round_queue_room :
  assert property (@(posedge clk) disable iff (!armed) rq_push |-> rq_in_ready);

  a_word_queue_room :
  assert property (@(posedge clk) disable iff (!armed) wq_push |-> wq_in_ready);

  a_one_ram_access :
  assert property (@(posedge clk) disable iff (!armed) !(rs_wr_en && rs_rd_grant));

  a_release_busy :
  assert property (@(posedge clk) disable iff (!armed) buf_release |-> buf_busy[buf_release_id]);

  // ==========================================================================
  // Stall event
  // ==========================================================================
  a_stall_reason :
  assert property (@(posedge clk) disable iff (!armed) ing_evt_stall |-> $past(
      s_axis_tvalid && !s_axis_tready
  ));

  a_stall_behind_held_output :
  assert property (@(posedge clk) disable iff (!armed) ing_evt_stall |-> $past(em_out_held));

  c_stall :
  cover property (@(posedge clk) disable iff (!armed) ing_evt_stall);

  c_gap_spectrum :
  cover property (@(posedge clk) disable iff (!armed) beat && ing_gap && !ing_mark);

  // ==========================================================================
  // Idle close
  // ==========================================================================
  // Port view of the idle stretch, counted from the port's own signals
  logic port_in_packet;
  logic [31:0] port_idle_run;
  logic port_due_q;

  wire port_idle = !s_axis_tvalid && !port_in_packet;
  wire [31:0] port_run_next = port_idle_run + 1'b1;
  wire port_due = port_idle && port_run_next >= FIRST_DUE && port_run_next <= LAST_DUE &&
      (port_run_next - FIRST_DUE) % ROUND_CYCLES == 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_in_packet <= 1'b0;
      port_idle_run  <= 32'd0;
      port_due_q     <= 1'b0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) port_in_packet <= !s_axis_tlast;
      if (!port_idle) port_idle_run <= 32'd0;
      else if (port_idle_run != 32'hFFFF_FFFF) port_idle_run <= port_run_next;
      port_due_q <= port_due;
    end
  end

  // The input stage delays the parser's view of the port by one cycle.
  a_idle_due_at_count :
  assert property (@(posedge clk) disable iff (!armed) idle_due == (port_due_q && rnd_valid));

  a_idle_owed_bound :
  assert property (@(posedge clk) disable iff (!armed) idle_owed <= IDLE_FILL_MAX);

  a_idle_close_needs_round :
  assert property (@(posedge clk) disable iff (!armed) idle_go |-> rnd_valid);

  a_one_close :
  assert property (@(posedge clk) disable iff (!armed)
      $onehot0({closes_ahead, closes_resync, closes_full, idle_go}));

  a_header_behind_close :
  assert property (@(posedge clk) disable iff (!armed) hdr_take |-> idle_owed == '0);

  c_idle_close :
  cover property (@(posedge clk) disable iff (!armed) idle_go);

  c_idle_close_waits :
  cover property (@(posedge clk) disable iff (!armed) idle_owed != '0 && !idle_go);

  c_idle_resync :
  cover property (@(posedge clk) disable iff (!armed) idle_closed && closes_resync);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_tready_stall :
  cover property (@(posedge clk) disable iff (!armed) s_axis_tvalid && !s_axis_tready);

endmodule

bind ovf_ingest ovf_ingest_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_ingest_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tlast  (s_axis_tlast),
    .sk_valid      (sk_valid),
    .sk_ready      (sk_ready),
    .sk_data       (sk_data),
    .sk_last       (sk_last),
    .sk_spare_valid(u_skid.sk_spare_valid),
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
    .ing_evt_stall (ing_evt_stall),
    .em_out_held   (em_out_held),
    .rnd_valid     (u_parse.rnd_valid),
    .hdr_take      (u_parse.hdr_take),
    .closes_ahead  (u_parse.closes_ahead),
    .closes_resync (u_parse.closes_resync),
    .closes_full   (u_parse.closes_full),
    .idle_due      (u_parse.idle_due),
    .idle_go       (u_parse.idle_go),
    .idle_owed     (u_parse.idle_owed),
    .idle_closed   (u_parse.idle_closed),
    .rq_push       (rq_push),
    .rq_in_ready   (rq_in_ready),
    .wq_push       (u_emit.rd_inflight),
    .wq_in_ready   (u_emit.wq_in_ready),
    .rs_wr_en      (rs_wr_en),
    .rs_rd_grant   (rs_rd_grant),
    .buf_busy      (u_parse.buf_busy),
    .buf_release   (buf_release),
    .buf_release_id(buf_release_id)
);
