// ----------------------------------------------------------------------------
// ovf_cluster.v: friends-of-friends clustering, trigger hold, records
// ----------------------------------------------------------------------------
module ovf_cluster #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    test_en,
    pk_valid,
    pk_ready,
    pk_mark,
    pk_beam,
    pk_res,
    pk_trial,
    pk_box,
    pk_snr,
    pk_rnd,
    pk_tag,
    pk_epoch,
    pk_gap,
    cfg_beam_en,
    cfg_thresh,
    cfg_cluster_ctrl,
    clu_time_tag,
    dec_time,
    clu_tag_retire,
    clu_trg_valid,
    clu_trg_beam,
    clu_trg_res,
    clu_trg_trial,
    clu_trg_width,
    clu_trg_snr,
    clu_trg_time,
    clu_rec_valid,
    clu_rec_data,
    clu_epoch,
    clu_evt_point,
    clu_evt_closed,
    clu_evt_early
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOTS = CLUSTER_SLOTS;
  localparam integer SLOT_IDX_W = $clog2(SLOTS);
  localparam integer DELAY_W = DM_W + 4;
  localparam integer MEMBERS_W = 32;
  localparam integer PAIR_W = MEMBERS_W + 1;
  localparam integer QUAD_W = MEMBERS_W + 2;
  localparam integer TOTAL_W = MEMBERS_W + 3;
  localparam integer FIFO_DEPTH = 16;
  localparam integer ITEM_W      = 1 + BEAM_W + RES_W + DM_W + BOX_W + SN_W + RND_W + TAG_W +
      EPOCH_W + 1;
  localparam integer SCAN_BEAM_W = BEAM_W + 1;
  localparam integer NS = N_BEAM * SLOTS;
  localparam integer FLAT_W = BEAM_W + SLOT_IDX_W;

  // slot fields
  localparam integer F_FIRST = 0;
  localparam integer F_LAST = F_FIRST + RND_W;
  localparam integer F_DMIN = F_LAST + RND_W;
  localparam integer F_DMAX = F_DMIN + DELAY_W;
  localparam integer F_SNR = F_DMAX + DELAY_W;
  localparam integer F_TRIAL = F_SNR + SN_W;
  localparam integer F_RES = F_TRIAL + DM_W;
  localparam integer F_BOX = F_RES + RES_W;
  localparam integer F_PRND = F_BOX + BOX_W;
  localparam integer F_EPOCH = F_PRND + RND_W;
  localparam integer F_TIME = F_EPOCH + EPOCH_W;
  localparam integer F_MEMBERS = F_TIME + TIME_W;
  localparam integer F_GAP = F_MEMBERS + MEMBERS_W;
  localparam integer ENTRY_W = F_GAP + 1;
  // peak fields, contiguous from F_SNR to F_TIME
  localparam integer PEAK_W = F_MEMBERS - F_SNR;

  // states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_COMPARE = 4'd1;
  localparam [3:0] ST_SELECT = 4'd2;
  localparam [3:0] ST_MERGE = 4'd3;
  localparam [3:0] ST_WRITE = 4'd4;
  localparam [3:0] ST_SCAN_MASK = 4'd5;
  localparam [3:0] ST_SCAN_PICK = 4'd6;
  localparam [3:0] ST_SCAN_EMIT = 4'd7;
  localparam [3:0] ST_SCAN_RECORD = 4'd8;
  localparam [3:0] ST_RETIRE = 4'd9;

  localparam [MEMBERS_W-1:0] MEMBERS_MAX = {MEMBERS_W{1'b1}};
  localparam [RND_W-1:0] RES_LAG = (1 << (N_RES - 1)) - 1;
  localparam [SCAN_BEAM_W-1:0] LAST_BEAM = N_BEAM[SCAN_BEAM_W-1:0] - 1'b1;

  input clk;
  input rst_n;
  input test_en;
  input pk_valid;
  output pk_ready;
  input pk_mark;
  input [BEAM_W-1:0] pk_beam;
  input [RES_W-1:0] pk_res;
  input [DM_W-1:0] pk_trial;
  input [BOX_W-1:0] pk_box;
  input [SN_W-1:0] pk_snr;
  input [RND_W-1:0] pk_rnd;
  input [TAG_W-1:0] pk_tag;
  input [EPOCH_W-1:0] pk_epoch;
  input pk_gap;
  // Configuration registers are 32 bits wide and only their fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_beam_en;
  input [31:0] cfg_thresh;
  input [31:0] cfg_cluster_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  output [TAG_W-1:0] clu_time_tag;
  input [TIME_W-1:0] dec_time;
  output clu_tag_retire;
  output clu_trg_valid;
  output [BEAM_W-1:0] clu_trg_beam;
  output [RES_W-1:0] clu_trg_res;
  output [DM_W-1:0] clu_trg_trial;
  output [WIDTH_W-1:0] clu_trg_width;
  output [SN_W-1:0] clu_trg_snr;
  output [TIME_W-1:0] clu_trg_time;
  output clu_rec_valid;
  output [RECORD_W-1:0] clu_rec_data;
  output [EPOCH_W-1:0] clu_epoch;
  output clu_evt_point;
  output clu_evt_closed;
  output clu_evt_early;

  // box width in samples
  function [WIDTH_W-1:0] box_width;
    input [BOX_W-1:0] box;
    begin
      case (box)
        4'd0:    box_width = 6'd1;
        4'd1:    box_width = 6'd2;
        4'd2:    box_width = 6'd3;
        4'd3:    box_width = 6'd4;
        4'd4:    box_width = 6'd6;
        4'd5:    box_width = 6'd8;
        4'd6:    box_width = 6'd12;
        4'd7:    box_width = 6'd16;
        4'd8:    box_width = 6'd24;
        default: box_width = 6'd32;
      endcase
    end
  endfunction

  // round difference clamped to 16 bits
  function [15:0] sat16;
    input [RND_W-1:0] value;
    begin
      sat16 = (|value[RND_W-1:16]) ? 16'hFFFF : value[15:0];
    end
  endfunction

  // the slot opened first among the set bits of mask, one-hot
  function [SLOTS-1:0] oldest_of;
    input [SLOTS-1:0] mask;
    input [SLOTS*SLOTS-1:0] older;
    integer i;
    integer j;
    begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        oldest_of[i] = mask[i];
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (j != i && mask[j] && !older[i*SLOTS+j]) begin
            oldest_of[i] = 1'b0;
          end
        end
      end
    end
  endfunction

  // the same over every slot of every beam
  function [NS-1:0] oldest_all;
    input [NS-1:0] mask;
    input [NS*NS-1:0] older;
    integer i;
    integer j;
    begin
      for (i = 0; i < NS; i = i + 1) begin
        oldest_all[i] = mask[i];
        for (j = 0; j < NS; j = j + 1) begin
          if (j != i && mask[j] && !older[i*NS+j]) begin
            oldest_all[i] = 1'b0;
          end
        end
      end
    end
  endfunction

  // index of a one-hot vector over every slot
  function [FLAT_W-1:0] flat_index_of;
    input [NS-1:0] onehot;
    integer i;
    begin
      flat_index_of = {FLAT_W{1'b0}};
      for (i = 0; i < NS; i = i + 1) begin
        if (onehot[i]) begin
          flat_index_of = flat_index_of | i[FLAT_W-1:0];
        end
      end
    end
  endfunction

  // index of a one-hot vector
  function [SLOT_IDX_W-1:0] index_of;
    input [SLOTS-1:0] onehot;
    integer i;
    begin
      index_of = {SLOT_IDX_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (onehot[i]) begin
          index_of = index_of | i[SLOT_IDX_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Point FIFO
  // ==========================================================================
  wire                            clu_fifo_valid;
  wire                            clu_pop;
  wire [              ITEM_W-1:0] clu_fifo_item;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(FIFO_DEPTH+1)-1:0] clu_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ovf_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(FIFO_DEPTH)
  ) u_point_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pk_valid),
      .in_ready(pk_ready),
      .in_data({
        pk_mark, pk_beam, pk_res, pk_trial, pk_box, pk_snr, pk_rnd, pk_tag, pk_epoch, pk_gap
      }),
      .out_valid(clu_fifo_valid),
      .out_ready(clu_pop),
      .out_data(clu_fifo_item),
      .count(clu_fifo_count)
  );

  // ==========================================================================
  // Item register and control state
  // ==========================================================================
  reg  [        3:0] clu_state;
  reg  [ BEAM_W-1:0] it_beam;
  reg  [  RES_W-1:0] it_res;
  reg  [   DM_W-1:0] it_trial;
  reg  [  BOX_W-1:0] it_box;
  reg  [   SN_W-1:0] it_snr;
  reg  [  RND_W-1:0] it_rnd;
  reg  [  TAG_W-1:0] it_tag;
  reg  [EPOCH_W-1:0] it_epoch;
  reg                it_gap;
  wire               clu_pop_slot;
  wire               f_mark;
  wire [ BEAM_W-1:0] f_beam;
  wire [  RES_W-1:0] f_res;
  wire [   DM_W-1:0] f_trial;
  wire [  BOX_W-1:0] f_box;
  wire [   SN_W-1:0] f_snr;
  wire [  RND_W-1:0] f_rnd;
  wire [  TAG_W-1:0] f_tag;
  wire [EPOCH_W-1:0] f_epoch;
  wire               f_gap;
  wire [DELAY_W-1:0] it_delay;

  assign {f_mark, f_beam, f_res, f_trial, f_box, f_snr, f_rnd, f_tag, f_epoch, f_gap} = clu_fifo_item;
  assign clu_pop_slot = (clu_state == ST_IDLE) | (clu_state == ST_WRITE) | (clu_state == ST_RETIRE);
  assign clu_pop = clu_pop_slot & clu_fifo_valid;
  assign it_delay = {{(DELAY_W - DM_W) {1'b0}}, it_trial} << it_res;

  always @(posedge clk) begin
    if (clu_pop) begin
      it_beam  <= f_beam;
      it_res   <= f_res;
      it_trial <= f_trial;
      it_box   <= f_box;
      it_snr   <= f_snr;
      it_rnd   <= f_rnd;
      it_tag   <= f_tag;
      it_epoch <= f_epoch;
      it_gap   <= f_gap;
    end
  end

  assign clu_time_tag = it_tag;

  // ==========================================================================
  // Active configuration and newest round
  // ==========================================================================
  reg  [EPOCH_W-1:0] clu_epoch_act;
  reg  [   SN_W-1:0] clu_trig_act;
  reg  [        7:0] clu_link_t_act;
  reg  [        7:0] clu_link_d_act;
  reg  [        7:0] clu_hold_act;
  reg  [ N_BEAM-1:0] clu_beam_en_act;
  reg  [  RND_W-1:0] clu_newest;
  wire               clu_new_epoch;

  // The first item of a new epoch is always the end marker of the
  // configuration job, which neither advances the newest round nor scans.
  assign clu_new_epoch = (f_epoch != clu_epoch_act);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clu_epoch_act   <= {EPOCH_W{1'b0}};
      clu_trig_act    <= RST_THRESH[THR_TRIG_LSB+:SN_W];
      clu_link_t_act  <= RST_CLUSTER_CTRL[CLU_LINK_T_LSB+:8];
      clu_link_d_act  <= RST_CLUSTER_CTRL[CLU_LINK_DM_LSB+:8];
      clu_hold_act    <= RST_CLUSTER_CTRL[CLU_HOLD_LSB+:8];
      clu_beam_en_act <= RST_BEAM_EN[N_BEAM-1:0];
      clu_newest      <= {RND_W{1'b0}};
    end else if (clu_pop) begin
      if (clu_new_epoch) begin
        clu_epoch_act   <= f_epoch;
        clu_trig_act    <= cfg_thresh[THR_TRIG_LSB+:SN_W];
        clu_link_t_act  <= cfg_cluster_ctrl[CLU_LINK_T_LSB+:8];
        clu_link_d_act  <= cfg_cluster_ctrl[CLU_LINK_DM_LSB+:8];
        clu_hold_act    <= cfg_cluster_ctrl[CLU_HOLD_LSB+:8];
        clu_beam_en_act <= cfg_beam_en[N_BEAM-1:0];
      end
      if (f_mark && !clu_new_epoch) begin
        clu_newest <= f_rnd;
      end
    end
  end

  // ==========================================================================
  // Slot tables and the selected beam's view
  // ==========================================================================
  reg  [        N_BEAM*SLOTS-1:0] clu_valid;
  wire [N_BEAM*SLOTS*ENTRY_W-1:0] clu_slots_all;
  wire [        N_BEAM*SLOTS-1:0] clu_trig_all;
  reg  [         SCAN_BEAM_W-1:0] clu_scan_beam;
  reg  [              FLAT_W-1:0] sc_pick;
  reg  [                  NS-1:0] clu_older_row [0:NS-1];
  wire [               NS*NS-1:0] clu_older;
  wire [              BEAM_W-1:0] clu_sel_beam;
  wire                            clu_scanning;
  wire [       SLOTS*ENTRY_W-1:0] v_slots;
  wire [               SLOTS-1:0] v_valid;
  wire [               SLOTS-1:0] v_trig;
  wire [         SLOTS*SLOTS-1:0] v_older;

  // write-back controls, decided below
  wire                            wb_write;
  wire [          SLOT_IDX_W-1:0] wb_slot;
  wire [             ENTRY_W-1:0] wb_data;
  wire                            wb_trig;
  wire                            wb_young;
  wire                            wb_trig_set;
  wire [          SLOT_IDX_W-1:0] wb_trig_slot;

  assign clu_scanning = (clu_state == ST_SCAN_EMIT) | (clu_state == ST_SCAN_RECORD);
  assign clu_sel_beam = (clu_state == ST_SCAN_MASK) ? clu_scan_beam[BEAM_W-1:0] :
      (clu_scanning ? sc_pick[FLAT_W-1:SLOT_IDX_W] : it_beam);

  genvar beam;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam
      wire clu_here;

      assign clu_here = (clu_sel_beam == beam);

      ovf_cluster_slots #(
          .N_BEAM      (N_BEAM),
          .N_CHAN      (N_CHAN),
          .N_DM        (N_DM),
          .STREAM_WORDS(STREAM_WORDS),
          .ENTRY_W     (ENTRY_W)
      ) u_slots (
          .clk(clk),
          .rst_n(rst_n),
          .test_en(test_en),
          .sl_gate_en(clu_beam_en_act[beam] | cfg_beam_en[beam] | (|clu_valid[beam*SLOTS+:SLOTS])),
          .sl_write(wb_write & clu_here),
          .sl_write_slot(wb_slot),
          .sl_write_data(wb_data),
          .sl_write_trig(wb_trig),
          .sl_trig_set(wb_trig_set & clu_here),
          .sl_trig_slot(wb_trig_slot),
          .sl_slots(clu_slots_all[beam*SLOTS*ENTRY_W+:SLOTS*ENTRY_W]),
          .sl_triggered(clu_trig_all[beam*SLOTS+:SLOTS])
      );
    end
  endgenerate

  assign v_slots = clu_slots_all[clu_sel_beam*SLOTS*ENTRY_W+:SLOTS*ENTRY_W];
  assign v_valid = clu_valid[clu_sel_beam*SLOTS+:SLOTS];
  assign v_trig  = clu_trig_all[clu_sel_beam*SLOTS+:SLOTS];

  // ==========================================================================
  // Creation order of every open cluster
  // ==========================================================================
  // older[i][j] is set when slot i was opened before slot j, over every beam.
  // A new cluster becomes younger than every other slot and a merge keeps
  // the oldest slot. The matrix therefore orders the open clusters by
  // creation.
  // It sits outside the clock gates because a new cluster in one beam
  // updates the rows of every beam.
  wire    [FLAT_W-1:0] wb_young_flat;
  integer              row;
  integer              col;

  assign wb_young_flat = {it_beam, wb_slot};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (row = 0; row < NS; row = row + 1) begin
        clu_older_row[row] <= {NS{1'b0}};
      end
    end else if (wb_young) begin
      for (row = 0; row < NS; row = row + 1) begin
        for (col = 0; col < NS; col = col + 1) begin
          if (row[FLAT_W-1:0] == wb_young_flat) begin
            clu_older_row[row][col] <= 1'b0;
          end else if (col[FLAT_W-1:0] == wb_young_flat) begin
            clu_older_row[row][col] <= 1'b1;
          end
        end
      end
    end
  end

  genvar flat_row;
  genvar sub_row;
  generate
    for (flat_row = 0; flat_row < NS; flat_row = flat_row + 1) begin : g_older
      assign clu_older[flat_row*NS+:NS] = clu_older_row[flat_row];
    end
    for (sub_row = 0; sub_row < SLOTS; sub_row = sub_row + 1) begin : g_sub
      wire [NS-1:0] v_row;
      assign v_row = clu_older_row[{clu_sel_beam, sub_row[SLOT_IDX_W-1:0]}];
      assign v_older[sub_row*SLOTS+:SLOTS] = v_row[clu_sel_beam*SLOTS+:SLOTS];
    end
  endgenerate

  // per-slot fields of the view
  wire [    RND_W-1:0] v_first  [0:SLOTS-1];
  wire [    RND_W-1:0] v_last   [0:SLOTS-1];
  wire [  DELAY_W-1:0] v_dmin   [0:SLOTS-1];
  wire [  DELAY_W-1:0] v_dmax   [0:SLOTS-1];
  wire [     SN_W-1:0] v_snr    [0:SLOTS-1];
  wire [    RES_W-1:0] v_res    [0:SLOTS-1];
  wire [    RND_W-1:0] v_prnd   [0:SLOTS-1];
  wire [MEMBERS_W-1:0] v_members[0:SLOTS-1];
  wire [    SLOTS-1:0] v_gap;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_view
      assign v_first[slot]   = v_slots[slot*ENTRY_W+F_FIRST+:RND_W];
      assign v_last[slot]    = v_slots[slot*ENTRY_W+F_LAST+:RND_W];
      assign v_dmin[slot]    = v_slots[slot*ENTRY_W+F_DMIN+:DELAY_W];
      assign v_dmax[slot]    = v_slots[slot*ENTRY_W+F_DMAX+:DELAY_W];
      assign v_snr[slot]     = v_slots[slot*ENTRY_W+F_SNR+:SN_W];
      assign v_res[slot]     = v_slots[slot*ENTRY_W+F_RES+:RES_W];
      assign v_prnd[slot]    = v_slots[slot*ENTRY_W+F_PRND+:RND_W];
      assign v_members[slot] = v_slots[slot*ENTRY_W+F_MEMBERS+:MEMBERS_W];
      assign v_gap[slot]     = v_slots[slot*ENTRY_W+F_GAP];
    end
  endgenerate

  // ==========================================================================
  // Compare: linking test and peak order between slots
  // ==========================================================================
  // Point rounds never decrease. A point therefore lies after the last round
  // of every open cluster, and only the far side of the time window needs a
  // test.
  reg  [      SLOTS-1:0] cm_hit;
  reg  [SLOTS*SLOTS-1:0] cm_beats;
  reg  [     TIME_W-1:0] cm_time;
  wire [      SLOTS-1:0] cm_hit_now;
  wire [SLOTS*SLOTS-1:0] cm_beats_now;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_link
      wire [RND_W-1:0] cm_since_last;
      wire [DELAY_W:0] cm_delay_hi;
      wire [DELAY_W:0] cm_max_hi;

      assign cm_since_last = it_rnd - v_last[slot];
      assign cm_delay_hi = {1'b0, it_delay} + {{(DELAY_W - 7) {1'b0}}, clu_link_d_act};
      assign cm_max_hi = {1'b0, v_dmax[slot]} + {{(DELAY_W - 7) {1'b0}}, clu_link_d_act};
      assign cm_hit_now[slot] = v_valid[slot] &
          (cm_since_last <= {{(RND_W - 8) {1'b0}}, clu_link_t_act}) &
          (cm_delay_hi >= {1'b0, v_dmin[slot]}) & ({1'b0, it_delay} <= cm_max_hi);
    end
  endgenerate

  // Slot i beats slot j on higher S/N, then on the earlier (round,
  // resolution), then on creation order.
  genvar other;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_row
      for (other = 0; other < SLOTS; other = other + 1) begin : g_col
        if (slot < other) begin : g_pair
          wire [RND_W-1:0] cm_round_gap;
          wire             cm_same_round;
          wire             cm_first_earlier;
          wire             cm_second_earlier;

          assign cm_round_gap = v_prnd[other] - v_prnd[slot];
          assign cm_same_round = (cm_round_gap == {RND_W{1'b0}});
          assign cm_first_earlier = cm_same_round ? (v_res[slot] < v_res[other]) :
              ~cm_round_gap[RND_W-1];
          assign cm_second_earlier = cm_same_round ? (v_res[other] < v_res[slot]) :
              cm_round_gap[RND_W-1];
          assign cm_beats_now[slot*SLOTS+other] = (v_snr[slot] > v_snr[other]) |
              ((v_snr[slot] == v_snr[other]) & (cm_first_earlier |
              (~cm_second_earlier & v_older[slot*SLOTS+other])));
          assign cm_beats_now[other*SLOTS+slot] = ~cm_beats_now[slot*SLOTS+other];
        end else if (slot == other) begin : g_self
          assign cm_beats_now[slot*SLOTS+other] = 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (clu_state == ST_COMPARE) begin
      cm_hit   <= cm_hit_now;
      cm_beats <= cm_beats_now;
      cm_time  <= dec_time;
    end
  end

  // ==========================================================================
  // Select: kept slot, best peak, victim, free slot, partial reductions
  // ==========================================================================
  reg     [  SLOTS-1:0] se_keep;
  reg     [  SLOTS-1:0] se_win;
  reg     [  SLOTS-1:0] se_victim;
  reg     [  SLOTS-1:0] se_free;
  reg                   se_any_hit;
  reg                   se_full;
  reg     [ PAIR_W-1:0] se_pair       [0:SLOTS/2-1];
  reg     [DELAY_W-1:0] se_dmin       [        0:1];
  reg     [DELAY_W-1:0] se_dmax       [        0:1];
  reg     [  SLOTS-1:0] se_win_now;
  reg     [  SLOTS-1:0] se_free_now;
  reg     [DELAY_W-1:0] se_lo         [  0:SLOTS-1];
  reg     [DELAY_W-1:0] se_hi         [  0:SLOTS-1];
  reg     [DELAY_W-1:0] se_lo4        [        0:3];
  reg     [DELAY_W-1:0] se_hi4        [        0:3];
  reg                   se_found;
  wire    [  SLOTS-1:0] se_keep_now;
  wire    [  SLOTS-1:0] se_victim_now;
  integer               i;
  integer               j;
  integer               pair;

  assign se_keep_now   = oldest_of(cm_hit, v_older);
  assign se_victim_now = oldest_of(v_valid, v_older);

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      se_win_now[i] = cm_hit[i];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (j != i && cm_hit[j] && !cm_beats[i*SLOTS+j]) begin
          se_win_now[i] = 1'b0;
        end
      end
      se_lo[i] = cm_hit[i] ? v_dmin[i] : {DELAY_W{1'b1}};
      se_hi[i] = cm_hit[i] ? v_dmax[i] : {DELAY_W{1'b0}};
    end
    se_free_now = {SLOTS{1'b0}};
    se_found    = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (!v_valid[i] && !se_found) begin
        se_free_now[i] = 1'b1;
        se_found       = 1'b1;
      end
    end
    for (i = 0; i < 4; i = i + 1) begin
      se_lo4[i] = (se_lo[2*i+1] < se_lo[2*i]) ? se_lo[2*i+1] : se_lo[2*i];
      se_hi4[i] = (se_hi[2*i+1] > se_hi[2*i]) ? se_hi[2*i+1] : se_hi[2*i];
    end
  end

  always @(posedge clk) begin
    if (clu_state == ST_SELECT) begin
      se_keep    <= se_keep_now;
      se_win     <= se_win_now;
      se_victim  <= se_victim_now;
      se_free    <= se_free_now;
      se_any_hit <= |cm_hit;
      se_full    <= &v_valid;
      for (pair = 0; pair < SLOTS / 2; pair = pair + 1) begin
        se_pair[pair] <= (cm_hit[2*pair] ? {1'b0, v_members[2*pair]} : {PAIR_W{1'b0}}) +
            (cm_hit[2*pair+1] ? {1'b0, v_members[2*pair+1]} : {PAIR_W{1'b0}});
      end
      se_dmin[0] <= (se_lo4[1] < se_lo4[0]) ? se_lo4[1] : se_lo4[0];
      se_dmin[1] <= (se_lo4[3] < se_lo4[2]) ? se_lo4[3] : se_lo4[2];
      se_dmax[0] <= (se_hi4[1] > se_hi4[0]) ? se_hi4[1] : se_hi4[0];
      se_dmax[1] <= (se_hi4[3] > se_hi4[2]) ? se_hi4[3] : se_hi4[2];
    end
  end

  // ==========================================================================
  // Merge: peak, extents, flags and member quads
  // ==========================================================================
  reg  [ PEAK_W-1:0] mg_peak;
  reg  [  RND_W-1:0] mg_first;
  reg  [DELAY_W-1:0] mg_dmin;
  reg  [DELAY_W-1:0] mg_dmax;
  reg                mg_gap;
  reg                mg_trig;
  reg  [ QUAD_W-1:0] mg_quad       [0:1];
  reg  [ PEAK_W-1:0] mg_win_peak;
  reg  [  RND_W-1:0] mg_keep_first;
  reg  [DELAY_W-1:0] mg_lo;
  reg  [DELAY_W-1:0] mg_hi;
  wire [ PEAK_W-1:0] mg_point_peak;
  wire               mg_point_wins;

  assign mg_point_peak = {cm_time, it_epoch, it_rnd, it_box, it_res, it_trial, it_snr};

  integer merge_slot;

  always @(*) begin
    mg_win_peak   = {PEAK_W{1'b0}};
    mg_keep_first = {RND_W{1'b0}};
    for (merge_slot = 0; merge_slot < SLOTS; merge_slot = merge_slot + 1) begin
      if (se_win[merge_slot]) begin
        mg_win_peak = mg_win_peak | v_slots[merge_slot*ENTRY_W+F_SNR+:PEAK_W];
      end
      if (se_keep[merge_slot]) begin
        mg_keep_first = mg_keep_first | v_first[merge_slot];
      end
    end
    mg_lo = (se_dmin[1] < se_dmin[0]) ? se_dmin[1] : se_dmin[0];
    mg_hi = (se_dmax[1] > se_dmax[0]) ? se_dmax[1] : se_dmax[0];
    if (it_delay < mg_lo) begin
      mg_lo = it_delay;
    end
    if (it_delay > mg_hi) begin
      mg_hi = it_delay;
    end
  end

  // a later point takes the peak only with strictly higher S/N
  assign mg_point_wins = ~se_any_hit | (it_snr > mg_win_peak[SN_W-1:0]);

  always @(posedge clk) begin
    if (clu_state == ST_MERGE) begin
      mg_peak    <= mg_point_wins ? mg_point_peak : mg_win_peak;
      mg_first   <= se_any_hit ? mg_keep_first : it_rnd;
      mg_dmin    <= mg_lo;
      mg_dmax    <= mg_hi;
      mg_gap     <= it_gap | (|(cm_hit & v_gap));
      mg_trig    <= |(cm_hit & v_trig);
      mg_quad[0] <= {1'b0, se_pair[0]} + {1'b0, se_pair[1]};
      mg_quad[1] <= {1'b0, se_pair[2]} + {1'b0, se_pair[3]};
    end
  end

  // ==========================================================================
  // Write-back
  // ==========================================================================
  wire [  TOTAL_W-1:0] wb_total;
  wire [MEMBERS_W-1:0] wb_members;
  wire [    SLOTS-1:0] wb_target;
  wire                 wb_early;

  assign wb_total   = {1'b0, mg_quad[0]} + {1'b0, mg_quad[1]} + 1'b1;
  assign wb_members = (|wb_total[TOTAL_W-1:MEMBERS_W]) ? MEMBERS_MAX : wb_total[MEMBERS_W-1:0];
  assign wb_early   = ~se_any_hit & se_full;
  assign wb_target  = se_any_hit ? se_keep : (se_full ? se_victim : se_free);
  assign wb_write   = (clu_state == ST_WRITE);
  assign wb_slot    = index_of(wb_target);
  assign wb_trig    = se_any_hit & mg_trig;
  assign wb_young   = wb_write & ~se_any_hit;
  assign wb_data    = {mg_gap, wb_members, mg_peak, mg_dmax, mg_dmin, it_rnd, mg_first};

  // ==========================================================================
  // Close and hold scan at an end marker
  // ==========================================================================
  // One cycle per beam marks the held peaks and the expired clusters. Then
  // every marked cluster of every beam is taken in creation order, held
  // peaks first: a pick cycle, a trigger or record cycle, and a record
  // cycle after a trigger at close. The next item waits for the scan, so
  // every point sees the table that the scan left.
  reg  [   NS-1:0] sc_hold;
  reg  [   NS-1:0] sc_close;
  reg              sc_pick_hold;
  wire [SLOTS-1:0] sc_hold_now;
  wire [SLOTS-1:0] sc_close_now;
  wire [   NS-1:0] sc_oldest_hold;
  wire [   NS-1:0] sc_oldest_close;
  wire [SLOTS-1:0] sc_pick_onehot;
  wire             sc_pick_needs_trig;
  wire             sc_last_beam;
  wire [      8:0] sc_close_after;

  assign sc_close_after = {1'b0, clu_link_t_act} + RES_LAG[8:0];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_scan
      wire [RND_W-1:0] sc_since_peak;
      wire [RND_W-1:0] sc_since_last;

      assign sc_since_peak = clu_newest - v_prnd[slot];
      assign sc_since_last = clu_newest - v_last[slot];
      assign sc_hold_now[slot] = v_valid[slot] & ~v_trig[slot] & (v_snr[slot] >= clu_trig_act) &
          (sc_since_peak >= {{(RND_W - 8) {1'b0}}, clu_hold_act});
      assign sc_close_now[slot] = v_valid[slot] &
          (sc_since_last > {{(RND_W - 9) {1'b0}}, sc_close_after});
      assign sc_pick_onehot[slot] = (sc_pick[SLOT_IDX_W-1:0] == slot);
    end
  endgenerate

  assign sc_oldest_hold = oldest_all(sc_hold, clu_older);
  assign sc_oldest_close = oldest_all(sc_close, clu_older);
  assign sc_pick_needs_trig = (|(sc_pick_onehot & ~v_trig)) &
      (v_snr[sc_pick[SLOT_IDX_W-1:0]] >= clu_trig_act);
  assign sc_last_beam = (clu_scan_beam == LAST_BEAM);

  // ==========================================================================
  // Emission selects
  // ==========================================================================
  wire [SLOTS-1:0] em_trg_sel;
  wire [SLOTS-1:0] em_rec_sel;
  wire             em_trg_fire;
  wire             em_rec_fire;
  wire             em_rec_early;
  wire             mg_victim_needs_trig;

  assign mg_victim_needs_trig = (|(se_victim & ~v_trig)) & (v_snr[index_of(
      se_victim
  )] >= clu_trig_act);

  assign em_trg_fire = ((clu_state == ST_MERGE) & wb_early & mg_victim_needs_trig) |
      ((clu_state == ST_SCAN_EMIT) & (sc_pick_hold | sc_pick_needs_trig));
  assign em_trg_sel = (clu_state == ST_MERGE) ? se_victim : sc_pick_onehot;

  assign em_rec_fire = ((clu_state == ST_WRITE) & wb_early) |
      ((clu_state == ST_SCAN_EMIT) & ~sc_pick_hold & ~sc_pick_needs_trig) |
      (clu_state == ST_SCAN_RECORD);
  assign em_rec_sel = (clu_state == ST_WRITE) ? se_victim : sc_pick_onehot;
  assign em_rec_early = (clu_state == ST_WRITE);

  assign wb_trig_set = em_trg_fire;
  assign wb_trig_slot = index_of(em_trg_sel);

  // ==========================================================================
  // Control state machine
  // ==========================================================================
  reg [3:0] clu_state_next;

  always @(*) begin
    clu_state_next = clu_state;
    case (clu_state)
      ST_IDLE, ST_WRITE, ST_RETIRE: begin
        if (!clu_fifo_valid) begin
          clu_state_next = ST_IDLE;
        end else if (!f_mark) begin
          clu_state_next = ST_COMPARE;
        end else begin
          clu_state_next = clu_new_epoch ? ST_RETIRE : ST_SCAN_MASK;
        end
      end
      ST_COMPARE:     clu_state_next = ST_SELECT;
      ST_SELECT:      clu_state_next = ST_MERGE;
      ST_MERGE:       clu_state_next = ST_WRITE;
      ST_SCAN_MASK:   clu_state_next = sc_last_beam ? ST_SCAN_PICK : ST_SCAN_MASK;
      ST_SCAN_PICK:   clu_state_next = ((|sc_hold) || (|sc_close)) ? ST_SCAN_EMIT : ST_RETIRE;
      ST_SCAN_EMIT: begin
        if (!sc_pick_hold && sc_pick_needs_trig) begin
          clu_state_next = ST_SCAN_RECORD;
        end else begin
          clu_state_next = ST_SCAN_PICK;
        end
      end
      ST_SCAN_RECORD: clu_state_next = ST_SCAN_PICK;
      default:        clu_state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clu_state     <= ST_IDLE;
      clu_scan_beam <= {SCAN_BEAM_W{1'b0}};
      sc_hold       <= {NS{1'b0}};
      sc_close      <= {NS{1'b0}};
      sc_pick       <= {FLAT_W{1'b0}};
      sc_pick_hold  <= 1'b0;
    end else begin
      clu_state <= clu_state_next;
      case (clu_state)
        ST_SCAN_MASK: begin
          sc_hold[clu_scan_beam[BEAM_W-1:0]*SLOTS+:SLOTS] <= sc_hold_now;
          sc_close[clu_scan_beam[BEAM_W-1:0]*SLOTS+:SLOTS] <= sc_close_now;
          clu_scan_beam <= clu_scan_beam + 1'b1;
        end
        ST_SCAN_PICK: begin
          sc_pick_hold <= |sc_hold;
          sc_pick      <= flat_index_of((|sc_hold) ? sc_oldest_hold : sc_oldest_close);
        end
        ST_SCAN_EMIT: begin
          if (sc_pick_hold) begin
            sc_hold[sc_pick] <= 1'b0;
          end else begin
            sc_close[sc_pick] <= 1'b0;
          end
        end
        default: begin
          if (clu_pop) begin
            clu_scan_beam <= {SCAN_BEAM_W{1'b0}};
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Valid bits (outside the clock gates)
  // ==========================================================================
  integer valid_beam;
  integer valid_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clu_valid <= {(N_BEAM * SLOTS) {1'b0}};
    end else begin
      for (valid_beam = 0; valid_beam < N_BEAM; valid_beam = valid_beam + 1) begin
        for (valid_slot = 0; valid_slot < SLOTS; valid_slot = valid_slot + 1) begin
          if (clu_sel_beam == valid_beam[BEAM_W-1:0]) begin
            if (wb_write && wb_target[valid_slot]) begin
              clu_valid[valid_beam*SLOTS+valid_slot] <= 1'b1;
            end else if (wb_write && se_any_hit && cm_hit[valid_slot]) begin
              clu_valid[valid_beam*SLOTS+valid_slot] <= 1'b0;
            end else if (em_rec_fire && !em_rec_early && em_rec_sel[valid_slot]) begin
              clu_valid[valid_beam*SLOTS+valid_slot] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Trigger and record outputs
  // ==========================================================================
  reg     [ ENTRY_W-1:0] em_trg_slot;
  reg     [ ENTRY_W-1:0] em_rec_slot;
  reg                    em_rec_trig;
  reg                    trg_valid;
  reg     [  BEAM_W-1:0] trg_beam;
  reg     [   RES_W-1:0] trg_res;
  reg     [    DM_W-1:0] trg_trial;
  reg     [ WIDTH_W-1:0] trg_width;
  reg     [    SN_W-1:0] trg_snr;
  reg     [  TIME_W-1:0] trg_time;
  reg                    rec_valid;
  reg     [RECORD_W-1:0] rec_data;
  reg     [        15:0] rec_seq;
  reg                    evt_point;
  reg                    evt_closed;
  reg                    evt_early;
  reg                    tag_retire;
  reg     [ EPOCH_W-1:0] epoch_done;
  wire    [   RND_W-1:0] em_rec_first;
  wire    [   RND_W-1:0] em_rec_last;
  wire    [   RND_W-1:0] em_rec_prnd;
  wire    [         7:0] em_rec_flags;

  integer                emit_slot;

  always @(*) begin
    em_trg_slot = {ENTRY_W{1'b0}};
    em_rec_slot = {ENTRY_W{1'b0}};
    em_rec_trig = 1'b0;
    for (emit_slot = 0; emit_slot < SLOTS; emit_slot = emit_slot + 1) begin
      if (em_trg_sel[emit_slot]) begin
        em_trg_slot = em_trg_slot | v_slots[emit_slot*ENTRY_W+:ENTRY_W];
      end
      if (em_rec_sel[emit_slot]) begin
        em_rec_slot = em_rec_slot | v_slots[emit_slot*ENTRY_W+:ENTRY_W];
        em_rec_trig = em_rec_trig | v_trig[emit_slot];
      end
    end
  end

  assign em_rec_first = em_rec_slot[F_FIRST+:RND_W];
  assign em_rec_last  = em_rec_slot[F_LAST+:RND_W];
  assign em_rec_prnd  = em_rec_slot[F_PRND+:RND_W];
  assign em_rec_flags = {4'd0, 1'b0, em_rec_trig, em_rec_early, em_rec_slot[F_GAP]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_valid  <= 1'b0;
      rec_valid  <= 1'b0;
      rec_seq    <= 16'd0;
      evt_point  <= 1'b0;
      evt_closed <= 1'b0;
      evt_early  <= 1'b0;
      tag_retire <= 1'b0;
      epoch_done <= {EPOCH_W{1'b0}};
    end else begin
      trg_valid  <= em_trg_fire;
      rec_valid  <= em_rec_fire;
      evt_point  <= (clu_state == ST_COMPARE);
      evt_closed <= em_rec_fire;
      evt_early  <= em_rec_fire & em_rec_early;
      tag_retire <= (clu_state == ST_RETIRE);
      if (em_rec_fire) begin
        rec_seq <= rec_seq + 1'b1;
      end
      if (clu_state == ST_RETIRE) begin
        epoch_done <= it_epoch;
      end
    end
  end

  always @(posedge clk) begin
    if (em_trg_fire) begin
      trg_beam  <= clu_sel_beam;
      trg_res   <= em_trg_slot[F_RES+:RES_W];
      trg_trial <= em_trg_slot[F_TRIAL+:DM_W];
      trg_width <= box_width(em_trg_slot[F_BOX+:BOX_W]);
      trg_snr   <= em_trg_slot[F_SNR+:SN_W];
      trg_time  <= em_trg_slot[F_TIME+:TIME_W];
    end
    if (em_rec_fire) begin
      rec_data <= {
        // word 3
        rec_seq,
        8'd0,
        {(8 - EPOCH_W) {1'b0}},
        em_rec_slot[F_EPOCH+:EPOCH_W],
        em_rec_slot[F_MEMBERS+:MEMBERS_W],
        // word 2
        sat16(
            em_rec_last - em_rec_prnd
        ),
        sat16(em_rec_prnd - em_rec_first),
        {(16 - DELAY_W) {1'b0}},
        em_rec_slot[F_DMAX+:DELAY_W],
        {(16 - DELAY_W) {1'b0}},
        em_rec_slot[F_DMIN+:DELAY_W],
        // word 1
        em_rec_flags,
        {(8 - BEAM_W) {1'b0}},
        clu_sel_beam,
        {(8 - WIDTH_W) {1'b0}},
        box_width(em_rec_slot[F_BOX+:BOX_W]),
        {(8 - RES_W) {1'b0}},
        em_rec_slot[F_RES+:RES_W],
        {(16 - DM_W) {1'b0}},
        em_rec_slot[F_TRIAL+:DM_W],
        em_rec_slot[F_SNR+:SN_W],
        // word 0
        em_rec_slot[F_TIME+:TIME_W]
      };
    end
  end

  assign clu_trg_valid  = trg_valid;
  assign clu_trg_beam   = trg_beam;
  assign clu_trg_res    = trg_res;
  assign clu_trg_trial  = trg_trial;
  assign clu_trg_width  = trg_width;
  assign clu_trg_snr    = trg_snr;
  assign clu_trg_time   = trg_time;
  assign clu_rec_valid  = rec_valid;
  assign clu_rec_data   = rec_data;
  assign clu_epoch      = epoch_done;
  assign clu_evt_point  = evt_point;
  assign clu_evt_closed = evt_closed;
  assign clu_evt_early  = evt_early;
  assign clu_tag_retire = tag_retire;

endmodule
