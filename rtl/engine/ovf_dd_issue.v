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

  // queue entry layout
  localparam integer QE_MARK = OP_W;
  localparam integer QE_FIRST = OP_W + 1;
  localparam integer QE_REL = OP_W + 2;
  localparam integer QE_BEAM = OP_W + 3;
  localparam integer QE_RES = QE_BEAM + BEAM_W;
  localparam integer QE_SLOT = QE_RES + RES_W;
  localparam integer QE_STEP = QE_SLOT + SLOT_W;
  localparam integer QE_W = QE_STEP + STEP_W;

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
  reg     [                QE_W-1:0] iq_mem          [0:Q_DEPTH-1];
  reg     [                  QP_W:0] iq_wp;
  reg     [                  QP_W:0] iq_rp;
  wire    [                  QP_W:0] iq_occ;

  reg     [                QE_W-1:0] iq_cand         [  0:LANES-1];
  reg     [               LANES-1:0] iq_issue;
  reg     [               LANES-1:0] iq_cur_err;
  reg     [             STATE_W-1:0] iq_cur          [  0:LANES-1];
  reg     [              LCNT_W-1:0] iq_n;
  reg     [              LCNT_W-1:0] iq_ops;
  reg     [              LCNT_W-1:0] iq_pops;
  reg     [              LCNT_W-1:0] iq_trials;
  reg                                iq_ring;
  reg                                iq_rel;
  reg                                iq_move;
  reg     [SLOT_W+BEAM_W+WORD_W-1:0] iq_move_key;
  reg     [              N_BEAM-1:0] iq_writer_beams;
  reg     [       N_BEAM*LCNT_W-1:0] iq_sb_inc;
  reg     [             STATE_W-1:0] iq_last_next;
  reg                                iq_rel_s1       [  0:LANES-1];

  reg     [             STATE_W-1:0] iq_last;
  reg     [           TR_CRED_W-1:0] iq_tr_credit;
  reg     [          ROW_CRED_W-1:0] iq_row_credit;
  reg     [                SB_W-1:0] iq_sb           [ 0:N_BEAM-1];

  // candidate fields
  reg                                c_mark;
  reg                                c_add;
  reg                                c_pop;
  reg     [                     1:0] c_dst;
  reg                                c_writer;
  reg                                c_ring;
  reg                                c_trial;
  reg                                c_move;
  reg                                c_first;
  reg                                c_rel;
  reg     [              BEAM_W-1:0] c_beam;
  reg     [SLOT_W+BEAM_W+WORD_W-1:0] c_key;
  reg                                c_ok;
  reg                                iq_go;
  reg     [             STATE_W-1:0] c_popval;

  reg     [                QP_W-1:0] iq_off;
  reg     [              LANE_W-1:0] iq_way;
  reg     [             Q_DEPTH-1:0] iq_wr_en;
  reg     [                QE_W-1:0] iq_wr_data      [0:Q_DEPTH-1];
  reg     [                QP_W-1:0] iq_head;

  wire                               iq_adv;
  integer                            lane;
  integer                            slot;
  integer                            beam;
  integer                            slot_2;
  integer                            lane_2;
  integer                            lane_3;

  assign iq_adv  = ~sm_rd_stall;
  assign iq_occ  = iq_wp - iq_rp;
  assign q_free  = Q_DEPTH[QFREE_W-1:0] - iq_occ;
  assign q_empty = (iq_occ == {(QP_W + 1) {1'b0}});

  // ==========================================================================
  // Issue decision
  // ==========================================================================
  // Operations issue in plan order, up to one per lane. An operation waits
  // when its result would have no free slot, when it is the first of a level
  // for a beam whose earlier writes are not all accepted, when a level FIFO
  // value it pops is still on its way into the prefetch buffer, or when it
  // needs a second job-buffer word in the cycle.
  always @* begin
    iq_issue        = {LANES{1'b0}};
    iq_cur_err      = {LANES{1'b0}};
    iq_n            = {LCNT_W{1'b0}};
    iq_ops          = {LCNT_W{1'b0}};
    iq_pops         = {LCNT_W{1'b0}};
    iq_trials       = {LCNT_W{1'b0}};
    iq_ring         = 1'b0;
    iq_rel          = 1'b0;
    iq_move         = 1'b0;
    iq_move_key     = {(SLOT_W + BEAM_W + WORD_W) {1'b0}};
    iq_writer_beams = {N_BEAM{1'b0}};
    iq_sb_inc       = {(N_BEAM * LCNT_W) {1'b0}};
    iq_last_next    = iq_last;
    iq_go           = 1'b1;
    iq_head         = {QP_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      iq_head = iq_rp[QP_W-1:0] + lane[QP_W-1:0];
      iq_cand[lane] = iq_mem[iq_head];
      c_mark = iq_cand[lane][QE_MARK];
      c_add = iq_cand[lane][PE_KIND] == PE_KIND_ADD;
      c_pop = !c_mark && c_add && iq_cand[lane][PE_POP];
      c_dst = iq_cand[lane][PE_DST_LSB+:2];
      c_writer = !c_mark && ((c_dst == PE_DST_FIFO) || (c_dst == PE_DST_RING));
      c_ring = !c_mark && (c_dst == PE_DST_RING);
      c_trial = c_mark || (c_dst == PE_DST_TRIAL);
      c_move = !c_mark && !c_add;
      c_first = iq_cand[lane][QE_FIRST];
      c_rel = iq_cand[lane][QE_REL];
      c_beam = iq_cand[lane][QE_BEAM+:BEAM_W];
      c_key = {iq_cand[lane][QE_SLOT+:SLOT_W], c_beam, iq_cand[lane][PE_RD_BASE_LSB+4+:WORD_W]};

      // level FIFO value, zero when the FIFO is empty
      if ({{(LF_PF_W + 1 - LCNT_W) {1'b0}}, iq_pops} < lf_avail) begin
        c_popval = lf_head[iq_pops[LANE_W-1:0]*STATE_W+:STATE_W];
      end else begin
        c_popval = {STATE_W{1'b0}};
      end

      c_ok = iq_go && ({{(32 - QP_W - 1) {1'b0}}, iq_occ} > lane);
      if (c_pop && !(({{(LF_PF_W + 1 - LCNT_W) {1'b0}}, iq_pops} < lf_avail) ||
                     (lf_total == {{(LF_CNT_W - LF_PF_W - 1) {1'b0}}, lf_avail}))) begin
        c_ok = 1'b0;
      end
      if (c_trial && ({{(TR_CRED_W - LCNT_W) {1'b0}}, iq_trials} >= iq_tr_credit)) begin
        c_ok = 1'b0;
      end
      if (c_ring && (iq_row_credit == {ROW_CRED_W{1'b0}})) begin
        c_ok = 1'b0;
      end
      if (c_rel && iq_rel) begin
        c_ok = 1'b0;
      end
      if (c_move && iq_move && (c_key != iq_move_key)) begin
        c_ok = 1'b0;
      end
      if (c_first && ((iq_sb[c_beam] != {SB_W{1'b0}}) || iq_writer_beams[c_beam])) begin
        c_ok = 1'b0;
      end

      // current operand
      if (c_pop) begin
        iq_cur[lane] = c_popval;
      end else begin
        iq_cur[lane] = iq_last_next;
      end

      if (c_ok) begin
        iq_issue[lane]   = 1'b1;
        iq_cur_err[lane] = c_pop && !({{(LF_PF_W + 1 - LCNT_W) {1'b0}}, iq_pops} < lf_avail);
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
        if (c_rel) begin
          iq_rel = 1'b1;
        end
        if (c_move && !iq_move) begin
          iq_move     = 1'b1;
          iq_move_key = c_key;
        end
        if (c_writer) begin
          iq_writer_beams[c_beam] = 1'b1;
          iq_sb_inc[c_beam*LCNT_W+:LCNT_W] = iq_sb_inc[c_beam*LCNT_W+:LCNT_W] + 1'b1;
        end
      end
      iq_go = c_ok;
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
      iq_move_key  = {(SLOT_W + BEAM_W + WORD_W) {1'b0}};
      iq_sb_inc    = {(N_BEAM * LCNT_W) {1'b0}};
      iq_last_next = iq_last;
    end
  end

  // ==========================================================================
  // Job-buffer read and level FIFO pop
  // ==========================================================================
  always @* begin
    jb_rd_valid = iq_move;
    {jb_rd_slot, jb_rd_beam, jb_rd_word} = iq_move_key;
    if ({{(LF_PF_W + 1 - LCNT_W) {1'b0}}, iq_pops} > lf_avail) begin
      lf_pop = lf_avail[LCNT_W-1:0];
    end else begin
      lf_pop = iq_pops;
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================
  always @* begin
    for (slot = 0; slot < Q_DEPTH; slot = slot + 1) begin
      iq_off = slot[QP_W-1:0] - iq_wp[QP_W-1:0];
      iq_way = grp_lo + iq_off[LANE_W-1:0];
      iq_wr_en[slot] = grp_valid && ({1'b0, iq_off} < {{(QP_W + 1 - LCNT_W) {1'b0}}, grp_cnt});
      iq_wr_data[slot] = {
        grp_step,
        grp_slot,
        grp_res,
        grp_beam,
        grp_release && ({1'b0, iq_off} == {{(QP_W + 1 - LCNT_W) {1'b0}}, grp_cnt} - 1'b1),
        grp_first && (iq_off == {QP_W{1'b0}}),
        grp_marker,
        grp_marker ? {OP_W{1'b0}} : fetch_data[iq_way*PLAN_ENTRY_W+:OP_W]
      };
    end
  end

  always @(posedge clk) begin
    for (slot_2 = 0; slot_2 < Q_DEPTH; slot_2 = slot_2 + 1) begin
      if (iq_wr_en[slot_2]) begin
        iq_mem[slot_2] <= iq_wr_data[slot_2];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_wp         <= {(QP_W + 1) {1'b0}};
      iq_rp         <= {(QP_W + 1) {1'b0}};
      iq_last       <= {STATE_W{1'b0}};
      iq_tr_credit  <= TR_DEPTH[TR_CRED_W-1:0];
      iq_row_credit <= ROW_SLOTS[ROW_CRED_W-1:0];
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        iq_sb[beam] <= {SB_W{1'b0}};
      end
    end else begin
      if (grp_valid) begin
        iq_wp <= iq_wp + {{(QP_W + 1 - LCNT_W) {1'b0}}, grp_cnt};
      end
      iq_rp <= iq_rp + {{(QP_W + 1 - LCNT_W) {1'b0}}, iq_n};
      iq_last <= iq_last_next;
      iq_tr_credit  <= iq_tr_credit - {{(TR_CRED_W - LCNT_W) {1'b0}}, iq_trials} +
          {{(TR_CRED_W - 1) {1'b0}}, tr_credit_ret};
      iq_row_credit <= iq_row_credit - {{(ROW_CRED_W - 1) {1'b0}}, iq_ring} +
          {{(ROW_CRED_W - 2) {1'b0}}, row_credit_ret};
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        iq_sb[beam] <= iq_sb[beam] + {{(SB_W - LCNT_W) {1'b0}}, iq_sb_inc[beam*LCNT_W+:LCNT_W]} -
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
