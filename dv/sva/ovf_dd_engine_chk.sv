// ----------------------------------------------------------------------------
// ovf_dd_engine_chk.sv: engine handshake, FIFO and order assertions
// ----------------------------------------------------------------------------
module ovf_dd_engine_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dec_job_valid,
    input logic                        dec_job_ready,
    input logic [                 2:0] dec_job_slot,
    input logic [                 2:0] dec_job_res,
    input logic [          N_BEAM-1:0] dec_job_beams,
    input logic [                 3:0] dec_job_epoch,
    input logic                        eng_slot_free,
    input logic                        eng_tr_valid,
    input logic                        eng_tr_ready,
    input logic                        eng_tr_mark,
    input logic [  $clog2(N_BEAM)-1:0] eng_tr_beam,
    input logic [    $clog2(N_DM)-1:0] eng_tr_trial,
    input logic [4+$clog2(N_CHAN)-1:0] eng_tr_value,
    input logic [                23:0] eng_tr_rnd,
    input logic [                 3:0] eng_tr_epoch,
    input logic                        eng_tr_warm,
    input logic [                 3:0] eng_sm_rd_valid,
    input logic [4*$clog2(N_BEAM)-1:0] eng_sm_rd_beam,
    input logic                        sm_rd_stall,
    input logic [                 3:0] sm_rd_data_valid,
    input logic [                 3:0] eng_sm_wr_valid,
    input logic [4*$clog2(N_BEAM)-1:0] eng_sm_wr_beam,
    input logic [                 3:0] sm_wr_ready,
    input logic [          N_BEAM-1:0] eng_sm_sleep,
    input logic [                 2:0] eng_lanes_issued,
    input logic                        wb_row_any_wr,
    input logic                        rw_in_ready,
    input logic                        en_idle,
    input logic                        sq_act_bank,
    input logic                        win_wr_valid,
    input logic [                 2:0] win_wr_sel,
    input logic                        win_wr_bank
);

  `include "ovf_params.vh"

  localparam integer LANES = ENGINE_LANES;
  localparam integer TR_DEPTH = N_BEAM * N_DM;
  localparam integer LF_DEPTH = 2 * N_BEAM * N_DM;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // descriptor held until taken (decimator side)
  a_job_hold :
  assert property (dec_job_valid && !dec_job_ready |=> dec_job_valid && $stable(
      {dec_job_slot, dec_job_res, dec_job_beams, dec_job_epoch}
  ));

  // trial beat held until taken
  a_trial_hold :
  assert property (eng_tr_valid && !eng_tr_ready |=> eng_tr_valid && $stable(
      {eng_tr_mark, eng_tr_beam, eng_tr_trial, eng_tr_value, eng_tr_rnd, eng_tr_epoch, eng_tr_warm}
  ));

  // ring writes held until accepted
  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_lane
      a_write_hold :
      assert property (eng_sm_wr_valid[lane_g] && !sm_wr_ready[lane_g] |=> eng_sm_wr_valid[lane_g]);

      // no access to a sleeping beam
      a_read_awake :
      assert property (eng_sm_rd_valid[lane_g] |->
                       !eng_sm_sleep[eng_sm_rd_beam[lane_g*BEAM_W+:BEAM_W]]);
      a_write_awake :
      assert property (eng_sm_wr_valid[lane_g] |->
                       !eng_sm_sleep[eng_sm_wr_beam[lane_g*BEAM_W+:BEAM_W]]);
    end
  endgenerate

  // read data comes back exactly STATE_READ_DELAY cycles after acceptance
  a_read_return :
  assert property (##STATE_READ_DELAY sm_rd_data_valid == $past(
      eng_sm_rd_valid & {LANES{!sm_rd_stall}}, STATE_READ_DELAY
  ));

  a_lanes :
  assert property (eng_lanes_issued <= LANES);

  // ==========================================================================
  // FIFO bounds
  // ==========================================================================
  a_row_room :
  assert property (wb_row_any_wr |-> rw_in_ready);

  a_trial_no_drop :
  assert property (ovf_dd_engine.u_trial_out.to_drop == 0);

  a_trial_side :
  assert property (ovf_dd_engine.u_trial_out.to_load |-> ovf_dd_engine.u_trial_out.sd_out_valid);

  a_trial_credit :
  assert property (ovf_dd_engine.u_issue.iq_tr_credit <= TR_DEPTH);

  a_row_credit :
  assert property (ovf_dd_engine.u_issue.iq_row_credit <= 16);

  a_level_bound :
  assert property (ovf_dd_engine.u_level_fifo.total <= LF_DEPTH + 16);

  a_queue_bound :
  assert property (ovf_dd_engine.u_issue.iq_occ <= 16);

  // scoreboard counts stay far from wrapping
  generate
    for (genvar beam_g = 0; beam_g < N_BEAM; beam_g = beam_g + 1) begin : g_sb
      a_scoreboard :
      assert property (ovf_dd_engine.u_issue.iq_sb[beam_g] < 8'd192);
    end
  endgenerate

  // a pop never takes more than the prefetch holds
  a_pop_avail :
  assert property (ovf_dd_engine.u_issue.lf_pop <= ovf_dd_engine.u_level_fifo.avail);

  // ==========================================================================
  // Slots
  // ==========================================================================
  int slots_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_held <= 0;
    end else begin
      slots_held <= slots_held + ((dec_job_valid && dec_job_ready && (dec_job_beams != 0)) ? 1 : 0)
          - (eng_slot_free ? 1 : 0);
    end
  end

  a_slot_order :
  assert property (eng_slot_free |-> slots_held > 0);
  a_slot_bound :
  assert property (slots_held <= JOB_SLOTS);

  // ==========================================================================
  // Trial order
  // ==========================================================================
  // For a well-formed plan every beam of a job gives trials 0 to N_DM - 1 in
  // ascending order, beams ascend, and the marker closes the job.
  logic              ord_valid;
  logic              ord_mark;
  logic [BEAM_W-1:0] ord_beam;
  logic [  DM_W-1:0] ord_trial;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid <= 1'b0;
      ord_mark  <= 1'b1;
      ord_beam  <= '0;
      ord_trial <= '0;
    end else if (eng_tr_valid && eng_tr_ready) begin
      ord_valid <= 1'b1;
      ord_mark  <= eng_tr_mark;
      ord_beam  <= eng_tr_beam;
      ord_trial <= eng_tr_trial;
    end
  end

  a_order_start :
  assert property (eng_tr_valid && !eng_tr_mark && (ord_mark || ord_trial == N_DM - 1) |->
                   eng_tr_trial == 0);
  a_order_next :
  assert property (eng_tr_valid && !eng_tr_mark && !ord_mark && ord_trial != N_DM - 1 |->
                   eng_tr_trial == ord_trial + 1'b1 && eng_tr_beam == ord_beam);
  a_order_beam :
  assert property (eng_tr_valid && !eng_tr_mark && !ord_mark && ord_trial == N_DM - 1 |->
                   eng_tr_beam > ord_beam);
  a_order_mark :
  assert property (eng_tr_valid && eng_tr_mark && !ord_mark |-> ord_trial == N_DM - 1);

  // ==========================================================================
  // Plan window
  // ==========================================================================
  // The control unit locks the active copy while jobs of its epoch run.
  a_window_inactive :
  assert property (win_wr_valid && (win_wr_sel == 3'd0 || win_wr_sel == 3'd4) &&
                   (win_wr_bank == sq_act_bank) |-> en_idle);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_full_issue :
  cover property (eng_lanes_issued == LANES);
  c_stall :
  cover property (sm_rd_stall && eng_sm_rd_valid != 0);
  c_write_wait :
  cover property (eng_sm_wr_valid != 0 && sm_wr_ready != 4'hF);
  c_trial_wait :
  cover property (eng_tr_valid && !eng_tr_ready);

endmodule

bind ovf_dd_engine ovf_dd_engine_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_ovf_dd_engine_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .dec_job_valid   (dec_job_valid),
    .dec_job_ready   (dec_job_ready),
    .dec_job_slot    (dec_job_slot),
    .dec_job_res     (dec_job_res),
    .dec_job_beams   (dec_job_beams),
    .dec_job_epoch   (dec_job_epoch),
    .eng_slot_free   (eng_slot_free),
    .eng_tr_valid    (eng_tr_valid),
    .eng_tr_ready    (eng_tr_ready),
    .eng_tr_mark     (eng_tr_mark),
    .eng_tr_beam     (eng_tr_beam),
    .eng_tr_trial    (eng_tr_trial),
    .eng_tr_value    (eng_tr_value),
    .eng_tr_rnd      (eng_tr_rnd),
    .eng_tr_epoch    (eng_tr_epoch),
    .eng_tr_warm     (eng_tr_warm),
    .eng_sm_rd_valid (eng_sm_rd_valid),
    .eng_sm_rd_beam  (eng_sm_rd_beam),
    .sm_rd_stall     (sm_rd_stall),
    .sm_rd_data_valid(sm_rd_data_valid),
    .eng_sm_wr_valid (eng_sm_wr_valid),
    .eng_sm_wr_beam  (eng_sm_wr_beam),
    .sm_wr_ready     (sm_wr_ready),
    .eng_sm_sleep    (eng_sm_sleep),
    .eng_lanes_issued(eng_lanes_issued),
    .wb_row_any_wr   (wb_row_any_wr),
    .rw_in_ready     (rw_in_ready),
    .en_idle         (en_idle),
    .sq_act_bank     (sq_act_bank),
    .win_wr_valid    (win_wr_valid),
    .win_wr_sel      (win_wr_sel),
    .win_wr_bank     (win_wr_bank)
);
