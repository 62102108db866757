// ----------------------------------------------------------------------------
// ovf_cluster_chk.sv: clusterer handshake, sequencing and output assertions
// ----------------------------------------------------------------------------
module ovf_cluster_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    pk_valid,
    pk_ready,
    pk_mark,
    pk_beam,
    pk_trial,
    pk_snr,
    pk_rnd,
    pk_epoch,
    pk_amp,
    clu_trg_valid,
    clu_trg_width,
    clu_rec_valid,
    clu_rec_data,
    clu_tag_retire,
    clu_state,
    clu_pop,
    f_mark,
    f_rnd,
    clu_newest,
    it_rnd,
    it_res,
    it_snr,
    it_trial,
    it_amp,
    it_box_len,
    wb_write,
    mg_entry,
    clu_sel_beam,
    clu_valid,
    clu_beam_en_act,
    cfg_beam_en,
    it_beam,
    clu_scan_beam,
    sc_pick,
    sc_pick_hold,
    sc_needs,
    clu_trig_act,
    v_slots,
    v_trig,
    se_pick,
    cm_hit,
    mg_victim_slot,
    mg_target_slot,
    mg_early,
    mg_any_hit,
    clu_pop_slot,
    clu_sel_onehot,
    clu_view,
    em_select,
    em_trg_fire,
    em_rec_fire,
    wb_write_strobe,
    wb_young_strobe,
    wb_trig_strobe
);

  `include "ovf_params.vh"
  `include "ovf_cluster_entry.vh"

  localparam integer SLOTS = CLUSTER_SLOTS;
  localparam integer SLOT_IDX_W = $clog2(SLOTS);
  localparam integer NS = N_BEAM * SLOTS;
  localparam integer FLAT_W = BEAM_W + SLOT_IDX_W;
  localparam integer ENTRY_W = CE_W;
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
  // one cycle per beam, a hold trigger and a close of every slot, the last
  // pick and the retire
  localparam integer SCAN_MAX = N_BEAM + 5 * N_BEAM * SLOTS + 2;

  input logic clk;
  input logic rst_n;
  input logic pk_valid;
  input logic pk_ready;
  input logic pk_mark;
  input logic [BEAM_W-1:0] pk_beam;
  input logic [DM_W-1:0] pk_trial;
  input logic [SN_W-1:0] pk_snr;
  input logic [RND_W-1:0] pk_rnd;
  input logic [EPOCH_W-1:0] pk_epoch;
  input logic [AMP_W-1:0] pk_amp;
  input logic clu_trg_valid;
  input logic [WIDTH_W-1:0] clu_trg_width;
  input logic clu_rec_valid;
  input logic [RECORD_W-1:0] clu_rec_data;
  input logic clu_tag_retire;
  input logic [3:0] clu_state;
  input logic clu_pop;
  input logic f_mark;
  input logic [RND_W-1:0] f_rnd;
  input logic [RND_W-1:0] clu_newest;
  input logic [RND_W-1:0] it_rnd;
  input logic [RES_W-1:0] it_res;
  input logic [SN_W-1:0] it_snr;
  input logic [DM_W-1:0] it_trial;
  input logic [AMP_W-1:0] it_amp;
  input logic [CLU_BOX_LEN_W-1:0] it_box_len;
  input logic wb_write;
  input logic [ENTRY_W-1:0] mg_entry;
  input logic [BEAM_W-1:0] clu_sel_beam;
  input logic [N_BEAM*SLOTS-1:0] clu_valid;
  input logic [N_BEAM-1:0] clu_beam_en_act;
  input logic [31:0] cfg_beam_en;
  input logic [BEAM_W-1:0] it_beam;
  input logic [BEAM_W:0] clu_scan_beam;
  input logic [FLAT_W-1:0] sc_pick;
  input logic sc_pick_hold;
  input logic [NS-1:0] sc_needs;
  input logic [SN_W-1:0] clu_trig_act;
  input logic [SLOTS*ENTRY_W-1:0] v_slots;
  input logic [SLOTS-1:0] v_trig;
  input logic [SLOTS-1:0] se_pick;
  input logic [SLOTS-1:0] cm_hit;
  input logic [SLOT_IDX_W-1:0] mg_victim_slot;
  input logic [SLOT_IDX_W-1:0] mg_target_slot;
  input logic mg_early;
  input logic mg_any_hit;
  input logic clu_pop_slot;
  input logic [N_BEAM-1:0] clu_sel_onehot;
  input logic [8*NS-1:0] clu_view;
  input logic [NS-1:0] em_select;
  input logic em_trg_fire;
  input logic em_rec_fire;
  input logic [NS-1:0] wb_write_strobe;
  input logic [NS-1:0] wb_young_strobe;
  input logic [NS-1:0] wb_trig_strobe;

  // Armed from the first reset
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .armed     (armed)
  );

  logic              scanning;
  int                scan_cycles;
  logic [ RND_W-1:0] round_step;
  logic              marker_seen;
  logic [N_BEAM-1:0] pending_en;
  logic [  SN_W-1:0] peak_snr;
  logic [  SN_W-1:0] est_snr;
  logic [ RES_W-1:0] peak_res;
  logic [ RES_W-1:0] est_res;

  assign peak_snr = mg_entry[CE_SNR+:SN_W];
  assign est_snr = mg_entry[CE_EST_SNR+:SN_W];
  assign peak_res = mg_entry[CE_RES+:RES_W];
  assign est_res = mg_entry[CE_EST_RES+:RES_W];

  assign pending_en = cfg_beam_en[N_BEAM-1:0];

  assign round_step = f_rnd - clu_newest;

  assign scanning = (clu_state == ST_SCAN_MASK) || (clu_state == ST_SCAN_PICK) ||
      (clu_state == ST_SCAN_EMIT) || (clu_state == ST_SCAN_RECORD) || (clu_state == ST_RETIRE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cycles <= 0;
      marker_seen <= 1'b0;
    end else begin
      scan_cycles <= (scanning && !clu_pop) ? scan_cycles + 1 : 0;
      marker_seen <= marker_seen | (clu_pop & f_mark);
    end
  end

  // ==========================================================================
  // Handshakes and known outputs
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!armed)
      pk_valid && !pk_ready |=> pk_valid &&
      $stable(
      {pk_mark, pk_beam, pk_trial, pk_snr, pk_rnd, pk_epoch, pk_amp}
  ));
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {pk_ready, clu_trg_valid, clu_rec_valid, clu_tag_retire}
  ));
  assert property (@(posedge clk) disable iff (!armed) !(clu_trg_valid && clu_rec_valid));

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  // a point takes exactly four cycles
  assert property (@(posedge clk) disable iff (!armed)
      clu_state == ST_COMPARE |=> clu_state == ST_SELECT ##1 clu_state == ST_MERGE
      ##1 clu_state == ST_WRITE);

  // an end marker's scan finishes within its bound
  assert property (@(posedge clk) disable iff (!armed) scan_cycles <= SCAN_MAX);

  // one retire per marker, at the end of its scan
  assert property (@(posedge clk) disable iff (!armed) clu_tag_retire |-> $past(
      clu_state == ST_RETIRE
  ));

  // rounds of end markers never step back by half the counter range
  // after the first marker, which may carry any round
  assert property (@(posedge clk) disable iff (!armed)
      clu_pop && f_mark && marker_seen |-> !round_step[RND_W-1]);

  // a slot write lands on a beam whose clock runs
  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> clu_beam_en_act[clu_sel_beam] || pending_en[clu_sel_beam] ||
      (|clu_valid[clu_sel_beam*SLOTS+:SLOTS]));

  // ==========================================================================
  // Registered selects and strobes
  // ==========================================================================
  // Each registered select and strobe equals the decode of the current state
  // that it replaces. The beam select is free in IDLE, where the item
  // register may not yet hold a point.
  logic [    BEAM_W-1:0] ref_sel_beam;
  logic [SLOT_IDX_W-1:0] ref_em_index;
  logic [      SN_W-1:0] ref_victim_snr;
  logic                  ref_victim_trig;
  logic                  ref_trg_fire;
  logic                  ref_rec_fire;
  logic                  ref_pop_slot;
  logic [        NS-1:0] ref_em_select;
  logic [        NS-1:0] ref_write_strobe;
  logic [        NS-1:0] ref_young_strobe;
  logic [        NS-1:0] ref_trig_strobe;
  logic                  emit_state;

  assign emit_state = (clu_state == ST_SCAN_EMIT) || (clu_state == ST_SCAN_RECORD);
  assign ref_sel_beam = (clu_state == ST_SCAN_MASK) ? clu_scan_beam[BEAM_W-1:0] :
      (emit_state ? sc_pick[FLAT_W-1:SLOT_IDX_W] : it_beam);
  assign ref_em_index = (clu_state == ST_MERGE || clu_state == ST_WRITE) ? mg_victim_slot :
      sc_pick[SLOT_IDX_W-1:0];
  assign ref_victim_snr = v_slots[mg_victim_slot*ENTRY_W+CE_SNR+:SN_W];
  assign ref_victim_trig = !v_trig[mg_victim_slot] && (|se_pick) &&
      (ref_victim_snr >= clu_trig_act);
  assign ref_trg_fire = (clu_state == ST_MERGE && mg_early && ref_victim_trig) ||
      (clu_state == ST_SCAN_EMIT && (sc_pick_hold || sc_needs[sc_pick]));
  assign ref_rec_fire = (clu_state == ST_WRITE && mg_early) ||
      (clu_state == ST_SCAN_EMIT && !sc_pick_hold && !sc_needs[sc_pick]) ||
      (clu_state == ST_SCAN_RECORD);
  assign ref_pop_slot = (clu_state == ST_IDLE) || (clu_state == ST_WRITE) ||
      (clu_state == ST_RETIRE);
  assign ref_em_select = NS'(1) << {ref_sel_beam, ref_em_index};
  assign ref_write_strobe = wb_write ? (NS'(1) << {it_beam, mg_target_slot}) : '0;
  assign ref_young_strobe = (wb_write && !mg_any_hit) ? ref_write_strobe : '0;
  assign ref_trig_strobe = ref_trg_fire ? ref_em_select : '0;

  assert property (@(posedge clk) disable iff (!armed)
      clu_state != ST_IDLE |-> clu_sel_beam == ref_sel_beam);
  assert property (@(posedge clk) disable iff (!armed)
      clu_sel_onehot == (N_BEAM'(1) << clu_sel_beam));
  for (genvar copy = 0; copy < 8; copy++) begin : g_view
    assert property (@(posedge clk) disable iff (!armed)
        clu_view[copy*NS+:NS] == (clu_valid & (NS'({SLOTS{1'b1}}) << (clu_sel_beam * SLOTS))));
  end
  assert property (@(posedge clk) disable iff (!armed) clu_pop_slot == ref_pop_slot);
  assert property (@(posedge clk) disable iff (!armed) em_trg_fire == ref_trg_fire);
  assert property (@(posedge clk) disable iff (!armed) em_rec_fire == ref_rec_fire);
  assert property (@(posedge clk) disable iff (!armed)
      em_trg_fire || em_rec_fire |-> em_select == ref_em_select);
  assert property (@(posedge clk) disable iff (!armed) wb_write_strobe == ref_write_strobe);
  assert property (@(posedge clk) disable iff (!armed) wb_young_strobe == ref_young_strobe);
  assert property (@(posedge clk) disable iff (!armed) wb_trig_strobe == ref_trig_strobe);

  // ==========================================================================
  // Estimate point
  // ==========================================================================
  // The merge takes the peak's own fields from the estimate of the cluster
  // that held the peak when that slot's peak flag is set, so the flag must
  // hold exactly when the estimate is the peak point.
  //
  // A point is known here by its beam, resolution, round and trial, so these
  // checks assume that a beam never offers two points with the same
  // resolution, round and trial. The block sends each round once per
  // resolution, and the unit tests keep to the same rule.
  logic             est_peak;
  logic             est_is_peak;
  logic [RND_W-1:0] est_key;
  logic [AMP_W-1:0] est_amp;

  assign est_peak = mg_entry[CE_EST_PEAK];
  assign est_amp = mg_entry[CE_EST_AMP+:AMP_W];
  assign est_key = mg_entry[CE_EST_RND+:RND_W] - (RND_W'(mg_entry[CE_EST_TRIAL+:DM_W]) << est_res);
  assign est_is_peak = est_res == peak_res && est_snr == peak_snr &&
      mg_entry[CE_EST_RND+:RND_W] == mg_entry[CE_PRND+:RND_W] &&
      est_key == mg_entry[CE_PKEY+:RND_W];

  assert property (@(posedge clk) disable iff (!armed) wb_write |-> est_peak == est_is_peak);
  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> est_snr <= peak_snr && est_snr >= peak_snr - (peak_snr >> EST_SHIFT));

  // Peak amplitude of every slot. The entry holds no amplitude of its peak,
  // so a copy is kept here and written with the slot. The written peak is
  // the point's own or that of exactly one joined cluster, whose copy it
  // takes.
  logic [    AMP_W-1:0] peak_amp_copy  [NS];
  logic [    RND_W-1:0] point_key;
  logic                 point_is_peak;
  logic [    SLOTS-1:0] joined_is_peak;
  logic [    AMP_W-1:0] entry_peak_amp;
  logic [CE_PEAK_W-1:0] entry_peak;

  assign point_key = it_rnd - (RND_W'(it_trial) << it_res);
  assign entry_peak = mg_entry[CE_SNR+:CE_PEAK_W];
  assign point_is_peak = peak_snr == it_snr && peak_res == it_res &&
      mg_entry[CE_PRND+:RND_W] == it_rnd && mg_entry[CE_PKEY+:RND_W] == point_key;

  always_comb begin
    entry_peak_amp = point_is_peak ? it_amp : '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      joined_is_peak[slot] = cm_hit[slot] &&
          v_slots[slot*ENTRY_W+CE_SNR+:CE_PEAK_W] == entry_peak;
      if (joined_is_peak[slot]) begin
        entry_peak_amp = peak_amp_copy[it_beam*SLOTS+slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flat = 0; flat < NS; flat++) begin
        peak_amp_copy[flat] <= '0;
      end
    end else begin
      for (int flat = 0; flat < NS; flat++) begin
        if (wb_write_strobe[flat]) begin
          peak_amp_copy[flat] <= entry_peak_amp;
        end
      end
    end
  end

  a_peak_source :
  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> $onehot({point_is_peak, joined_is_peak}));

  // The written estimate is the point or the estimate of a joined cluster,
  // with that point's amplitude.
  logic             point_is_est;
  logic [SLOTS-1:0] joined_is_est;

  assign point_is_est = est_snr == it_snr && est_res == it_res &&
      mg_entry[CE_EST_RND+:RND_W] == it_rnd && mg_entry[CE_EST_TRIAL+:DM_W] == it_trial &&
      est_amp == it_amp;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      joined_is_est[slot] = cm_hit[slot] &&
          v_slots[slot*ENTRY_W+CE_EST+:CE_EST_W] == mg_entry[CE_EST+:CE_EST_W] &&
          v_slots[slot*ENTRY_W+CE_EST_AMP+:AMP_W] == est_amp;
    end
  end

  a_est_source :
  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> $onehot({point_is_est, joined_is_est}));

  // The estimate choice starts at the peak and moves only to a higher
  // resolution or, within one, to a strictly higher rank. An estimate other
  // than the peak therefore lies at a coarser resolution or, at the peak's,
  // ranks above it by amplitude with both S/N at or above AMP_GATE.
  a_est_peak_amp :
  assert property (@(posedge clk) disable iff (!armed)
      wb_write && est_peak |-> est_amp == entry_peak_amp);
  a_est_amp_order :
  assert property (@(posedge clk) disable iff (!armed)
      wb_write && !est_peak |-> (est_res > peak_res) ||
      (est_res == peak_res && est_snr >= AMP_GATE[SN_W-1:0] &&
       peak_snr >= AMP_GATE[SN_W-1:0] && est_amp > entry_peak_amp));

  // ==========================================================================
  // Joining rules
  // ==========================================================================
  // A point joins at most one triggered cluster, and none beside a follower
  // that has not triggered.
  logic [SLOTS-1:0] follower;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_follower
    assign follower[slot] = v_slots[slot*ENTRY_W+CE_FOLLOW];
  end

  assert property (@(posedge clk) disable iff (!armed)
      clu_state == ST_SELECT |-> $onehot0(cm_hit & v_trig));
  assert property (@(posedge clk) disable iff (!armed)
      clu_state == ST_SELECT && (|(cm_hit & ~v_trig & follower)) |-> !(|(cm_hit & v_trig)));

  // the ridge ends hold the reported trial
  logic [DM_W-1:0] ridge_lo;
  logic [DM_W-1:0] ridge_hi;
  logic [DM_W-1:0] ridge_trial;

  assign ridge_lo = mg_entry[CE_RLO+:DM_W];
  assign ridge_hi = mg_entry[CE_RHI+:DM_W];
  assign ridge_trial = mg_entry[CE_TRIAL+:DM_W];

  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> ridge_lo <= ridge_trial && ridge_trial <= ridge_hi);

  // the ridge ends hold the estimate's own run, which holds its trial
  logic [DM_W-1:0] est_run_lo;
  logic [DM_W-1:0] est_run_hi;
  logic [DM_W-1:0] est_trial;

  assign est_run_lo = mg_entry[CE_EST_RLO+:DM_W];
  assign est_run_hi = mg_entry[CE_EST_RHI+:DM_W];
  assign est_trial = mg_entry[CE_EST_TRIAL+:DM_W];

  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> est_run_lo <= est_trial && est_trial <= est_run_hi);
  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> ridge_lo <= est_run_lo && est_run_hi <= ridge_hi);

  // a bright estimate's ridge is its own run
  assert property (@(posedge clk) disable iff (!armed)
      wb_write && est_snr >= AMP_GATE |-> ridge_lo == est_run_lo && ridge_hi == est_run_hi);

  // ==========================================================================
  // Delay reach
  // ==========================================================================
  // The upper delay test takes R - L as never negative, so a point never
  // comes before the last round of an open cluster of its beam, and the link
  // key of every written entry is its last round less DELAY_MAX.
  logic [RND_W-1:0] entry_key;
  logic [SLOTS-1:0] before_last;

  assign entry_key = mg_entry[CE_LAST+:RND_W] - RND_W'(mg_entry[CE_DMAX+:CLU_DELAY_W]);

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [RND_W-1:0] step;
      step = it_rnd - v_slots[slot*ENTRY_W+CE_LAST+:RND_W];
      before_last[slot] = clu_valid[it_beam*SLOTS+slot] && step[RND_W-1];
    end
  end

  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> mg_entry[CE_LKEY+:RND_W] == entry_key);
  assert property (@(posedge clk) disable iff (!armed)
      clu_state == ST_COMPARE |-> before_last == '0);

  // ==========================================================================
  // Widest box
  // ==========================================================================
  // A written entry's widest box is the largest of the point's box length and
  // the widest boxes of the clusters it joined, so it is at least the box of
  // every member.
  localparam integer WIDE_MAX = BOX_MAX << (N_RES - 1);

  logic [CLU_BOX_LEN_W-1:0] entry_wide;
  logic [CLU_BOX_LEN_W-1:0] joined_wide;

  assign entry_wide = mg_entry[CE_WIDE+:CLU_BOX_LEN_W];

  always_comb begin
    joined_wide = it_box_len;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (cm_hit[slot] && v_slots[slot*ENTRY_W+CE_WIDE+:CLU_BOX_LEN_W] > joined_wide) begin
        joined_wide = v_slots[slot*ENTRY_W+CE_WIDE+:CLU_BOX_LEN_W];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> entry_wide == joined_wide && entry_wide >= it_box_len);
  assert property (@(posedge clk) disable iff (!armed)
      wb_write |-> entry_wide >= 1 && entry_wide <= WIDE_MAX);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!armed)
      clu_trg_valid |-> clu_trg_width inside {1, 2, 3, 4, 6, 8, 12, 16, 24, 32});
  // BLANKED flag and reserved bytes stay zero
  assert property (@(posedge clk) disable iff (!armed)
      clu_rec_valid |-> !clu_rec_data[64+56+3] && clu_rec_data[192+40+:8] == 8'd0);

endmodule

bind ovf_cluster ovf_cluster_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_cluster_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pk_valid       (pk_valid),
    .pk_ready       (pk_ready),
    .pk_mark        (pk_mark),
    .pk_beam        (pk_beam),
    .pk_trial       (pk_trial),
    .pk_snr         (pk_snr),
    .pk_rnd         (pk_rnd),
    .pk_epoch       (pk_epoch),
    .pk_amp         (pk_amp),
    .clu_trg_valid  (clu_trg_valid),
    .clu_trg_width  (clu_trg_width),
    .clu_rec_valid  (clu_rec_valid),
    .clu_rec_data   (clu_rec_data),
    .clu_tag_retire (clu_tag_retire),
    .clu_state      (clu_state),
    .clu_pop        (clu_pop),
    .f_mark         (f_mark),
    .f_rnd          (f_rnd),
    .clu_newest     (clu_newest),
    .it_rnd         (it_rnd),
    .it_res         (it_res),
    .it_snr         (it_snr),
    .it_trial       (it_trial),
    .it_amp         (it_amp),
    .it_box_len     (it_box_len),
    .wb_write       (wb_write),
    .mg_entry       (mg_entry),
    .clu_sel_beam   (clu_sel_beam),
    .clu_valid      (clu_valid),
    .clu_beam_en_act(clu_beam_en_act),
    .cfg_beam_en    (cfg_beam_en),
    .it_beam        (it_beam),
    .clu_scan_beam  (clu_scan_beam),
    .sc_pick        (u_scan.sc_pick_reg),
    .sc_pick_hold   (u_scan.sc_pick_hold_reg),
    .sc_needs       (u_scan.sc_needs),
    .clu_trig_act   (clu_trig_act),
    .v_slots        (v_slots),
    .v_trig         (v_trig),
    .se_pick        (u_merge.se_pick),
    .cm_hit         (u_merge.cm_hit),
    .mg_victim_slot (mg_victim_slot),
    .mg_target_slot (mg_target_slot),
    .mg_early       (mg_early),
    .mg_any_hit     (mg_any_hit),
    .clu_pop_slot   (clu_pop_slot),
    .clu_sel_onehot (clu_sel_onehot),
    .clu_view       (u_view.vw_select),
    .em_select      (em_select),
    .em_trg_fire    (em_trg_fire),
    .em_rec_fire    (em_rec_fire),
    .wb_write_strobe(wb_write_strobe),
    .wb_young_strobe(wb_young_strobe),
    .wb_trig_strobe (wb_trig_strobe)
);
