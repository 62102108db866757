// ----------------------------------------------------------------------------
// ovf_dd_issue.v: operation queue, hazard checks and lane issue
// ----------------------------------------------------------------------------
module ovf_dd_issue #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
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
    q_free,
    q_empty,
    lf_head,
    lf_avail,
    lf_total,
    lf_pop,
    tr_credit_ret,
    row_credit_ret,
    sb_dec,
    jb_rd_valid,
    jb_rd_slot,
    jb_rd_beam,
    jb_rd_word,
    s1_valid,
    s1_mark,
    s1_plan,
    s1_beam,
    s1_res,
    s1_step,
    s1_cur,
    s1_err,
    slot_free,
    lanes_issued
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer LANES = ENGINE_LANES;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer LCNT_W = LANE_W + 1;
  localparam integer Q_DEPTH = 16;
  localparam integer QP_W = 4;
  localparam integer QFREE_W = QP_W + 1;
  localparam integer OP_W = 62;
  localparam integer WORD_W = CHAN_W - 4;
  localparam integer LF_DEPTH = 2 * N_BEAM * N_DM;
  localparam integer LF_PF_W = 4;
  localparam integer LF_CNT_W = $clog2(LF_DEPTH + 16 + 1) + 1;
  localparam integer TR_DEPTH = N_BEAM * N_DM;
  localparam integer TR_CRED_W = $clog2(TR_DEPTH + 1);
  localparam integer ROW_SLOTS = 16;
  localparam integer ROW_CRED_W = $clog2(ROW_SLOTS + 1);
  localparam integer SB_W = 8;
  localparam integer SB_DEC_W = $clog2(2 * LANES + 1);
  localparam integer RING_W = $clog2(STREAM_WORDS);

  // queue entry layout
  localparam integer QE_MARK = OP_W;
  localparam integer QE_FIRST = OP_W + 1;
  localparam integer QE_REL = OP_W + 2;
  localparam integer QE_BEAM = OP_W + 3;
  localparam integer QE_RES = QE_BEAM + BEAM_W;
  localparam integer QE_SLOT = QE_RES + RES_W;
  localparam integer QE_STEP = QE_SLOT + SLOT_W;
  localparam integer QE_SAME = QE_STEP + STEP_W;
  localparam integer QE_W = QE_SAME + 1;

  // head window layout
  localparam integer KEY_W = SLOT_W + BEAM_W + WORD_W;
  localparam integer HW_MARK = 0;
  localparam integer HW_POP = 1;
  localparam integer HW_WRITER = 2;
  localparam integer HW_RING = 3;
  localparam integer HW_TRIAL = 4;
  localparam integer HW_MOVE = 5;
  localparam integer HW_FIRST = 6;
  localparam integer HW_REL = 7;
  localparam integer HW_SAME = 8;
  localparam integer HW_BEAM = 9;
  localparam integer HW_KEY = HW_BEAM + BEAM_W;
  localparam integer HW_LAG0 = HW_KEY + KEY_W;
  localparam integer HW_RD_BASE = HW_LAG0 + 1;
  localparam integer HW_WR_BASE = HW_RD_BASE + RING_W;
  localparam integer HW_W = HW_WR_BASE + RING_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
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
  output wire [QFREE_W-1:0] q_free;
  output wire q_empty;
  input wire [LANES*STATE_W-1:0] lf_head;
  input wire [LF_PF_W:0] lf_avail;
  input wire [LF_CNT_W-1:0] lf_total;
  output reg [LCNT_W-1:0] lf_pop;
  input wire tr_credit_ret;
  input wire [1:0] row_credit_ret;
  input wire [N_BEAM*SB_DEC_W-1:0] sb_dec;
  output reg jb_rd_valid;
  output reg [SLOT_W-1:0] jb_rd_slot;
  output reg [BEAM_W-1:0] jb_rd_beam;
  output reg [WORD_W-1:0] jb_rd_word;
  output reg [LANES-1:0] s1_valid;
  output reg [LANES-1:0] s1_mark;
  output reg [LANES*OP_W-1:0] s1_plan;
  output reg [LANES*BEAM_W-1:0] s1_beam;
  output reg [LANES*RES_W-1:0] s1_res;
  output reg [LANES*STEP_W-1:0] s1_step;
  output reg [LANES*STATE_W-1:0] s1_cur;
  output reg [LANES-1:0] s1_err;
  output reg slot_free;
  output reg [2:0] lanes_issued;

  // ==========================================================================
  // Signals
  // ==========================================================================
  reg     [         QE_W-1:0] iq_mem          [0:Q_DEPTH-1];
  reg     [           QP_W:0] iq_wp;
  reg     [           QP_W:0] iq_rp;
  wire    [           QP_W:0] iq_occ;

  reg     [         QE_W-1:0] iq_cand         [  0:LANES-1];
  reg     [        LANES-1:0] iq_issue;
  reg     [        LANES-1:0] iq_cur_err;
  reg     [      STATE_W-1:0] iq_cur          [  0:LANES-1];
  reg     [       LCNT_W-1:0] iq_n;
  reg     [       LCNT_W-1:0] iq_ops;
  reg     [       LCNT_W-1:0] iq_pops;
  reg     [       LCNT_W-1:0] iq_trials;
  reg                         iq_ring;
  reg                         iq_move;
  reg     [N_BEAM*LCNT_W-1:0] iq_sb_inc;
  reg     [      STATE_W-1:0] iq_last_next;
  reg                         iq_rel_s1       [  0:LANES-1];

  // entries ahead of a lane in the window
  reg     [       LCNT_W-1:0] iq_pops_ahead;
  reg     [       LCNT_W-1:0] iq_trials_ahead;
  reg                         iq_rel_ahead;
  reg                         iq_move_ahead;
  reg     [        KEY_W-1:0] iq_key_ahead;
  reg     [       N_BEAM-1:0] iq_writes_ahead;
  reg     [      STATE_W-1:0] iq_last_ahead;

  reg     [      STATE_W-1:0] iq_last;
  reg     [    TR_CRED_W-1:0] iq_tr_credit;
  reg     [   ROW_CRED_W-1:0] iq_row_credit;
  reg     [         SB_W-1:0] iq_sb           [ 0:N_BEAM-1];
  reg     [       LCNT_W-1:0] iq_sb_new       [ 0:N_BEAM-1];
  reg     [       N_BEAM-1:0] iq_sb_busy;

  // ring writes in flight
  reg     [       RING_W-1:0] iq_ring_lo      [ 0:N_BEAM-1];
  reg     [       RING_W-1:0] iq_ring_hi      [ 0:N_BEAM-1];
  reg     [       N_BEAM-1:0] iq_ring_open;
  reg     [       RING_W-1:0] iq_lo_next      [ 0:N_BEAM-1];
  reg     [       RING_W-1:0] iq_hi_next      [ 0:N_BEAM-1];
  reg     [       N_BEAM-1:0] iq_open_next;
  reg     [  LANES*LANES-1:0] iq_base_le;
  reg     [        LANES-1:0] iq_ring_take;
  reg                         iq_ring_keep;
  reg                         iq_ring_low;
  reg                         iq_ring_high;
  reg     [        LANES-1:0] iq_ring_wait;
  reg     [       BEAM_W-1:0] iq_rd_beam;
  reg     [       RING_W-1:0] iq_rd_base;
  reg                         iq_rd_hit;
  reg     [       N_BEAM-1:0] iq_in_range;

  // head window
  reg     [         HW_W-1:0] iq_win          [  0:LANES-1];
  reg     [         HW_W-1:0] iq_win_src      [0:2*LANES-1];
  reg     [           QP_W:0] iq_src_off;
  reg     [         QE_W-1:0] iq_grp_entry    [  0:LANES-1];
  reg     [         OP_W-1:0] iq_grp_op;
  reg     [        KEY_W-1:0] iq_grp_key;
  reg     [        KEY_W-1:0] iq_prev_key;
  reg     [        KEY_W-1:0] iq_tail_key;

  // candidate fields
  reg                         c_mark;
  reg                         c_pop;
  reg                         c_writer;
  reg                         c_ring;
  reg                         c_trial;
  reg                         c_move;
  reg                         c_first;
  reg                         c_rel;
  reg                         c_same;
  reg                         c_drain;
  reg     [       BEAM_W-1:0] c_beam;
  reg     [        KEY_W-1:0] c_key;
  reg                         c_held;
  reg                         c_ok;
  reg                         iq_go;
  reg     [      STATE_W-1:0] c_popval;

  reg     [         QP_W-1:0] iq_off;
  reg     [       LANE_W-1:0] iq_way;
  reg     [      Q_DEPTH-1:0] iq_wr_en;
  reg     [         QE_W-1:0] iq_wr_data      [0:Q_DEPTH-1];
  reg     [         QP_W-1:0] iq_head;

  wire                        iq_adv;
  integer                     lane;
  integer                     slot;
  integer                     beam;
  integer                     slot_2;
  integer                     lane_2;
  integer                     lane_3;
  integer                     lane_4;
  integer                     lane_5;
  integer                     beam_2;
  integer                     offset;
  integer                     source;
  integer                     lane_6;
  integer                     lane_7;
  integer                     lane_8;
  integer                     lane_9;
  integer                     beam_3;
  integer                     beam_4;
  integer                     beam_5;

  assign iq_adv  = ~sm_rd_stall;
  assign iq_occ  = iq_wp - iq_rp;
  assign q_free  = Q_DEPTH[QFREE_W-1:0] - iq_occ;
  assign q_empty = (iq_occ == {(QP_W + 1) {1'b0}});

  // issue fields of a queue entry
  function [HW_W-1:0] head_fields;
    input [QE_W-1:0] entry;
    reg mark;
    reg add;
    reg [1:0] dst;
    begin
      mark = entry[QE_MARK];
      add = entry[PE_KIND] == PE_KIND_ADD;
      dst = entry[PE_DST_LSB+:2];
      head_fields = {
        entry[PE_WR_BASE_LSB+:RING_W],
        entry[PE_RD_BASE_LSB+:RING_W],
        !mark && add && (entry[PE_LAG_LSB+:PLAN_LAG_W] == {PLAN_LAG_W{1'b0}}),
        entry[QE_SLOT+:SLOT_W],
        entry[QE_BEAM+:BEAM_W],
        entry[PE_RD_BASE_LSB+4+:WORD_W],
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
  // Issue decision
  // ==========================================================================
  // Operations issue in plan order, up to one per lane. An operation waits
  // when its result would have no free slot, when it is the first of a level
  // or a LAG-0 read of a ring that may be in flight for a beam whose earlier
  // writes are not all accepted, when a level FIFO value it pops is still on
  // its way into the prefetch buffer, or when it needs a second job-buffer
  // word in the cycle.
  //
  // Lanes issue as a prefix, so a lane is judged against every entry ahead
  // of it in the window, issued or not. This keeps the lanes' checks in
  // parallel instead of chained through the issue of the lanes before.
  always @* begin
    for (beam_2 = 0; beam_2 < N_BEAM; beam_2 = beam_2 + 1) begin
      iq_sb_busy[beam_2] = (iq_sb[beam_2] != {SB_W{1'b0}}) || (iq_sb_new[beam_2] != {LCNT_W{1'b0}});
    end
  end

  always @* begin
    iq_issue        = {LANES{1'b0}};
    iq_cur_err      = {LANES{1'b0}};
    iq_n            = {LCNT_W{1'b0}};
    iq_ops          = {LCNT_W{1'b0}};
    iq_pops         = {LCNT_W{1'b0}};
    iq_trials       = {LCNT_W{1'b0}};
    iq_ring         = 1'b0;
    iq_move         = 1'b0;
    iq_sb_inc       = {(N_BEAM * LCNT_W) {1'b0}};
    iq_last_next    = iq_last;
    iq_pops_ahead   = {LCNT_W{1'b0}};
    iq_trials_ahead = {LCNT_W{1'b0}};
    iq_rel_ahead    = 1'b0;
    iq_move_ahead   = 1'b0;
    iq_key_ahead    = {KEY_W{1'b0}};
    iq_writes_ahead = {N_BEAM{1'b0}};
    iq_last_ahead   = iq_last;
    iq_go           = 1'b1;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      c_mark   = iq_win[lane][HW_MARK];
      c_pop    = iq_win[lane][HW_POP];
      c_writer = iq_win[lane][HW_WRITER];
      c_ring   = iq_win[lane][HW_RING];
      c_trial  = iq_win[lane][HW_TRIAL];
      c_move   = iq_win[lane][HW_MOVE];
      c_first  = iq_win[lane][HW_FIRST];
      c_rel    = iq_win[lane][HW_REL];
      c_same   = iq_win[lane][HW_SAME];
      c_drain  = c_first || iq_ring_wait[lane];
      c_beam   = iq_win[lane][HW_BEAM+:BEAM_W];
      c_key    = iq_win[lane][HW_KEY+:KEY_W];
      c_held   = {{(LF_PF_W + 1 - LCNT_W) {1'b0}}, iq_pops_ahead} < lf_avail;

      // level FIFO value, zero when the FIFO is empty
      if (c_held) begin
        c_popval = lf_head[iq_pops_ahead[LANE_W-1:0]*STATE_W+:STATE_W];
      end else begin
        c_popval = {STATE_W{1'b0}};
      end

      c_ok = ({{(32 - QP_W - 1) {1'b0}}, iq_occ} > lane);
      if (c_pop && !(c_held || (lf_total == {{(LF_CNT_W - LF_PF_W - 1) {1'b0}}, lf_avail}))) begin
        c_ok = 1'b0;
      end
      if (c_trial && ({{(TR_CRED_W - LCNT_W) {1'b0}}, iq_trials_ahead} >= iq_tr_credit)) begin
        c_ok = 1'b0;
      end
      if (c_ring && (iq_row_credit == {ROW_CRED_W{1'b0}})) begin
        c_ok = 1'b0;
      end
      if (c_rel && iq_rel_ahead) begin
        c_ok = 1'b0;
      end
      if (c_move && iq_move_ahead && !c_same) begin
        c_ok = 1'b0;
      end
      if (c_drain && (iq_sb_busy[c_beam] || iq_writes_ahead[c_beam])) begin
        c_ok = 1'b0;
      end
      iq_go = iq_go && c_ok;

      // current operand
      if (c_pop) begin
        iq_cur[lane] = c_popval;
      end else begin
        iq_cur[lane] = iq_last_ahead;
      end

      if (iq_go) begin
        iq_issue[lane]   = 1'b1;
        iq_cur_err[lane] = c_pop && !c_held;
        iq_n             = iq_n + 1'b1;
        if (!c_mark) begin
          iq_ops = iq_ops + 1'b1;
        end
        if (c_pop) begin
          iq_pops      = iq_pops + 1'b1;
          iq_last_next = c_popval;
        end
        if (c_trial) begin
          iq_trials = iq_trials + 1'b1;
        end
        if (c_ring) begin
          iq_ring = 1'b1;
        end
        if (c_move) begin
          iq_move = 1'b1;
        end
        if (c_writer) begin
          iq_sb_inc[c_beam*LCNT_W+:LCNT_W] = iq_sb_inc[c_beam*LCNT_W+:LCNT_W] + 1'b1;
        end
      end

      // entries ahead of the next lane
      if (c_pop) begin
        iq_pops_ahead = iq_pops_ahead + 1'b1;
        iq_last_ahead = c_popval;
      end
      if (c_trial) begin
        iq_trials_ahead = iq_trials_ahead + 1'b1;
      end
      if (c_rel) begin
        iq_rel_ahead = 1'b1;
      end
      if (c_move && !iq_move_ahead) begin
        iq_move_ahead = 1'b1;
        iq_key_ahead  = c_key;
      end
      if (c_writer) begin
        iq_writes_ahead[c_beam] = 1'b1;
      end
    end

    // The stall arrives late in the cycle, so the lanes are chosen as if the
    // state memory accepts and the stall only clears the results.
    if (!iq_adv) begin
      iq_issue     = {LANES{1'b0}};
      iq_cur_err   = {LANES{1'b0}};
      iq_n         = {LCNT_W{1'b0}};
      iq_ops       = {LCNT_W{1'b0}};
      iq_pops      = {LCNT_W{1'b0}};
      iq_trials    = {LCNT_W{1'b0}};
      iq_ring      = 1'b0;
      iq_move      = 1'b0;
      iq_sb_inc    = {(N_BEAM * LCNT_W) {1'b0}};
      iq_last_next = iq_last;
    end
  end

  // ==========================================================================
  // Ring read after write
  // ==========================================================================
  // A LAG-0 read names the word that its ring is given in this step, so it
  // waits for its beam's writes to drain when its base lies in the beam's
  // range of ring bases or matches a ring write ahead of it in the window.
  // The range holds every base that entered the window since the beam's
  // scoreboard was last empty, so it covers every ring write in flight.
  always @* begin
    for (lane_6 = 0; lane_6 < LANES; lane_6 = lane_6 + 1) begin
      iq_rd_beam = iq_win[lane_6][HW_BEAM+:BEAM_W];
      iq_rd_base = iq_win[lane_6][HW_RD_BASE+:RING_W];
      for (beam_5 = 0; beam_5 < N_BEAM; beam_5 = beam_5 + 1) begin
        iq_in_range[beam_5] = iq_ring_open[beam_5] && (iq_rd_base >= iq_ring_lo[beam_5]) &&
            (iq_rd_base <= iq_ring_hi[beam_5]);
      end
      iq_rd_hit = iq_in_range[iq_rd_beam];
      for (lane_7 = 0; lane_7 < lane_6; lane_7 = lane_7 + 1) begin
        if (iq_win[lane_7][HW_RING] && (iq_win[lane_7][HW_BEAM+:BEAM_W] == iq_rd_beam) &&
            (iq_win[lane_7][HW_WR_BASE+:RING_W] == iq_rd_base)) begin
          iq_rd_hit = 1'b1;
        end
      end
      iq_ring_wait[lane_6] = iq_win[lane_6][HW_LAG0] && iq_rd_hit;
    end
  end

  // range update, every compare in parallel
  always @* begin
    for (lane_8 = 0; lane_8 < LANES; lane_8 = lane_8 + 1) begin
      for (lane_9 = 0; lane_9 < LANES; lane_9 = lane_9 + 1) begin
        iq_base_le[lane_8*LANES+lane_9] =
            iq_win[lane_8][HW_WR_BASE+:RING_W] <= iq_win[lane_9][HW_WR_BASE+:RING_W];
      end
    end

    for (beam_3 = 0; beam_3 < N_BEAM; beam_3 = beam_3 + 1) begin
      iq_ring_keep = iq_sb_busy[beam_3] && iq_ring_open[beam_3];
      for (lane_8 = 0; lane_8 < LANES; lane_8 = lane_8 + 1) begin
        iq_ring_take[lane_8] = ({{(32 - QP_W - 1) {1'b0}}, iq_occ} > lane_8) &&
            iq_win[lane_8][HW_RING] && (iq_win[lane_8][HW_BEAM+:BEAM_W] == beam_3[BEAM_W-1:0]);
      end

      iq_lo_next[beam_3]   = iq_ring_keep ? iq_ring_lo[beam_3] : {RING_W{1'b0}};
      iq_hi_next[beam_3]   = iq_ring_keep ? iq_ring_hi[beam_3] : {RING_W{1'b0}};
      iq_open_next[beam_3] = iq_ring_keep || (iq_ring_take != {LANES{1'b0}});
      for (lane_8 = 0; lane_8 < LANES; lane_8 = lane_8 + 1) begin
        iq_ring_low = iq_ring_take[lane_8] &&
            (!iq_ring_keep || (iq_win[lane_8][HW_WR_BASE+:RING_W] <= iq_ring_lo[beam_3]));
        iq_ring_high = iq_ring_take[lane_8] &&
            (!iq_ring_keep || (iq_win[lane_8][HW_WR_BASE+:RING_W] >= iq_ring_hi[beam_3]));
        for (lane_9 = 0; lane_9 < LANES; lane_9 = lane_9 + 1) begin
          if ((lane_9 != lane_8) && iq_ring_take[lane_9]) begin
            iq_ring_low  = iq_ring_low && iq_base_le[lane_8*LANES+lane_9];
            iq_ring_high = iq_ring_high && iq_base_le[lane_9*LANES+lane_8];
          end
        end
        // every lane chosen holds the same base
        if (iq_ring_low) begin
          iq_lo_next[beam_3] = iq_win[lane_8][HW_WR_BASE+:RING_W];
        end
        if (iq_ring_high) begin
          iq_hi_next[beam_3] = iq_win[lane_8][HW_WR_BASE+:RING_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_ring_open <= {N_BEAM{1'b0}};
      for (beam_4 = 0; beam_4 < N_BEAM; beam_4 = beam_4 + 1) begin
        iq_ring_lo[beam_4] <= {RING_W{1'b0}};
        iq_ring_hi[beam_4] <= {RING_W{1'b0}};
      end
    end else begin
      iq_ring_open <= iq_open_next;
      for (beam_4 = 0; beam_4 < N_BEAM; beam_4 = beam_4 + 1) begin
        iq_ring_lo[beam_4] <= iq_lo_next[beam_4];
        iq_ring_hi[beam_4] <= iq_hi_next[beam_4];
      end
    end
  end

  // ==========================================================================
  // Job-buffer read and level FIFO pop
  // ==========================================================================
  // The key is the window's first move, which is the first move issued
  // whenever a move issues. The job buffer ignores it without a read.
  always @* begin
    jb_rd_valid = iq_move;
    {jb_rd_slot, jb_rd_beam, jb_rd_word} = iq_key_ahead;
    if ({{(LF_PF_W + 1 - LCNT_W) {1'b0}}, iq_pops} > lf_avail) begin
      lf_pop = lf_avail[LCNT_W-1:0];
    end else begin
      lf_pop = iq_pops;
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================
  // Entries of the incoming group, by offset from the write pointer. Each
  // entry records whether its job-buffer word equals that of the move before
  // it in the queue. A move behind a mismatch waits anyway, so this one
  // comparison decides whether a move can share the cycle's word.
  always @* begin
    iq_prev_key = iq_tail_key;
    for (offset = 0; offset < LANES; offset = offset + 1) begin
      iq_way = grp_lo + offset[LANE_W-1:0];
      iq_grp_op = grp_marker ? {OP_W{1'b0}} : fetch_data[iq_way*PLAN_ENTRY_W+:OP_W];
      iq_grp_key = {grp_slot, grp_beam, iq_grp_op[PE_RD_BASE_LSB+4+:WORD_W]};
      iq_grp_entry[offset] = {
        iq_grp_key == iq_prev_key,
        grp_step,
        grp_slot,
        grp_res,
        grp_beam,
        grp_release && ({1'b0, offset[LANE_W-1:0]} == grp_cnt - 1'b1),
        grp_first && (offset == 0),
        grp_marker,
        iq_grp_op
      };
      if (!grp_marker && (iq_grp_op[PE_KIND] == PE_KIND_MOVE) &&
          ({1'b0, offset[LANE_W-1:0]} < grp_cnt)) begin
        iq_prev_key = iq_grp_key;
      end
    end
  end

  always @* begin
    for (slot = 0; slot < Q_DEPTH; slot = slot + 1) begin
      iq_off = slot[QP_W-1:0] - iq_wp[QP_W-1:0];
      iq_wr_en[slot] = grp_valid && ({1'b0, iq_off} < {{(QP_W + 1 - LCNT_W) {1'b0}}, grp_cnt});
      iq_wr_data[slot] = iq_grp_entry[iq_off[LANE_W-1:0]];
    end
  end

  always @(posedge clk) begin
    for (slot_2 = 0; slot_2 < Q_DEPTH; slot_2 = slot_2 + 1) begin
      if (iq_wr_en[slot_2]) begin
        iq_mem[slot_2] <= iq_wr_data[slot_2];
      end
    end
  end

  // payload of the lanes, read at the pointer
  always @* begin
    iq_head = {QP_W{1'b0}};
    for (lane_5 = 0; lane_5 < LANES; lane_5 = lane_5 + 1) begin
      iq_head = iq_rp[QP_W-1:0] + lane_5[QP_W-1:0];
      iq_cand[lane_5] = iq_mem[iq_head];
    end
  end

  // ==========================================================================
  // Head window
  // ==========================================================================
  // The issue fields of the LANES oldest entries are held in registers, so
  // the decision never waits on the read-pointer multiplexers. The window
  // moves on by the lanes issued and refills from the entries behind it or
  // from a group written in the same cycle. Slots at or past the occupancy
  // hold stale fields, which the occupancy check masks.
  always @* begin
    for (source = 0; source < 2 * LANES; source = source + 1) begin
      // an occupied position wraps to an offset past any group
      iq_src_off = source[QP_W:0] - iq_occ;
      if (grp_valid && (iq_src_off < {{(QP_W + 1 - LCNT_W) {1'b0}}, grp_cnt})) begin
        iq_win_src[source] = head_fields(iq_grp_entry[iq_src_off[LANE_W-1:0]]);
      end else if (source < LANES) begin
        iq_win_src[source] = iq_win[source];
      end else begin
        iq_win_src[source] = head_fields(iq_mem[iq_rp[QP_W-1:0]+source[QP_W-1:0]]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane_4 = 0; lane_4 < LANES; lane_4 = lane_4 + 1) begin
        iq_win[lane_4] <= {HW_W{1'b0}};
      end
    end else begin
      for (lane_4 = 0; lane_4 < LANES; lane_4 = lane_4 + 1) begin
        iq_win[lane_4] <= iq_win_src[lane_4[LCNT_W-1:0]+iq_n];
      end
    end
  end

  // ==========================================================================
  // Pointers, credits and scoreboard
  // ==========================================================================
  // Writes issued in a cycle are held in iq_sb_new for one cycle before they
  // join the count, which keeps the adder off the issue path. The level check
  // reads both. No write is released in the cycle after its issue, so iq_sb
  // never goes below zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_wp         <= {(QP_W + 1) {1'b0}};
      iq_rp         <= {(QP_W + 1) {1'b0}};
      iq_last       <= {STATE_W{1'b0}};
      iq_tail_key   <= {KEY_W{1'b0}};
      iq_tr_credit  <= TR_DEPTH[TR_CRED_W-1:0];
      iq_row_credit <= ROW_SLOTS[ROW_CRED_W-1:0];
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        iq_sb[beam]     <= {SB_W{1'b0}};
        iq_sb_new[beam] <= {LCNT_W{1'b0}};
      end
    end else begin
      if (grp_valid) begin
        iq_wp       <= iq_wp + {{(QP_W + 1 - LCNT_W) {1'b0}}, grp_cnt};
        iq_tail_key <= iq_prev_key;
      end
      iq_rp <= iq_rp + {{(QP_W + 1 - LCNT_W) {1'b0}}, iq_n};
      iq_last <= iq_last_next;
      iq_tr_credit  <= iq_tr_credit - {{(TR_CRED_W - LCNT_W) {1'b0}}, iq_trials} +
          {{(TR_CRED_W - 1) {1'b0}}, tr_credit_ret};
      iq_row_credit <= iq_row_credit - {{(ROW_CRED_W - 1) {1'b0}}, iq_ring} +
          {{(ROW_CRED_W - 2) {1'b0}}, row_credit_ret};
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        iq_sb_new[beam] <= iq_sb_inc[beam*LCNT_W+:LCNT_W];
        iq_sb[beam] <= iq_sb[beam] + {{(SB_W - LCNT_W) {1'b0}}, iq_sb_new[beam]} -
            {{(SB_W - SB_DEC_W) {1'b0}}, sb_dec[beam*SB_DEC_W+:SB_DEC_W]};
      end
    end
  end

  // ==========================================================================
  // Stage 1 registers
  // ==========================================================================
  // The stages up to the state-memory read port hold while the state memory
  // stalls, and nothing issues then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid     <= {LANES{1'b0}};
      s1_mark      <= {LANES{1'b0}};
      s1_err       <= {LANES{1'b0}};
      slot_free    <= 1'b0;
      lanes_issued <= 3'd0;
      for (lane_2 = 0; lane_2 < LANES; lane_2 = lane_2 + 1) begin
        iq_rel_s1[lane_2] <= 1'b0;
      end
    end else begin
      slot_free    <= 1'b0;
      lanes_issued <= {{(3 - LCNT_W) {1'b0}}, iq_ops};
      if (iq_adv) begin
        for (lane_2 = 0; lane_2 < LANES; lane_2 = lane_2 + 1) begin
          if (s1_valid[lane_2] && iq_rel_s1[lane_2]) begin
            slot_free <= 1'b1;
          end
          s1_valid[lane_2]  <= iq_issue[lane_2];
          s1_mark[lane_2]   <= iq_cand[lane_2][QE_MARK];
          s1_err[lane_2]    <= iq_cur_err[lane_2];
          iq_rel_s1[lane_2] <= iq_cand[lane_2][QE_REL];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (iq_adv) begin
      for (lane_3 = 0; lane_3 < LANES; lane_3 = lane_3 + 1) begin
        s1_plan[lane_3*OP_W+:OP_W]      <= iq_cand[lane_3][OP_W-1:0];
        s1_beam[lane_3*BEAM_W+:BEAM_W]  <= iq_cand[lane_3][QE_BEAM+:BEAM_W];
        s1_res[lane_3*RES_W+:RES_W]     <= iq_cand[lane_3][QE_RES+:RES_W];
        s1_step[lane_3*STEP_W+:STEP_W]  <= iq_cand[lane_3][QE_STEP+:STEP_W];
        s1_cur[lane_3*STATE_W+:STATE_W] <= iq_cur[lane_3];
      end
    end
  end

endmodule
