// ----------------------------------------------------------------------------
// ovf_cluster_merge.v: linking test, merge and slot write-back
// ----------------------------------------------------------------------------
module ovf_cluster_merge #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    mg_compare,
    mg_select,
    mg_merge,
    it_res,
    it_box,
    it_snr,
    it_rnd,
    it_epoch,
    it_gap,
    it_trial,
    it_run_lo,
    it_run_hi,
    it_amp,
    it_rnd_near,
    it_snr_near,
    it_reach,
    it_extent,
    it_delay,
    it_delay_hi,
    it_delay_box_hi,
    it_rnd_floor,
    it_link_key,
    it_link_key_box,
    it_box_len,
    dec_time,
    clu_trig_act,
    v_slots,
    v_valid,
    v_trig,
    v_older,
    mg_hit,
    mg_any_hit,
    mg_target,
    mg_target_slot,
    mg_victim_slot,
    mg_victim_slot_now,
    mg_early,
    mg_early_trig_now,
    mg_entry,
    mg_entry_trig
);

  `include "ovf_params.vh"
  `include "ovf_cluster_entry.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOTS = CLUSTER_SLOTS;
  localparam integer SLOT_IDX_W = $clog2(SLOTS);
  localparam integer DELAY_W = CLU_DELAY_W;
  localparam integer WIDE_W = CLU_BOX_LEN_W;
  localparam integer LOW_W = ((DELAY_W > WIDE_W) ? DELAY_W : WIDE_W) + 2;
  localparam integer MEMBERS_W = CLU_MEMBERS_W;
  localparam integer PAIR_W = MEMBERS_W + 1;
  localparam integer QUAD_W = MEMBERS_W + 2;
  localparam integer TOTAL_W = MEMBERS_W + 3;
  localparam integer ENTRY_W = CE_W;
  localparam integer KEY_W = RES_W + 1 + AMP_W;

  localparam [SN_W-1:0] SN_GATE = AMP_GATE[SN_W-1:0];

  localparam [MEMBERS_W-1:0] MEMBERS_MAX = {MEMBERS_W{1'b1}};

  input clk;
  input mg_compare;
  input mg_select;
  input mg_merge;
  input [RES_W-1:0] it_res;
  input [BOX_W-1:0] it_box;
  input [SN_W-1:0] it_snr;
  input [RND_W-1:0] it_rnd;
  input [EPOCH_W-1:0] it_epoch;
  input it_gap;
  input [DM_W-1:0] it_trial;
  input [DM_W-1:0] it_run_lo;
  input [DM_W-1:0] it_run_hi;
  input [AMP_W-1:0] it_amp;
  input [RND_W-1:0] it_rnd_near;
  input [SN_W-1:0] it_snr_near;
  input [CLU_REACH_W-1:0] it_reach;
  input [CLU_EXTENT_W-1:0] it_extent;
  input [CLU_DELAY_W-1:0] it_delay;
  input [CLU_DELAY_W:0] it_delay_hi;
  input [CLU_EXTENT_W:0] it_delay_box_hi;
  input [RND_W-1:0] it_rnd_floor;
  input [RND_W-1:0] it_link_key;
  input [RND_W-1:0] it_link_key_box;
  input [CLU_BOX_LEN_W-1:0] it_box_len;
  input [TIME_W-1:0] dec_time;
  input [SN_W-1:0] clu_trig_act;
  input [SLOTS*ENTRY_W-1:0] v_slots;
  input [SLOTS-1:0] v_valid;
  input [SLOTS-1:0] v_trig;
  input [SLOTS*SLOTS-1:0] v_older;
  output [SLOTS-1:0] mg_hit;
  output mg_any_hit;
  output [SLOTS-1:0] mg_target;
  output [SLOT_IDX_W-1:0] mg_target_slot;
  output [SLOT_IDX_W-1:0] mg_victim_slot;
  output [SLOT_IDX_W-1:0] mg_victim_slot_now;
  output mg_early;
  output mg_early_trig_now;
  output [ENTRY_W-1:0] mg_entry;
  output mg_entry_trig;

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

  // Rank key of the estimate choice. A point at or above AMP_GATE ranks by
  // amplitude and one below it by S/N. Within a resolution every point of the
  // first kind has the higher S/N, so it ranks above every point of the
  // second, and comparing the keys gives the pairwise rule.
  function [KEY_W-1:0] rank_key;
    input [RES_W-1:0] res;
    input [SN_W-1:0] snr;
    input [AMP_W-1:0] amp;
    begin
      if (snr >= SN_GATE) begin
        rank_key = {res, 1'b1, amp};
      end else begin
        rank_key = {res, 1'b0, {(AMP_W - SN_W) {1'b0}}, snr};
      end
    end
  endfunction

  // ==========================================================================
  // Slot fields
  // ==========================================================================
  wire [    RND_W-1:0] v_first      [0:SLOTS-1];
  wire [    RND_W-1:0] v_last       [0:SLOTS-1];
  wire [  DELAY_W-1:0] v_dmin       [0:SLOTS-1];
  wire [  DELAY_W-1:0] v_dmax       [0:SLOTS-1];
  wire [     SN_W-1:0] v_snr        [0:SLOTS-1];
  wire [    RES_W-1:0] v_res        [0:SLOTS-1];
  wire [    RND_W-1:0] v_prnd       [0:SLOTS-1];
  wire [    RND_W-1:0] v_pkey       [0:SLOTS-1];
  wire [    SLOTS-1:0] v_follow;
  wire [MEMBERS_W-1:0] v_members    [0:SLOTS-1];
  wire [    SLOTS-1:0] v_gap;
  wire [     SN_W-1:0] v_est_snr    [0:SLOTS-1];
  wire [    RES_W-1:0] v_est_res    [0:SLOTS-1];
  wire [    RND_W-1:0] v_est_rnd    [0:SLOTS-1];
  wire [     DM_W-1:0] v_est_rlo    [0:SLOTS-1];
  wire [     DM_W-1:0] v_est_rhi    [0:SLOTS-1];
  wire [    AMP_W-1:0] v_est_amp    [0:SLOTS-1];
  wire [    SLOTS-1:0] v_est_peak;
  wire [    SLOTS-1:0] v_est_bright;
  wire [    RND_W-1:0] v_lkey       [0:SLOTS-1];
  wire [   WIDE_W-1:0] v_wide       [0:SLOTS-1];
  wire [     DM_W-1:0] v_rlo        [0:SLOTS-1];
  wire [     DM_W-1:0] v_rhi        [0:SLOTS-1];
  wire [CE_PEAK_W-1:0] v_peak       [0:SLOTS-1];
  wire [ CE_EST_W-1:0] v_est        [0:SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_view
      assign v_first[slot]      = v_slots[slot*ENTRY_W+CE_FIRST+:RND_W];
      assign v_last[slot]       = v_slots[slot*ENTRY_W+CE_LAST+:RND_W];
      assign v_dmin[slot]       = v_slots[slot*ENTRY_W+CE_DMIN+:DELAY_W];
      assign v_dmax[slot]       = v_slots[slot*ENTRY_W+CE_DMAX+:DELAY_W];
      assign v_snr[slot]        = v_slots[slot*ENTRY_W+CE_SNR+:SN_W];
      assign v_res[slot]        = v_slots[slot*ENTRY_W+CE_RES+:RES_W];
      assign v_prnd[slot]       = v_slots[slot*ENTRY_W+CE_PRND+:RND_W];
      assign v_pkey[slot]       = v_slots[slot*ENTRY_W+CE_PKEY+:RND_W];
      assign v_follow[slot]     = v_slots[slot*ENTRY_W+CE_FOLLOW];
      assign v_members[slot]    = v_slots[slot*ENTRY_W+CE_MEMBERS+:MEMBERS_W];
      assign v_gap[slot]        = v_slots[slot*ENTRY_W+CE_GAP];
      assign v_est_snr[slot]    = v_slots[slot*ENTRY_W+CE_EST_SNR+:SN_W];
      assign v_est_res[slot]    = v_slots[slot*ENTRY_W+CE_EST_RES+:RES_W];
      assign v_est_rnd[slot]    = v_slots[slot*ENTRY_W+CE_EST_RND+:RND_W];
      assign v_est_rlo[slot]    = v_slots[slot*ENTRY_W+CE_EST_RLO+:DM_W];
      assign v_est_rhi[slot]    = v_slots[slot*ENTRY_W+CE_EST_RHI+:DM_W];
      assign v_est_amp[slot]    = v_slots[slot*ENTRY_W+CE_EST_AMP+:AMP_W];
      assign v_est_peak[slot]   = v_slots[slot*ENTRY_W+CE_EST_PEAK];
      assign v_est_bright[slot] = (v_est_snr[slot] >= SN_GATE);
      assign v_lkey[slot]       = v_slots[slot*ENTRY_W+CE_LKEY+:RND_W];
      assign v_wide[slot]       = v_slots[slot*ENTRY_W+CE_WIDE+:WIDE_W];
      assign v_rlo[slot]        = v_slots[slot*ENTRY_W+CE_RLO+:DM_W];
      assign v_rhi[slot]        = v_slots[slot*ENTRY_W+CE_RHI+:DM_W];
      assign v_peak[slot]       = v_slots[slot*ENTRY_W+CE_SNR+:CE_PEAK_W];
      assign v_est[slot]        = v_slots[slot*ENTRY_W+CE_EST+:CE_EST_W];
    end
  endgenerate

  // ==========================================================================
  // Compare: linking test and orders between slots
  // ==========================================================================
  // Point rounds never decrease. A point therefore lies after the last round
  // of every open cluster, and only the far side of the time window needs a
  // test.
  reg  [      SLOTS-1:0] cm_hit;
  reg                    cm_late;
  reg  [      RND_W-1:0] cm_key;
  wire [      SLOTS-1:0] cm_link_now;
  wire [      SLOTS-1:0] cm_late_now;
  wire [      SLOTS-1:0] cm_fresh_now;
  wire [      SLOTS-1:0] cm_spent_now;
  // only the one-hot winner is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SLOT_IDX_W-1:0] cm_spent_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      SLOTS-1:0] cm_spent_oldest;
  wire                   cm_follow_now;
  wire [      RND_W-1:0] cm_reach;
  wire [      RND_W-1:0] cm_extent;
  reg  [SLOTS*SLOTS-1:0] cm_beats;
  reg  [SLOTS*SLOTS-1:0] cm_est_rank;
  reg  [SLOTS*SLOTS-1:0] cm_est_above;
  reg  [      SLOTS-1:0] cm_est_over_point;
  reg  [      SLOTS-1:0] cm_est_above_point;
  reg  [     TIME_W-1:0] se_time;
  wire [      SLOTS-1:0] cm_hit_now;
  wire [SLOTS*SLOTS-1:0] cm_beats_now;
  wire [SLOTS*SLOTS-1:0] cm_est_rank_now;
  wire [SLOTS*SLOTS-1:0] cm_est_above_now;
  wire [      SLOTS-1:0] cm_est_over_point_now;
  wire [      SLOTS-1:0] cm_est_above_point_now;
  wire [      KEY_W-1:0] cm_est_key             [0:SLOTS-1];
  wire [      KEY_W-1:0] cm_point_key;

  assign cm_reach  = {{(RND_W - CLU_REACH_W) {1'b0}}, it_reach};
  assign cm_extent = {{(RND_W - CLU_EXTENT_W) {1'b0}}, it_extent};

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_link
      wire [RND_W-1:0] cm_last_margin;
      wire [RND_W-1:0] cm_wide;
      wire [LOW_W-1:0] cm_low_margin;
      wire [RND_W-1:0] cm_box_margin;
      wire [RND_W-1:0] cm_wide_margin;
      wire             cm_low_now;
      wire             cm_high_now;
      wire [RND_W-1:0] cm_peak_margin;
      wire [RND_W-1:0] cm_key_margin;

      // The round window holds when the last round L is at least R - LINK_T.
      // The delay window widens the span by K = min(b, W_C). It grows with K,
      // so each side holds when it holds for K = b and for K = W_C. The
      // point's keys already hold b, and W_C joins the others as a third
      // term. The upper side is a sign test of (R + LINK_DELAY + K - D) -
      // (L - DELAY_MAX), because R is never before L.
      assign cm_last_margin = v_last[slot] - it_rnd_floor;
      assign cm_wide = {{(RND_W - WIDE_W) {1'b0}}, v_wide[slot]};
      assign cm_low_margin = {{(LOW_W - DELAY_W - 1) {1'b0}}, it_delay_hi} +
          {{(LOW_W - WIDE_W) {1'b0}}, v_wide[slot]} - {{(LOW_W - DELAY_W) {1'b0}}, v_dmin[slot]};
      assign cm_box_margin = it_link_key_box - v_lkey[slot];
      assign cm_wide_margin = it_link_key + cm_wide - v_lkey[slot];
      assign cm_low_now = (it_delay_box_hi >= {2'b00, v_dmin[slot]}) & ~cm_low_margin[LOW_W-1];
      assign cm_high_now = ~cm_box_margin[RND_W-1] & ~cm_wide_margin[RND_W-1];
      assign cm_link_now[slot] = v_valid[slot] & ~cm_last_margin[RND_W-1] & cm_low_now &
          cm_high_now;

      // The box starts after the peak round P when P + reach - R is negative,
      // and after P + D - D_P when (P - D_P) + extent - R is negative.
      assign cm_peak_margin = v_prnd[slot] + cm_reach - it_rnd;
      assign cm_key_margin = v_pkey[slot] + cm_extent - it_rnd;
      assign cm_late_now[slot] = v_trig[slot] & cm_peak_margin[RND_W-1] & cm_key_margin[RND_W-1];
    end
  endgenerate

  // joining rules over the linked clusters
  assign cm_fresh_now  = cm_link_now & ~cm_late_now & ~v_trig;
  assign cm_spent_now  = cm_link_now & ~cm_late_now & v_trig;
  assign cm_follow_now = |(cm_fresh_now & v_follow);

  ovf_oldest #(
      .N(SLOTS)
  ) u_spent (
      .ol_mask  (cm_spent_now),
      .ol_older (v_older),
      .ol_oldest(cm_spent_oldest),
      .ol_index (cm_spent_index)
  );

  assign cm_hit_now = cm_follow_now ? cm_fresh_now : (cm_fresh_now | cm_spent_oldest);

  // Slot i beats slot j on higher S/N, then on the earlier (round,
  // resolution), then on creation order. Estimate i ranks before estimate j
  // on the higher rank key, then on creation order, and lies above it on the
  // higher key alone. Against the point, an estimate ranks first unless the
  // point's key is higher.
  genvar other;
  assign cm_point_key = rank_key(it_res, it_snr, it_amp);

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_row
      assign cm_est_key[slot] = rank_key(v_est_res[slot], v_est_snr[slot], v_est_amp[slot]);
      assign cm_est_over_point_now[slot] = (cm_est_key[slot] >= cm_point_key);
      assign cm_est_above_point_now[slot] = (cm_est_key[slot] > cm_point_key);

      for (other = 0; other < SLOTS; other = other + 1) begin : g_col
        if (slot < other) begin : g_pair
          wire [RND_W-1:0] cm_round_gap;
          wire             cm_same_round;
          wire             cm_first_earlier;
          wire             cm_second_earlier;
          wire             cm_pair_beats;
          wire             cm_pair_above;
          wire             cm_pair_level;
          wire             cm_pair_rank;

          assign cm_round_gap = v_prnd[other] - v_prnd[slot];
          assign cm_same_round = (cm_round_gap == {RND_W{1'b0}});
          assign cm_first_earlier = cm_same_round ? (v_res[slot] < v_res[other]) :
              ~cm_round_gap[RND_W-1];
          assign cm_second_earlier = cm_same_round ? (v_res[other] < v_res[slot]) :
              cm_round_gap[RND_W-1];
          assign cm_pair_beats = (v_snr[slot] > v_snr[other]) |
              ((v_snr[slot] == v_snr[other]) & (cm_first_earlier |
              (~cm_second_earlier & v_older[slot*SLOTS+other])));
          assign cm_pair_above = (cm_est_key[slot] > cm_est_key[other]);
          assign cm_pair_level = (cm_est_key[slot] == cm_est_key[other]);
          assign cm_pair_rank = cm_pair_above | (cm_pair_level & v_older[slot*SLOTS+other]);
          assign cm_beats_now[slot*SLOTS+other] = cm_pair_beats;
          assign cm_beats_now[other*SLOTS+slot] = ~cm_pair_beats;
          assign cm_est_rank_now[slot*SLOTS+other] = cm_pair_rank;
          assign cm_est_rank_now[other*SLOTS+slot] = ~cm_pair_rank;
          assign cm_est_above_now[slot*SLOTS+other] = cm_pair_above;
          assign cm_est_above_now[other*SLOTS+slot] = ~cm_pair_above & ~cm_pair_level;
        end else if (slot == other) begin : g_self
          assign cm_beats_now[slot*SLOTS+other] = 1'b1;
          assign cm_est_rank_now[slot*SLOTS+other] = 1'b1;
          assign cm_est_above_now[slot*SLOTS+other] = 1'b0;
        end
      end
    end
  endgenerate

  // An estimate lies beside the point when it has the point's resolution,
  // lies at most 2^res rounds back and is within a thirty-second of the S/N
  // of whichever of the two becomes the estimate.
  reg  [SLOTS-1:0] cm_beside_point;
  reg  [SLOTS-1:0] cm_point_beside;
  wire [SLOTS-1:0] cm_near_now;
  wire [SLOTS-1:0] cm_beside_point_now;
  wire [SLOTS-1:0] cm_point_beside_now;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_beside
      wire [RND_W-1:0] cm_near_margin;
      wire [ SN_W-1:0] cm_est_near;

      assign cm_near_margin = v_est_rnd[slot] - it_rnd_near;
      assign cm_est_near = v_est_snr[slot] - (v_est_snr[slot] >> 5);
      assign cm_near_now[slot] = (v_est_res[slot] == it_res) & ~cm_near_margin[RND_W-1];
      assign cm_beside_point_now[slot] = cm_near_now[slot] & (v_est_snr[slot] >= it_snr_near);
      assign cm_point_beside_now[slot] = cm_near_now[slot] & (it_snr >= cm_est_near);
    end
  endgenerate

  always @(posedge clk) begin
    if (mg_compare) begin
      cm_beside_point    <= cm_beside_point_now;
      cm_point_beside    <= cm_point_beside_now;
      cm_hit             <= cm_hit_now;
      cm_late            <= |(cm_link_now & cm_late_now);
      cm_key             <= it_rnd - {{(RND_W - DELAY_W) {1'b0}}, it_delay};
      cm_beats           <= cm_beats_now;
      cm_est_rank        <= cm_est_rank_now;
      cm_est_above       <= cm_est_above_now;
      cm_est_over_point  <= cm_est_over_point_now;
      cm_est_above_point <= cm_est_above_point_now;
    end
  end

  // ==========================================================================
  // Select: kept slot or victim, best peak, free slot, partial reductions
  // ==========================================================================
  // The kept slot is the oldest joined cluster. With no join the same search
  // over the whole table gives the victim of an early close.
  reg     [     SLOTS-1:0] se_pick;
  reg     [SLOT_IDX_W-1:0] se_pick_slot;
  reg     [     SLOTS-1:0] se_win;
  reg     [SLOT_IDX_W-1:0] se_win_slot;
  reg     [     SLOTS-1:0] se_free;
  reg                      se_any_hit;
  reg                      se_full;
  reg                      se_point_wins;
  reg     [      SN_W-1:0] se_floor;
  reg     [     SLOTS-1:0] se_above_peak;
  reg                      se_point_above_peak;
  reg                      se_peak_held;
  reg     [    PAIR_W-1:0] se_pair             [0:SLOTS/2-1];
  reg     [   DELAY_W-1:0] se_dmin             [        0:1];
  reg     [   DELAY_W-1:0] se_dmax             [        0:1];
  reg     [   DELAY_W-1:0] se_lo               [  0:SLOTS-1];
  reg     [   DELAY_W-1:0] se_hi               [  0:SLOTS-1];
  reg     [   DELAY_W-1:0] se_lo4              [        0:3];
  reg     [   DELAY_W-1:0] se_hi4              [        0:3];
  reg     [    WIDE_W-1:0] se_wide             [        0:1];
  reg     [    WIDE_W-1:0] se_wd               [  0:SLOTS-1];
  reg     [    WIDE_W-1:0] se_wd4              [        0:3];
  wire    [     SLOTS-1:0] se_pick_mask;
  wire    [     SLOTS-1:0] se_pick_now;
  wire    [SLOT_IDX_W-1:0] se_pick_index;
  wire    [     SLOTS-1:0] se_win_now;
  wire    [     SLOTS-1:0] se_free_now;
  wire    [SLOT_IDX_W-1:0] se_win_index;
  wire                     se_point_wins_now;
  wire    [      SN_W-1:0] se_peak_snr_now;
  wire    [     SLOTS-1:0] se_above_win_now;
  integer                  i;
  integer                  pair;

  assign se_pick_mask = (|cm_hit) ? cm_hit : v_valid;
  assign se_free_now  = ~v_valid & (v_valid + 1'b1);

  ovf_oldest #(
      .N(SLOTS)
  ) u_pick (
      .ol_mask  (se_pick_mask),
      .ol_older (v_older),
      .ol_oldest(se_pick_now),
      .ol_index (se_pick_index)
  );

  // the joined peak that beats every other, with the beats order as the age
  ovf_oldest #(
      .N(SLOTS)
  ) u_win (
      .ol_mask  (cm_hit),
      .ol_older (cm_beats),
      .ol_oldest(se_win_now),
      .ol_index (se_win_index)
  );

  // An early close in MERGE triggers the victim when it crossed the trigger
  // threshold and has not triggered yet. The test is made here, a cycle
  // ahead, so that the slot's trigger strobe can be registered.
  wire [SLOTS-1:0] se_victim_ready;
  wire             se_early_now;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_victim
      assign se_victim_ready[slot] = ~v_trig[slot] & (v_snr[slot] >= clu_trig_act);
    end
  endgenerate

  assign se_early_now = ~(|cm_hit) & (&v_valid);

  // A later point takes the peak only with strictly higher S/N. The estimate
  // floor is the merged peak's S/N less a quarter, rounded so that it never
  // exceeds that S/N.
  assign se_point_wins_now = ~(|cm_hit) | (it_snr > v_snr[se_win_index]);
  assign se_peak_snr_now = se_point_wins_now ? it_snr : v_snr[se_win_index];

  // The merged peak is the first candidate of the estimate choice. It is the
  // point, or the estimate of the slot that held it when that slot's peak
  // flag is set. Otherwise that slot's estimate lies above the peak and
  // qualifies, so the peak is never chosen. The candidates that lie above the
  // peak are found here from the compare's orders.
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_above
      assign se_above_win_now[slot] = |(cm_est_above[slot*SLOTS+:SLOTS] & se_win_now);
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      se_lo[i] = cm_hit[i] ? v_dmin[i] : {DELAY_W{1'b1}};
      se_hi[i] = cm_hit[i] ? v_dmax[i] : {DELAY_W{1'b0}};
      se_wd[i] = cm_hit[i] ? v_wide[i] : {WIDE_W{1'b0}};
    end
    for (i = 0; i < 4; i = i + 1) begin
      se_lo4[i] = (se_lo[2*i+1] < se_lo[2*i]) ? se_lo[2*i+1] : se_lo[2*i];
      se_hi4[i] = (se_hi[2*i+1] > se_hi[2*i]) ? se_hi[2*i+1] : se_hi[2*i];
      se_wd4[i] = (se_wd[2*i+1] > se_wd[2*i]) ? se_wd[2*i+1] : se_wd[2*i];
    end
  end

  always @(posedge clk) begin
    if (mg_select) begin
      se_pick             <= se_pick_now;
      se_pick_slot        <= se_pick_index;
      se_win              <= se_win_now;
      se_win_slot         <= se_win_index;
      se_free             <= se_free_now;
      se_any_hit          <= |cm_hit;
      se_full             <= &v_valid;
      se_point_wins       <= se_point_wins_now;
      se_floor            <= se_peak_snr_now - (se_peak_snr_now >> EST_SHIFT);
      se_time             <= dec_time;
      se_above_peak       <= se_point_wins_now ? cm_est_above_point : se_above_win_now;
      se_point_above_peak <= ~se_point_wins_now & ~(|(se_win_now & cm_est_over_point));
      se_peak_held        <= se_point_wins_now | (|(se_win_now & v_est_peak));
      for (pair = 0; pair < SLOTS / 2; pair = pair + 1) begin
        se_pair[pair] <= (cm_hit[2*pair] ? {1'b0, v_members[2*pair]} : {PAIR_W{1'b0}}) +
            (cm_hit[2*pair+1] ? {1'b0, v_members[2*pair+1]} : {PAIR_W{1'b0}});
      end
      se_dmin[0] <= (se_lo4[1] < se_lo4[0]) ? se_lo4[1] : se_lo4[0];
      se_dmin[1] <= (se_lo4[3] < se_lo4[2]) ? se_lo4[3] : se_lo4[2];
      se_dmax[0] <= (se_hi4[1] > se_hi4[0]) ? se_hi4[1] : se_hi4[0];
      se_dmax[1] <= (se_hi4[3] > se_hi4[2]) ? se_hi4[3] : se_hi4[2];
      se_wide[0] <= (se_wd4[1] > se_wd4[0]) ? se_wd4[1] : se_wd4[0];
      se_wide[1] <= (se_wd4[3] > se_wd4[2]) ? se_wd4[3] : se_wd4[2];
    end
  end

  // ==========================================================================
  // Ridge ends
  // ==========================================================================
  // With the point as the estimate, the ridge ends are the point's run ends
  // widened by the own run of every joined estimate beside it, reduced here
  // over pairs of slots and finished in MERGE. With a joined estimate, they
  // are that slot's ends, widened by the point's when the point lies beside
  // it. An estimate at or above AMP_GATE takes its own run alone.
  reg     [DM_W-1:0] se_ridge_lo[      0:1];
  reg     [DM_W-1:0] se_ridge_hi[      0:1];
  reg     [DM_W-1:0] se_slot_lo [0:SLOTS-1];
  reg     [DM_W-1:0] se_slot_hi [0:SLOTS-1];
  reg     [DM_W-1:0] rg_lo      [0:SLOTS-1];
  reg     [DM_W-1:0] rg_hi      [0:SLOTS-1];
  reg     [DM_W-1:0] rg_lo4     [      0:3];
  reg     [DM_W-1:0] rg_hi4     [      0:3];
  integer            ridge;
  integer            ridge_slot;

  always @(*) begin
    for (ridge = 0; ridge < SLOTS; ridge = ridge + 1) begin
      rg_lo[ridge] = (cm_hit[ridge] & cm_beside_point[ridge]) ? v_est_rlo[ridge] : {DM_W{1'b1}};
      rg_hi[ridge] = (cm_hit[ridge] & cm_beside_point[ridge]) ? v_est_rhi[ridge] : {DM_W{1'b0}};
    end
    for (ridge = 0; ridge < 4; ridge = ridge + 1) begin
      rg_lo4[ridge] = (rg_lo[2*ridge+1] < rg_lo[2*ridge]) ? rg_lo[2*ridge+1] : rg_lo[2*ridge];
      rg_hi4[ridge] = (rg_hi[2*ridge+1] > rg_hi[2*ridge]) ? rg_hi[2*ridge+1] : rg_hi[2*ridge];
    end
  end

  always @(posedge clk) begin
    if (mg_select) begin
      se_ridge_lo[0] <= (rg_lo4[1] < rg_lo4[0]) ? rg_lo4[1] : rg_lo4[0];
      se_ridge_lo[1] <= (rg_lo4[3] < rg_lo4[2]) ? rg_lo4[3] : rg_lo4[2];
      se_ridge_hi[0] <= (rg_hi4[1] > rg_hi4[0]) ? rg_hi4[1] : rg_hi4[0];
      se_ridge_hi[1] <= (rg_hi4[3] > rg_hi4[2]) ? rg_hi4[3] : rg_hi4[2];
      for (ridge_slot = 0; ridge_slot < SLOTS; ridge_slot = ridge_slot + 1) begin
        if (v_est_bright[ridge_slot]) begin
          se_slot_lo[ridge_slot] <= v_est_rlo[ridge_slot];
          se_slot_hi[ridge_slot] <= v_est_rhi[ridge_slot];
        end else begin
          se_slot_lo[ridge_slot] <= (cm_point_beside[ridge_slot] &
              (it_run_lo < v_rlo[ridge_slot])) ? it_run_lo : v_rlo[ridge_slot];
          se_slot_hi[ridge_slot] <= (cm_point_beside[ridge_slot] &
              (it_run_hi > v_rhi[ridge_slot])) ? it_run_hi : v_rhi[ridge_slot];
        end
      end
    end
  end

  // ==========================================================================
  // Estimate point
  // ==========================================================================
  // The estimate is the merged peak when the peak is the point or its slot's
  // estimate and no candidate at or above the floor lies above it. Otherwise
  // it is the best-ranked of the joined estimates and the point among those
  // at or above the floor. The written slot's peak flag tells whether its
  // estimate is its peak.
  wire [     SLOTS-1:0] es_qualified;
  // only the index of the winner is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SLOTS-1:0] es_best;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_IDX_W-1:0] es_best_index;
  wire                  es_any;
  wire                  es_point_qualified;
  wire                  es_point_best;
  wire                  es_above_peak;
  wire                  es_keep_peak;
  wire                  es_take_point;
  wire [SLOT_IDX_W-1:0] es_slot;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_qualify
      assign es_qualified[slot] = cm_hit[slot] & (v_est_snr[slot] >= se_floor);
    end
  endgenerate

  ovf_oldest #(
      .N(SLOTS)
  ) u_est (
      .ol_mask  (es_qualified),
      .ol_older (cm_est_rank),
      .ol_oldest(es_best),
      .ol_index (es_best_index)
  );

  assign es_any = |es_qualified;
  assign es_point_qualified = (it_snr >= se_floor);
  assign es_point_best = es_point_qualified & (~es_any | ~cm_est_over_point[es_best_index]);
  assign es_above_peak = (|(es_qualified & se_above_peak)) |
      (es_point_qualified & se_point_above_peak);
  assign es_keep_peak = se_peak_held & ~es_above_peak;
  assign es_take_point = es_keep_peak ? se_point_wins : es_point_best;
  assign es_slot = es_keep_peak ? se_win_slot : es_best_index;

  // ==========================================================================
  // Merge: peak, estimate, extents, flags and member quads
  // ==========================================================================
  reg  [ CE_PEAK_W-1:0] mg_peak;
  reg  [  CE_EST_W-1:0] mg_est;
  reg  [     AMP_W-1:0] mg_est_amp;
  reg                   mg_est_peak;
  reg  [     RND_W-1:0] mg_first;
  reg  [   DELAY_W-1:0] mg_dmin;
  reg  [   DELAY_W-1:0] mg_dmax;
  reg                   mg_gap;
  reg                   mg_trig;
  reg                   mg_follow;
  reg  [      DM_W-1:0] mg_rlo;
  reg  [      DM_W-1:0] mg_rhi;
  reg  [      DM_W-1:0] mg_point_lo;
  reg  [      DM_W-1:0] mg_point_hi;
  reg  [    QUAD_W-1:0] mg_quad       [0:1];
  reg  [ CE_PEAK_W-1:0] mg_win_peak;
  reg  [     RND_W-1:0] mg_keep_first;
  reg  [   DELAY_W-1:0] mg_lo;
  reg  [   DELAY_W-1:0] mg_hi;
  reg  [    WIDE_W-1:0] mg_wide;
  reg  [    WIDE_W-1:0] mg_widest;
  wire [ CE_PEAK_W-1:0] mg_point_peak;
  wire [  CE_EST_W-1:0] mg_point_est;
  wire [SLOT_IDX_W-1:0] mg_win_index;
  wire [SLOT_IDX_W-1:0] mg_pick_index;

  assign mg_point_peak = {cm_key, it_rnd, it_res, it_snr};
  assign mg_point_est = {
    it_run_hi, it_run_lo, se_time, it_epoch, it_rnd, it_box, it_res, it_trial, it_snr
  };
  assign mg_win_index = se_win_slot;
  assign mg_pick_index = se_pick_slot;

  always @(*) begin
    mg_win_peak = (|se_win) ? v_peak[mg_win_index] : {CE_PEAK_W{1'b0}};
    mg_keep_first = (|se_pick) ? v_first[mg_pick_index] : {RND_W{1'b0}};
    mg_lo = (se_dmin[1] < se_dmin[0]) ? se_dmin[1] : se_dmin[0];
    mg_hi = (se_dmax[1] > se_dmax[0]) ? se_dmax[1] : se_dmax[0];
    if (it_delay < mg_lo) begin
      mg_lo = it_delay;
    end
    if (it_delay > mg_hi) begin
      mg_hi = it_delay;
    end
    mg_widest = (se_wide[1] > se_wide[0]) ? se_wide[1] : se_wide[0];
    if (it_box_len > mg_widest) begin
      mg_widest = it_box_len;
    end
    mg_point_lo = (se_ridge_lo[1] < se_ridge_lo[0]) ? se_ridge_lo[1] : se_ridge_lo[0];
    mg_point_hi = (se_ridge_hi[1] > se_ridge_hi[0]) ? se_ridge_hi[1] : se_ridge_hi[0];
    if (it_run_lo < mg_point_lo) begin
      mg_point_lo = it_run_lo;
    end
    if (it_run_hi > mg_point_hi) begin
      mg_point_hi = it_run_hi;
    end
    // a bright point keeps its own run
    if (it_snr >= SN_GATE) begin
      mg_point_lo = it_run_lo;
      mg_point_hi = it_run_hi;
    end
  end

  always @(posedge clk) begin
    if (mg_merge) begin
      mg_peak     <= se_point_wins ? mg_point_peak : mg_win_peak;
      mg_est      <= es_take_point ? mg_point_est : v_est[es_slot];
      mg_est_amp  <= es_take_point ? it_amp : v_est_amp[es_slot];
      mg_est_peak <= es_keep_peak;
      mg_rlo      <= es_take_point ? mg_point_lo : se_slot_lo[es_slot];
      mg_rhi      <= es_take_point ? mg_point_hi : se_slot_hi[es_slot];
      mg_first    <= se_any_hit ? mg_keep_first : it_rnd;
      mg_dmin     <= mg_lo;
      mg_dmax     <= mg_hi;
      mg_wide     <= mg_widest;
      mg_gap      <= it_gap | (|(cm_hit & v_gap));
      mg_trig     <= |(cm_hit & v_trig);
      mg_follow   <= cm_late | (|(cm_hit & v_follow));
      mg_quad[0]  <= {1'b0, se_pair[0]} + {1'b0, se_pair[1]};
      mg_quad[1]  <= {1'b0, se_pair[2]} + {1'b0, se_pair[3]};
    end
  end

  // ==========================================================================
  // Write-back
  // ==========================================================================
  wire [  TOTAL_W-1:0] wb_total;
  wire [MEMBERS_W-1:0] wb_members;

  assign wb_total = {1'b0, mg_quad[0]} + {1'b0, mg_quad[1]} + 1'b1;
  assign wb_members = (|wb_total[TOTAL_W-1:MEMBERS_W]) ? MEMBERS_MAX : wb_total[MEMBERS_W-1:0];

  assign mg_hit = cm_hit;
  assign mg_any_hit = se_any_hit;
  assign mg_victim_slot = se_pick_slot;
  assign mg_victim_slot_now = se_pick_index;
  assign mg_target_slot = (se_any_hit | se_full) ? se_pick_slot : index_of(se_free);
  assign mg_early = ~se_any_hit & se_full;
  assign mg_target = (se_any_hit | se_full) ? se_pick : se_free;
  // Reported trial. A ridge that reaches an end of the trial range reports
  // the estimate's own trial, and the halving drops the lowest bit of the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DM_W:0] wb_ridge_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DM_W-1:0] wb_trial;

  // link key of the merged cluster, its last round (the point's) less DELAY_MAX
  wire [RND_W-1:0] wb_link_key;

  assign wb_link_key = it_rnd - {{(RND_W - DELAY_W) {1'b0}}, mg_dmax};

  assign wb_ridge_sum = {1'b0, mg_rlo} + {1'b0, mg_rhi};
  assign wb_trial = ((mg_rlo == {DM_W{1'b0}}) | (&mg_rhi)) ? mg_est[CE_EST_TRIAL-CE_EST+:DM_W] :
      wb_ridge_sum[DM_W:1];

  assign mg_entry = {
    mg_est_peak,
    mg_est_amp,
    mg_wide,
    wb_link_key,
    wb_trial,
    mg_rhi,
    mg_rlo,
    mg_follow,
    mg_gap,
    wb_members,
    mg_est,
    mg_peak,
    mg_dmax,
    mg_dmin,
    it_rnd,
    mg_first
  };
  assign mg_entry_trig = se_any_hit & mg_trig;
  assign mg_early_trig_now = se_early_now & (|se_pick_now) & se_victim_ready[se_pick_index];

endmodule
