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

  // Armed from the first reset
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .armed     (armed)
  );

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!armed);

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

  // Head row held until every lane is written. The head is sampled through
  // registers, because Verilator cannot sample an upward reference.
  localparam integer ROW_W = LANES * (1 + BEAM_W + SM_ADDR_W + STATE_W);

  logic             head_held;
  logic [ROW_W-1:0] head_row;

  always_ff @(posedge clk) begin
    head_held <= ovf_dd_engine.rw_out_valid && !ovf_dd_engine.rw_pop;
    head_row  <= ovf_dd_engine.rw_out;
  end

  a_row_head_hold :
  assert property (head_held |-> ovf_dd_engine.rw_out_valid && ovf_dd_engine.rw_out == head_row);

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
      assert property (ovf_dd_engine.u_issue.iq_sb[beam_g] +
                       ovf_dd_engine.u_issue.iq_sb_new[beam_g] < 9'd192);
    end
  endgenerate

  // a pop never takes more than the prefetch holds
  a_pop_avail :
  assert property (ovf_dd_engine.u_issue.lf_pop <= ovf_dd_engine.u_level_fifo.avail);

  // ==========================================================================
  // Head window
  // ==========================================================================
  // The registered issue fields of every occupied window slot equal those of
  // the queue entry at that position.
  localparam integer QE_MARK = 62;
  localparam integer QE_FIRST = QE_MARK + 1;
  localparam integer QE_REL = QE_MARK + 2;
  localparam integer QE_BEAM = QE_MARK + 3;
  localparam integer QE_SLOT = QE_BEAM + BEAM_W + RES_W;
  localparam integer QE_SAME = QE_SLOT + SLOT_W + STEP_W;
  localparam integer KEY_W = SLOT_W + BEAM_W + CHAN_W - 4;
  localparam integer HW_MOVE = 5;
  localparam integer HW_SAME = 8;
  localparam integer HW_KEY = 9 + BEAM_W;
  localparam integer RING_W = $clog2(STREAM_WORDS);
  localparam integer HW_W = HW_KEY + KEY_W + 1 + 2 * RING_W;

  function automatic logic [HW_W-1:0] window_fields(logic [QE_SAME:0] entry);
    logic       mark;
    logic       add;
    logic [1:0] dst;
    mark = entry[QE_MARK];
    add  = entry[PE_KIND] == PE_KIND_ADD;
    dst  = entry[PE_DST_LSB+:2];
    return {
      entry[PE_WR_BASE_LSB+:RING_W],
      entry[PE_RD_BASE_LSB+:RING_W],
      !mark && add && entry[PE_LAG_LSB+:PLAN_LAG_W] == '0,
      entry[QE_SLOT+:SLOT_W],
      entry[QE_BEAM+:BEAM_W],
      entry[PE_RD_BASE_LSB+4+:CHAN_W-4],
      entry[QE_BEAM+:BEAM_W],
      entry[QE_SAME],
      entry[QE_REL],
      entry[QE_FIRST],
      !mark && !add,
      mark || dst == PE_DST_TRIAL,
      !mark && dst == PE_DST_RING,
      !mark && (dst == PE_DST_FIFO || dst == PE_DST_RING),
      !mark && add && entry[PE_POP],
      mark
    };
  endfunction

  wire [4:0] win_rp = ovf_dd_engine.u_issue.iq_rp;
  wire [4:0] win_occ = ovf_dd_engine.u_issue.iq_occ;

  generate
    for (genvar win_g = 0; win_g < LANES; win_g = win_g + 1) begin : g_window
      wire [3:0] win_index = win_rp[3:0] + 4'(win_g);
      a_head_window :
      assert property (win_g < win_occ |-> ovf_dd_engine.u_issue.iq_win[win_g] == window_fields(
          ovf_dd_engine.u_issue.iq_mem[win_index][QE_SAME:0]
      ));
    end
  endgenerate

  // A move's same-word flag matches its key against the nearest move ahead
  // of it in the window.
  logic [LANES-1:0] win_same_bad;

  always_comb begin
    logic [HW_W-1:0] fields;
    logic [KEY_W-1:0] ahead_key;
    logic ahead_move;
    win_same_bad = '0;
    ahead_key = '0;
    ahead_move = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      fields = ovf_dd_engine.u_issue.iq_win[lane];
      if (lane < int'(win_occ) && fields[HW_MOVE] && ahead_move &&
          fields[HW_SAME] != (fields[HW_KEY+:KEY_W] == ahead_key)) begin
        win_same_bad[lane] = 1'b1;
      end
      if (fields[HW_MOVE]) begin
        ahead_move = 1'b1;
        ahead_key  = fields[HW_KEY+:KEY_W];
      end
    end
  end

  a_move_word :
  assert property (win_same_bad == '0);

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
  // Level FIFO order
  // ==========================================================================
  // Accepted pushes, taken in lane order, must reach the head window in the
  // same order, and a push is dropped only at capacity.
  localparam integer LF_FILL_BOUND = 6;

  logic [STATE_W-1:0] lf_model                                              [$];
  logic [        2:0] lf_push_n;
  logic [        2:0] lf_push_acc;
  logic [        3:0] lf_starve;
  wire  [  LANES-1:0] lf_push_valid = ovf_dd_engine.u_level_fifo.push_valid;
  wire  [        2:0] lf_push_drop = ovf_dd_engine.u_level_fifo.push_drop;
  wire  [        2:0] lf_pop_count = ovf_dd_engine.u_level_fifo.pop_count;
  wire  [        4:0] lf_avail = ovf_dd_engine.u_level_fifo.avail;
  wire  [        4:0] lf_pf_span = ovf_dd_engine.u_level_fifo.bf_pf_wp -
      ovf_dd_engine.u_level_fifo.bf_pf_rp;
  wire                lf_flush = ovf_dd_engine.u_level_fifo.flush;
  int                 lf_total;

  assign lf_total = int'(ovf_dd_engine.u_level_fifo.total);

  always_comb begin
    lf_push_n = 3'd0;
    for (int lane = 0; lane < LANES; lane++) begin
      lf_push_n = lf_push_n + 3'(lf_push_valid[lane]);
    end
    lf_push_acc = lf_push_n - lf_push_drop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_model.delete();
      lf_starve <= 4'd0;
    end else if (lf_flush) begin
      lf_model.delete();
      lf_starve <= 4'd0;
    end else begin
      for (int pop = 0; pop < int'(lf_pop_count); pop++) begin
        if (lf_model.size() != 0) void'(lf_model.pop_front());
      end
      for (int lane = 0, taken = 0; lane < LANES; lane++) begin
        if (lf_push_valid[lane] && taken < int'(lf_push_acc)) begin
          lf_model.push_back(ovf_dd_engine.u_level_fifo.push_data[lane*STATE_W+:STATE_W]);
          taken++;
        end
      end
      lf_starve <= (lf_total != 0 && lf_avail == 0) ? lf_starve + 4'd1 : 4'd0;
    end
  end

  a_level_count :
  assert property (lf_total == lf_model.size());

  a_level_pop_held :
  assert property (int'(lf_pop_count) <= int'(lf_avail));

  a_level_drop_full :
  assert property (lf_push_drop != 0 |-> lf_total + int'(lf_push_acc) >= LF_DEPTH);

  a_level_fill :
  assert property (lf_starve < LF_FILL_BOUND);

  a_level_avail :
  assert property (lf_avail == lf_pf_span);

  generate
    for (genvar head_g = 0; head_g < LANES; head_g = head_g + 1) begin : g_level_head
      a_level_head :
      assert property (head_g < int'(lf_avail) && head_g < lf_model.size() |->
                       ovf_dd_engine.u_level_fifo.head_data[head_g*STATE_W+:STATE_W] ==
                       lf_model[head_g]);
    end
  endgenerate

  // ==========================================================================
  // Level hazard scoreboard
  // ==========================================================================
  // Queued operations are mirrored with their first flag and beam, and seen
  // at stage 1 in the cycle after issue. A level's first operation must find
  // every earlier write of its beam accepted.
  logic                                sb_first_q                                   [     $];
  logic [                  BEAM_W-1:0] sb_beam_q                                    [     $];
  int                                  sb_open                                      [N_BEAM];
  logic                                sb_prev_adv;
  logic [                   LANES-1:0] sb_seen;
  logic [                   LANES-1:0] sb_writer;
  logic [                   LANES-1:0] sb_hazard;
  logic [                   LANES-1:0] sb_order_bad;
  int                                  sb_seen_n;
  wire  [                   LANES-1:0] sb_s1_valid = ovf_dd_engine.u_issue.s1_valid;
  wire  [                   LANES-1:0] sb_s1_mark = ovf_dd_engine.u_issue.s1_mark;
  wire  [                LANES*62-1:0] sb_s1_plan = ovf_dd_engine.u_issue.s1_plan;
  wire  [            LANES*BEAM_W-1:0] sb_s1_beam = ovf_dd_engine.u_issue.s1_beam;
  wire  [N_BEAM*$clog2(2*LANES+1)-1:0] sb_dec = ovf_dd_engine.u_issue.sb_dec;

  localparam integer SB_DEC_W = $clog2(2 * LANES + 1);

  always_comb begin
    sb_seen_n    = 0;
    sb_hazard    = '0;
    sb_order_bad = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [1:0] dst;
      dst = sb_s1_plan[lane*62+PE_DST_LSB+:2];
      sb_seen[lane] = sb_prev_adv && sb_s1_valid[lane];
      sb_writer[lane] = sb_seen[lane] && !sb_s1_mark[lane] &&
          (dst == PE_DST_FIFO || dst == PE_DST_RING);
      if (sb_seen[lane]) sb_seen_n++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (sb_seen[lane]) begin
        if (lane >= sb_first_q.size() ||
            sb_beam_q[lane] != sb_s1_beam[lane*BEAM_W+:BEAM_W] ||
            (lane != 0 && !sb_seen[lane-1])) begin
          sb_order_bad[lane] = 1'b1;
        end else if (sb_first_q[lane]) begin
          if (sb_open[sb_s1_beam[lane*BEAM_W+:BEAM_W]] != 0) sb_hazard[lane] = 1'b1;
          for (int earlier = 0; earlier < lane; earlier++) begin
            if (sb_writer[earlier] &&
                sb_s1_beam[earlier*BEAM_W+:BEAM_W] == sb_s1_beam[lane*BEAM_W+:BEAM_W]) begin
              sb_hazard[lane] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_first_q.delete();
      sb_beam_q.delete();
      sb_prev_adv <= 1'b0;
      for (int beam = 0; beam < N_BEAM; beam++) sb_open[beam] <= 0;
    end else begin
      sb_prev_adv <= !sm_rd_stall;
      for (int pop = 0; pop < sb_seen_n; pop++) begin
        if (sb_first_q.size() != 0) begin
          void'(sb_first_q.pop_front());
          void'(sb_beam_q.pop_front());
        end
      end
      if (ovf_dd_engine.u_issue.grp_valid) begin
        for (int slot = 0; slot < int'(ovf_dd_engine.u_issue.grp_cnt); slot++) begin
          sb_first_q.push_back(ovf_dd_engine.u_issue.grp_first && slot == 0);
          sb_beam_q.push_back(ovf_dd_engine.u_issue.grp_beam);
        end
      end
      for (int beam = 0; beam < N_BEAM; beam++) begin
        int opened;
        opened = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (sb_writer[lane] && int'(sb_s1_beam[lane*BEAM_W+:BEAM_W]) == beam) opened++;
        end
        sb_open[beam] <= sb_open[beam] + opened - int'(sb_dec[beam*SB_DEC_W+:SB_DEC_W]);
      end
    end
  end

  a_level_hazard :
  assert property (sb_hazard == '0);

  a_issue_order :
  assert property (sb_order_bad == '0);

  generate
    for (genvar beam_g = 0; beam_g < N_BEAM; beam_g = beam_g + 1) begin : g_sb_release
      a_release_issued :
      assert property (int'(sb_dec[beam_g*SB_DEC_W+:SB_DEC_W]) <= sb_open[beam_g]);
    end
  endgenerate

  // ==========================================================================
  // Ring read after write
  // ==========================================================================
  // Each beam keeps the ring bases written since its scoreboard was last
  // empty. A LAG-0 read seen at stage 1 must not name one of them while a
  // write of its beam is open, nor the ring of a write in a lane before it.
  generate
    for (genvar beam_g = 0; beam_g < N_BEAM; beam_g = beam_g + 1) begin : g_ring
      logic [RING_W-1:0] ring_bases  [$];
      logic [ LANES-1:0] ring_writer;
      logic [ LANES-1:0] ring_hazard;
      int                ring_seen_n;

      always_comb begin
        ring_seen_n = 0;
        ring_hazard = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          logic [61:0] op;
          op = sb_s1_plan[lane*62+:62];
          ring_writer[lane] = sb_writer[lane] && op[PE_DST_LSB+:2] == PE_DST_RING &&
              int'(sb_s1_beam[lane*BEAM_W+:BEAM_W]) == beam_g;
          if (sb_writer[lane] && int'(sb_s1_beam[lane*BEAM_W+:BEAM_W]) == beam_g) ring_seen_n++;
          if (sb_seen[lane] && !sb_s1_mark[lane] && op[PE_KIND] == PE_KIND_ADD &&
              op[PE_LAG_LSB+:PLAN_LAG_W] == '0 && int'(sb_s1_beam[lane*BEAM_W+:BEAM_W]) == beam_g) begin
            if (sb_open[beam_g] != 0) begin
              foreach (ring_bases[index]) begin
                if (ring_bases[index] == op[PE_RD_BASE_LSB+:RING_W]) ring_hazard[lane] = 1'b1;
              end
            end
            for (int earlier = 0; earlier < lane; earlier++) begin
              if (ring_writer[earlier] && sb_s1_plan[earlier*62+PE_WR_BASE_LSB+:RING_W] ==
                  op[PE_RD_BASE_LSB+:RING_W]) begin
                ring_hazard[lane] = 1'b1;
              end
            end
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_bases.delete();
        end else begin
          if (sb_open[beam_g] == 0 && ring_seen_n == 0) ring_bases.delete();
          for (int lane = 0; lane < LANES; lane++) begin
            if (ring_writer[lane]) begin
              ring_bases.push_back(sb_s1_plan[lane*62+PE_WR_BASE_LSB+:RING_W]);
            end
          end
        end
      end

      a_ring_hazard :
      assert property (ring_hazard == '0);
    end
  endgenerate

  // ==========================================================================
  // State-memory read after write
  // ==========================================================================
  // Ring writes leave stage 4 in plan order and stay pending until the state
  // memory accepts them. A read accepted at the port must find no pending
  // write of its word from an operation before it. A write accepted in the
  // same cycle still counts, because that read returns the old word.
  localparam integer WORD_KEY_W = BEAM_W + SM_ADDR_W;

  logic [WORD_KEY_W-1:0] word_pending [    $];
  logic [     LANES-1:0] word_rd;
  logic [     LANES-1:0] word_wr;
  logic [     LANES-1:0] word_done;
  logic [WORD_KEY_W-1:0] word_rd_key  [LANES];
  logic [WORD_KEY_W-1:0] word_wr_key  [LANES];
  logic [WORD_KEY_W-1:0] word_done_key[LANES];
  logic [     LANES-1:0] word_stale;

  generate
    for (genvar word_g = 0; word_g < LANES; word_g = word_g + 1) begin : g_word
      assign word_rd[word_g] = eng_sm_rd_valid[word_g] && !sm_rd_stall;
      assign word_rd_key[word_g] = {
        eng_sm_rd_beam[word_g*BEAM_W+:BEAM_W],
        ovf_dd_engine.eng_sm_rd_addr[word_g*SM_ADDR_W+:SM_ADDR_W]
      };
      assign word_wr[word_g] = !sm_rd_stall && ovf_dd_engine.g_lane[word_g].u_lane.ln_valid_s4 &&
          ovf_dd_engine.g_lane[word_g].u_lane.ln_wr_ok_s4;
      assign word_wr_key[word_g] = {
        ovf_dd_engine.g_lane[word_g].u_lane.ln_beam_s4,
        ovf_dd_engine.g_lane[word_g].u_lane.ln_wr_addr_s4
      };
      assign word_done[word_g] = eng_sm_wr_valid[word_g] && sm_wr_ready[word_g];
      assign word_done_key[word_g] = {
        eng_sm_wr_beam[word_g*BEAM_W+:BEAM_W],
        ovf_dd_engine.eng_sm_wr_addr[word_g*SM_ADDR_W+:SM_ADDR_W]
      };
    end
  endgenerate

  always_comb begin
    word_stale = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (word_rd[lane]) begin
        foreach (word_pending[index]) begin
          if (word_pending[index] == word_rd_key[lane]) word_stale[lane] = 1'b1;
        end
        for (int earlier = 0; earlier < lane; earlier++) begin
          if (word_wr[earlier] && word_wr_key[earlier] == word_rd_key[lane])
            word_stale[lane] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_pending.delete();
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (word_done[lane]) begin
          for (int index = 0; index < word_pending.size(); index++) begin
            if (word_pending[index] == word_done_key[lane]) begin
              word_pending.delete(index);
              break;
            end
          end
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (word_wr[lane]) word_pending.push_back(word_wr_key[lane]);
      end
    end
  end

  a_read_after_write :
  assert property (word_stale == '0);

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
