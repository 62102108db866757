// ----------------------------------------------------------------------------
// ovf_dd_issue_formal.sv: level and ring hazard proof
// ----------------------------------------------------------------------------
module ovf_dd_issue_formal #(
    parameter integer SB_LIMIT    = 64,
    parameter integer CHECK_ORDER = 1
) (
    clk,
    rst_n,
    sm_rd_stall,
    grp_valid,
    grp_marker,
    grp_lo,
    grp_cnt,
    grp_first,
    grp_release,
    grp_beam,
    grp_res,
    grp_slot,
    grp_step,
    fetch_data,
    lf_head,
    lf_avail,
    lf_total,
    tr_credit_ret,
    row_credit_ret,
    sb_dec,
    watch_base
);

  localparam integer N_BEAM = 2;
  localparam integer N_CHAN = 64;
  localparam integer N_DM = 8;
  localparam integer STREAM_WORDS = 64;

  `include "ovf_params.vh"

  localparam integer LANES = ENGINE_LANES;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer LCNT_W = LANE_W + 1;
  localparam integer QFREE_W = 5;
  localparam integer OP_W = 62;
  localparam integer LF_PF_W = 4;
  localparam integer LF_DEPTH = 2 * N_BEAM * N_DM;
  localparam integer LF_CNT_W = $clog2(LF_DEPTH + 16 + 1) + 1;
  localparam integer SB_DEC_W = $clog2(2 * LANES + 1);
  localparam integer OPEN_W = 8;
  localparam integer SHADOW_AW = 4;
  localparam integer SHADOW_DEPTH = 1 << SHADOW_AW;
  localparam integer RING_W = $clog2(STREAM_WORDS);

  input wire clk;
  input wire rst_n;
  input wire sm_rd_stall;
  input wire grp_valid;
  input wire grp_marker;
  input wire [LANE_W-1:0] grp_lo;
  input wire [LCNT_W-1:0] grp_cnt;
  input wire grp_first;
  input wire grp_release;
  input wire [BEAM_W-1:0] grp_beam;
  input wire [RES_W-1:0] grp_res;
  input wire [SLOT_W-1:0] grp_slot;
  input wire [STEP_W-1:0] grp_step;
  input wire [LANES*PLAN_ENTRY_W-1:0] fetch_data;
  input wire [LANES*STATE_W-1:0] lf_head;
  input wire [LF_PF_W:0] lf_avail;
  input wire [LF_CNT_W-1:0] lf_total;
  input wire tr_credit_ret;
  input wire [1:0] row_credit_ret;
  input wire [N_BEAM*SB_DEC_W-1:0] sb_dec;
  input wire [RING_W-1:0] watch_base;

  wire [     QFREE_W-1:0] q_free;
  wire                    q_empty;
  wire [      LCNT_W-1:0] lf_pop;
  wire [       LANES-1:0] s1_valid;
  wire [       LANES-1:0] s1_mark;
  wire [  LANES*OP_W-1:0] s1_plan;
  wire [LANES*BEAM_W-1:0] s1_beam;

  ovf_dd_issue #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .sm_rd_stall   (sm_rd_stall),
      .grp_valid     (grp_valid),
      .grp_marker    (grp_marker),
      .grp_lo        (grp_lo),
      .grp_cnt       (grp_cnt),
      .grp_first     (grp_first),
      .grp_release   (grp_release),
      .grp_beam      (grp_beam),
      .grp_res       (grp_res),
      .grp_slot      (grp_slot),
      .grp_step      (grp_step),
      .fetch_data    (fetch_data),
      .q_free        (q_free),
      .q_empty       (q_empty),
      .lf_head       (lf_head),
      .lf_avail      (lf_avail),
      .lf_total      (lf_total),
      .lf_pop        (lf_pop),
      .tr_credit_ret (tr_credit_ret),
      .row_credit_ret(row_credit_ret),
      .sb_dec        (sb_dec),
      .jb_rd_valid   (),
      .jb_rd_slot    (),
      .jb_rd_beam    (),
      .jb_rd_word    (),
      .s1_valid      (s1_valid),
      .s1_mark       (s1_mark),
      .s1_plan       (s1_plan),
      .s1_beam       (s1_beam),
      .s1_res        (),
      .s1_step       (),
      .s1_cur        (),
      .s1_err        (),
      .slot_free     (),
      .lanes_issued  ()
  );

  // ==========================================================================
  // Sequencer and write-back
  // ==========================================================================
  // The sequencer respects q_free. A write completes only after it was
  // issued, and the write-back holds at most SB_LIMIT writes of one beam.
  reg                  init = 1'b1;
  reg     [OPEN_W-1:0] open_writes [0:N_BEAM-1];
  integer              beam;

  reg     [RING_W-1:0] watch_held;

  always @(posedge clk) begin
    init       <= 1'b0;
    watch_held <= watch_base;
  end

  always @* begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (watch_base == watch_held);
    end
    if (grp_valid) begin
      assume (grp_cnt != {LCNT_W{1'b0}});
      assume (grp_cnt <= LANES);
      assume ({{(QFREE_W - LCNT_W) {1'b0}}, grp_cnt} <= q_free);
    end
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
      assume ({{(OPEN_W - SB_DEC_W) {1'b0}}, sb_dec[beam*SB_DEC_W+:SB_DEC_W]} <= open_writes[beam]);
      assume (open_writes[beam] <= SB_LIMIT);
    end
  end

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  // The first flag and beam of every queued operation, kept in queue order.
  // Issued operations are seen at stage 1 in the cycle after issue.
  reg                         shadow_first[0:SHADOW_DEPTH-1];
  reg     [       BEAM_W-1:0] shadow_beam [0:SHADOW_DEPTH-1];
  reg     [      SHADOW_AW:0] shadow_head;
  reg     [      SHADOW_AW:0] shadow_tail;
  reg                         prev_adv;
  reg     [        LANES-1:0] seen;
  reg     [        LANES-1:0] seen_writer;
  reg     [        LANES-1:0] seen_first;
  reg     [       LCNT_W-1:0] seen_n;
  reg     [        LANES-1:0] hazard;
  reg     [N_BEAM*OPEN_W-1:0] open_next;
  reg     [    SHADOW_AW-1:0] slot_index;
  reg     [              1:0] seen_dst;
  integer                     lane;
  integer                     lane_2;

  always @* begin
    seen_n = {LCNT_W{1'b0}};
    hazard = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      seen[lane] = prev_adv && s1_valid[lane];
      seen_dst = s1_plan[lane*OP_W+PE_DST_LSB+:2];
      seen_writer[lane] = seen[lane] && !s1_mark[lane] &&
          ((seen_dst == PE_DST_FIFO) || (seen_dst == PE_DST_RING));
      slot_index = shadow_head[SHADOW_AW-1:0] + lane[SHADOW_AW-1:0];
      seen_first[lane] = seen[lane] && shadow_first[slot_index];
      if (seen[lane]) begin
        seen_n = seen_n + 1'b1;
      end
    end

    // a first operation of a level with a write of its beam still open
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (seen_first[lane]) begin
        if (open_writes[s1_beam[lane*BEAM_W+:BEAM_W]] != {OPEN_W{1'b0}}) begin
          hazard[lane] = 1'b1;
        end
        for (lane_2 = 0; lane_2 < lane; lane_2 = lane_2 + 1) begin
          if (seen_writer[lane_2] &&
              (s1_beam[lane_2*BEAM_W+:BEAM_W] == s1_beam[lane*BEAM_W+:BEAM_W])) begin
            hazard[lane] = 1'b1;
          end
        end
      end
    end

    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
      open_next[beam*OPEN_W+:OPEN_W] = open_writes[beam] -
          {{(OPEN_W - SB_DEC_W) {1'b0}}, sb_dec[beam*SB_DEC_W+:SB_DEC_W]};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (seen_writer[lane] && (s1_beam[lane*BEAM_W+:BEAM_W] == beam[BEAM_W-1:0])) begin
          open_next[beam*OPEN_W+:OPEN_W] = open_next[beam*OPEN_W+:OPEN_W] + 1'b1;
        end
      end
    end
  end

  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < LANES; slot = slot + 1) begin
      if (grp_valid && (slot < grp_cnt)) begin
        shadow_first[shadow_tail[SHADOW_AW-1:0]+slot[SHADOW_AW-1:0]] <= grp_first && (slot == 0);
        shadow_beam[shadow_tail[SHADOW_AW-1:0]+slot[SHADOW_AW-1:0]]  <= grp_beam;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head <= {(SHADOW_AW + 1) {1'b0}};
      shadow_tail <= {(SHADOW_AW + 1) {1'b0}};
      prev_adv    <= 1'b0;
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        open_writes[beam] <= {OPEN_W{1'b0}};
      end
    end else begin
      prev_adv <= !sm_rd_stall;
      if (grp_valid) begin
        shadow_tail <= shadow_tail + {{(SHADOW_AW + 1 - LCNT_W) {1'b0}}, grp_cnt};
      end
      shadow_head <= shadow_head + {{(SHADOW_AW + 1 - LCNT_W) {1'b0}}, seen_n};
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        open_writes[beam] <= open_next[beam*OPEN_W+:OPEN_W];
      end
    end
  end

  // ==========================================================================
  // Head window reference
  // ==========================================================================
  localparam integer QE_MARK = OP_W;
  localparam integer QE_FIRST = OP_W + 1;
  localparam integer QE_REL = OP_W + 2;
  localparam integer QE_BEAM = OP_W + 3;
  localparam integer QE_SLOT = QE_BEAM + BEAM_W + RES_W;
  localparam integer QE_SAME = QE_SLOT + SLOT_W + STEP_W;
  localparam integer QE_W = QE_SAME + 1;
  localparam integer KEY_W = SLOT_W + BEAM_W + CHAN_W - 4;
  localparam integer HW_W = 9 + BEAM_W + KEY_W + 1 + 2 * RING_W;

  function [HW_W-1:0] window_fields;
    input [QE_W-1:0] entry;
    reg mark;
    reg add;
    reg [1:0] dst;
    begin
      mark = entry[QE_MARK];
      add = entry[PE_KIND] == PE_KIND_ADD;
      dst = entry[PE_DST_LSB+:2];
      window_fields = {
        entry[PE_WR_BASE_LSB+:RING_W],
        entry[PE_RD_BASE_LSB+:RING_W],
        !mark && add && (entry[PE_LAG_LSB+:PLAN_LAG_W] == {PLAN_LAG_W{1'b0}}),
        entry[QE_SLOT+:SLOT_W],
        entry[QE_BEAM+:BEAM_W],
        entry[PE_RD_BASE_LSB+4+:CHAN_W-4],
        entry[QE_BEAM+:BEAM_W],
        entry[QE_SAME],
        entry[QE_REL],
        entry[QE_FIRST],
        !mark && !add,
        mark || (dst == PE_DST_TRIAL),
        !mark && (dst == PE_DST_RING),
        !mark && ((dst == PE_DST_FIFO) || (dst == PE_DST_RING)),
        !mark && add && entry[PE_POP],
        mark
      };
    end
  endfunction

  // ==========================================================================
  // Properties
  // ==========================================================================
  reg     [    SHADOW_AW-1:0] check_index;
  integer                     lane_3;
  wire    [      SHADOW_AW:0] occupancy = shadow_tail - shadow_head;
  reg     [N_BEAM*LCNT_W-1:0] seen_count;
  integer                     lane_4;
  integer                     beam_4;

  always @* begin
    seen_count = {(N_BEAM * LCNT_W) {1'b0}};
    for (beam_4 = 0; beam_4 < N_BEAM; beam_4 = beam_4 + 1) begin
      for (lane_4 = 0; lane_4 < LANES; lane_4 = lane_4 + 1) begin
        if (seen_writer[lane_4] && (s1_beam[lane_4*BEAM_W+:BEAM_W] == beam_4[BEAM_W-1:0])) begin
          seen_count[beam_4*LCNT_W+:LCNT_W] = seen_count[beam_4*LCNT_W+:LCNT_W] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Ring writes of the watched base
  // ==========================================================================
  // watch_base is a free constant. A beam's flag records a ring write of it
  // seen since the beam's writes were last all released.
  reg     [N_BEAM-1:0] watched;
  reg     [N_BEAM-1:0] watched_next;
  reg     [ LANES-1:0] watch_writer;
  reg     [ LANES-1:0] ring_hazard;
  reg     [      61:0] watch_op;
  integer              lane_5;
  integer              beam_5;
  integer              lane_6;

  always @* begin
    ring_hazard = {LANES{1'b0}};
    for (lane_5 = 0; lane_5 < LANES; lane_5 = lane_5 + 1) begin
      watch_op = s1_plan[lane_5*OP_W+:OP_W];
      watch_writer[lane_5] = seen_writer[lane_5] && (watch_op[PE_DST_LSB+:2] == PE_DST_RING) &&
          (watch_op[PE_WR_BASE_LSB+:RING_W] == watch_base);
    end
    for (lane_5 = 0; lane_5 < LANES; lane_5 = lane_5 + 1) begin
      watch_op = s1_plan[lane_5*OP_W+:OP_W];
      if (seen[lane_5] && !s1_mark[lane_5] && (watch_op[PE_KIND] == PE_KIND_ADD) &&
          (watch_op[PE_LAG_LSB+:PLAN_LAG_W] == {PLAN_LAG_W{1'b0}}) &&
          (watch_op[PE_RD_BASE_LSB+:RING_W] == watch_base)) begin
        if ((open_writes[s1_beam[lane_5*BEAM_W+:BEAM_W]] != {OPEN_W{1'b0}}) &&
            watched[s1_beam[lane_5*BEAM_W+:BEAM_W]]) begin
          ring_hazard[lane_5] = 1'b1;
        end
        for (lane_6 = 0; lane_6 < lane_5; lane_6 = lane_6 + 1) begin
          if (watch_writer[lane_6] &&
              (s1_beam[lane_6*BEAM_W+:BEAM_W] == s1_beam[lane_5*BEAM_W+:BEAM_W])) begin
            ring_hazard[lane_5] = 1'b1;
          end
        end
      end
    end
    for (beam_5 = 0; beam_5 < N_BEAM; beam_5 = beam_5 + 1) begin
      watched_next[beam_5] = watched[beam_5] && ((open_writes[beam_5] != {OPEN_W{1'b0}}) ||
          (seen_count[beam_5*LCNT_W+:LCNT_W] != {LCNT_W{1'b0}}));
      for (lane_5 = 0; lane_5 < LANES; lane_5 = lane_5 + 1) begin
        if (watch_writer[lane_5] && (s1_beam[lane_5*BEAM_W+:BEAM_W] == beam_5[BEAM_W-1:0])) begin
          watched_next[beam_5] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched <= {N_BEAM{1'b0}};
    end else begin
      watched <= watched_next;
    end
  end

  always @* begin
    if (!init && rst_n) begin
      // a level's first operation reads only after every earlier write of
      // its beam was accepted
      assert (hazard == {LANES{1'b0}});

      // a LAG-0 read never passes an open write of its ring
      assert (ring_hazard == {LANES{1'b0}});

      // issued operations leave the queue in order, lanes from zero up
      for (lane_3 = 0; lane_3 < LANES; lane_3 = lane_3 + 1) begin
        check_index = shadow_head[SHADOW_AW-1:0] + lane_3[SHADOW_AW-1:0];
        if ((CHECK_ORDER != 0) && seen[lane_3]) begin
          assert (s1_beam[lane_3*BEAM_W+:BEAM_W] == shadow_beam[check_index]);
        end
      end
      for (lane_3 = 1; lane_3 < LANES; lane_3 = lane_3 + 1) begin
        if (seen[lane_3]) begin
          assert (seen[lane_3-1]);
        end
      end
      assert (occupancy <= SHADOW_DEPTH);

      // helper invariants: the queue and scoreboard match the reference
      assert (u_issue.iq_wp == shadow_tail);
      assert (u_issue.iq_rp == shadow_head + {{(SHADOW_AW + 1 - LCNT_W) {1'b0}}, seen_n});
      for (lane_3 = 0; lane_3 < SHADOW_DEPTH; lane_3 = lane_3 + 1) begin
        check_index = shadow_head[SHADOW_AW-1:0] + lane_3[SHADOW_AW-1:0];
        if (lane_3 < occupancy) begin
          assert (u_issue.iq_mem[check_index][u_issue.QE_FIRST] == shadow_first[check_index]);
          assert (u_issue.iq_mem[check_index][u_issue.QE_BEAM+:BEAM_W] == shadow_beam[check_index]);
        end
      end
      for (lane_3 = 0; lane_3 < N_BEAM; lane_3 = lane_3 + 1) begin
        assert (u_issue.iq_sb[lane_3] == open_writes[lane_3]);
        assert (u_issue.iq_sb_new[lane_3] == seen_count[lane_3*LCNT_W+:LCNT_W]);
      end

      // the head window holds the fields of the entries at the pointer
      for (lane_3 = 0; lane_3 < LANES; lane_3 = lane_3 + 1) begin
        check_index = u_issue.iq_rp[SHADOW_AW-1:0] + lane_3[SHADOW_AW-1:0];
        if (lane_3 < u_issue.iq_occ) begin
          assert (u_issue.iq_win[lane_3] == window_fields(u_issue.iq_mem[check_index]));
        end
      end
    end
  end

endmodule
