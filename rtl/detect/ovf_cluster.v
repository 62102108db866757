// ----------------------------------------------------------------------------
// ovf_cluster.v: friends-of-friends clustering, trigger hold, close scan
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
    pk_run_lo,
    pk_run_hi,
    pk_amp,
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
  `include "ovf_cluster_entry.vh"
  `include "ovf_regs.vh"
  `include "ovf_box_width.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOTS = CLUSTER_SLOTS;
  localparam integer SLOT_IDX_W = $clog2(SLOTS);
  localparam integer FIFO_DEPTH = 16;
  localparam integer ITEM_W      = 1 + BEAM_W + RES_W + DM_W + BOX_W + SN_W + RND_W + TAG_W +
      EPOCH_W + 1 + 2 * DM_W + AMP_W;
  localparam integer SCAN_BEAM_W = BEAM_W + 1;
  localparam integer NS = N_BEAM * SLOTS;
  localparam integer FLAT_W = BEAM_W + SLOT_IDX_W;
  localparam integer ENTRY_W = CE_W;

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
  input [DM_W-1:0] pk_run_lo;
  input [DM_W-1:0] pk_run_hi;
  input [AMP_W-1:0] pk_amp;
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
        pk_run_lo,
        pk_run_hi,
        pk_amp
      }),
      .out_valid(clu_fifo_valid),
      .out_ready(clu_pop),
      .out_data(clu_fifo_item),
      .count(clu_fifo_count)
  );

  // ==========================================================================
  // Item register and control state
  // ==========================================================================
  reg  [              3:0] clu_state;
  reg  [       BEAM_W-1:0] it_beam;
  reg  [        RES_W-1:0] it_res;
  reg  [        BOX_W-1:0] it_box;
  reg  [         SN_W-1:0] it_snr;
  reg  [        RND_W-1:0] it_rnd;
  reg  [        TAG_W-1:0] it_tag;
  reg  [      EPOCH_W-1:0] it_epoch;
  reg                      it_gap;
  reg  [         DM_W-1:0] it_trial;
  reg  [         DM_W-1:0] it_run_lo;
  reg  [         DM_W-1:0] it_run_hi;
  reg  [        AMP_W-1:0] it_amp;
  reg  [  CLU_REACH_W-1:0] it_reach;
  reg  [ CLU_EXTENT_W-1:0] it_extent;
  reg  [  CLU_DELAY_W-1:0] it_delay;
  reg  [    CLU_DELAY_W:0] it_delay_hi;
  reg  [   CLU_EXTENT_W:0] it_delay_box_hi;
  reg  [        RND_W-1:0] it_rnd_floor;
  reg  [        RND_W-1:0] it_link_key;
  reg  [        RND_W-1:0] it_link_key_box;
  reg  [CLU_BOX_LEN_W-1:0] it_box_len;
  reg                      clu_pop_slot;
  wire                     f_mark;
  wire [       BEAM_W-1:0] f_beam;
  wire [        RES_W-1:0] f_res;
  wire [         DM_W-1:0] f_trial;
  wire [        BOX_W-1:0] f_box;
  wire [         SN_W-1:0] f_snr;
  wire [        RND_W-1:0] f_rnd;
  wire [        TAG_W-1:0] f_tag;
  wire [      EPOCH_W-1:0] f_epoch;
  wire                     f_gap;
  wire [         DM_W-1:0] f_run_lo;
  wire [         DM_W-1:0] f_run_hi;
  wire [        AMP_W-1:0] f_amp;

  assign {f_mark, f_beam, f_res, f_trial, f_box, f_snr, f_rnd, f_tag, f_epoch, f_gap, f_run_lo,
      f_run_hi, f_amp} = clu_fifo_item;
  assign clu_pop = clu_pop_slot & clu_fifo_valid;

  // Box reach and extent in base rounds. The box starts reach rounds before
  // the point's round, and extent adds the point's delay. Both are
  // (x << res) | (2^res - 1), so only the extent needs an adder.
  wire [      WIDTH_W-1:0] f_width_less_one;
  wire [              3:0] f_low_ones;
  wire [           DM_W:0] f_extent_samples;
  wire [  CLU_REACH_W-1:0] f_reach;
  wire [ CLU_EXTENT_W-1:0] f_extent;
  wire [  CLU_DELAY_W-1:0] f_delay;
  wire [CLU_BOX_LEN_W-1:0] f_box_len;

  assign f_width_less_one = box_width_less_one(f_box);
  assign f_low_ones = ~(4'hF << f_res);
  assign f_extent_samples = {1'b0, f_trial} + {{(DM_W + 1 - WIDTH_W) {1'b0}}, f_width_less_one};
  assign f_reach = ({{(CLU_REACH_W - WIDTH_W) {1'b0}}, f_width_less_one} << f_res) |
      {{(CLU_REACH_W - 4) {1'b0}}, f_low_ones};
  assign f_extent = ({{(CLU_EXTENT_W - DM_W - 1) {1'b0}}, f_extent_samples} << f_res) |
      {{(CLU_EXTENT_W - 4) {1'b0}}, f_low_ones};
  assign f_delay = {{(CLU_DELAY_W - DM_W) {1'b0}}, f_trial} << f_res;
  assign f_box_len = {{(CLU_BOX_LEN_W - WIDTH_W) {1'b0}}, box_width(f_box)} << f_res;

  always @(posedge clk) begin
    if (clu_pop) begin
      it_beam    <= f_beam;
      it_res     <= f_res;
      it_box     <= f_box;
      it_snr     <= f_snr;
      it_rnd     <= f_rnd;
      it_tag     <= f_tag;
      it_epoch   <= f_epoch;
      it_gap     <= f_gap;
      it_trial   <= f_trial;
      it_run_lo  <= f_run_lo;
      it_run_hi  <= f_run_hi;
      it_amp     <= f_amp;
      it_reach   <= f_reach;
      it_extent  <= f_extent;
      it_delay   <= f_delay;
      it_box_len <= f_box_len;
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

  // Linking windows and link keys, so that each slot's compare is one subtraction, comparison or
  // three-input sum deep. The keys with the point's box length b serve the reach K = b, and each
  // slot adds its widest box to the plain ones. No point is taken in the cycle that switches the
  // configuration.
  wire [RND_W-1:0] f_delay_ext;
  wire [RND_W-1:0] f_box_len_ext;
  wire [RND_W-1:0] f_link_d_ext;
  wire [CLU_EXTENT_W:0] f_delay_box_hi;

  assign f_delay_ext = {{(RND_W - CLU_DELAY_W) {1'b0}}, f_delay};
  assign f_box_len_ext = {{(RND_W - CLU_BOX_LEN_W) {1'b0}}, f_box_len};
  assign f_link_d_ext = {{(RND_W - 8) {1'b0}}, clu_link_d_act};
  assign f_delay_box_hi = f_delay_ext[CLU_EXTENT_W:0] + f_box_len_ext[CLU_EXTENT_W:0] +
      f_link_d_ext[CLU_EXTENT_W:0];

  always @(posedge clk) begin
    if (clu_pop) begin
      it_delay_hi     <= f_delay_ext[CLU_DELAY_W:0] + f_link_d_ext[CLU_DELAY_W:0];
      it_delay_box_hi <= f_delay_box_hi;
      it_rnd_floor    <= f_rnd - {{(RND_W - 8) {1'b0}}, clu_link_t_act};
      it_link_key     <= f_rnd - f_delay_ext + f_link_d_ext;
      it_link_key_box <= f_rnd - f_delay_ext + f_box_len_ext + f_link_d_ext;
    end
  end

  // Window of the estimates beside the point, 2^res rounds back and a
  // thirty-second of its S/N down.
  reg [RND_W-1:0] it_rnd_near;
  reg [ SN_W-1:0] it_snr_near;

  always @(posedge clk) begin
    if (clu_pop) begin
      it_rnd_near <= f_rnd - ({{(RND_W - 1) {1'b0}}, 1'b1} << f_res);
      it_snr_near <= f_snr - (f_snr >> 5);
    end
  end

  // ==========================================================================
  // Slot tables and the selected beam's view
  // ==========================================================================
  reg  [           NS-1:0] clu_valid;
  wire [           NS-1:0] clu_valid_next;
  wire [        SLOTS-1:0] clu_valid_set;
  wire [        SLOTS-1:0] clu_valid_clear;
  wire [SLOTS*ENTRY_W-1:0] clu_beam_slots     [0:N_BEAM-1];
  wire [   NS*ENTRY_W-1:0] clu_slots_flat;
  wire [           NS-1:0] clu_trig_all;
  reg  [  SCAN_BEAM_W-1:0] clu_scan_beam;
  wire [        NS*NS-1:0] clu_older;
  reg  [       BEAM_W-1:0] clu_sel_beam;
  reg  [       N_BEAM-1:0] clu_sel_onehot;
  wire [SLOTS*ENTRY_W-1:0] v_slots;
  wire [        SLOTS-1:0] v_valid;
  wire [        SLOTS-1:0] v_trig;
  wire [  SLOTS*SLOTS-1:0] v_older;
  wire [       BEAM_W-1:0] nx_sel_beam;

  // write-back controls, decided below
  wire                     wb_write;
  reg  [           NS-1:0] wb_write_strobe;
  reg  [           NS-1:0] wb_young_strobe;
  reg  [           NS-1:0] wb_trig_strobe;
  wire [        SLOTS-1:0] mg_hit;
  wire                     mg_any_hit;
  wire [        SLOTS-1:0] mg_target;
  wire [   SLOT_IDX_W-1:0] mg_target_slot;
  wire [   SLOT_IDX_W-1:0] mg_victim_slot;
  wire [   SLOT_IDX_W-1:0] mg_victim_slot_now;
  wire                     mg_early;
  wire                     mg_early_trig_now;
  wire [      ENTRY_W-1:0] mg_entry;
  wire                     mg_entry_trig;

  genvar beam;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam
      wire clu_here;

      assign clu_here = clu_sel_onehot[beam];
      assign clu_valid_next[beam*SLOTS+:SLOTS] = clu_here ?
          (clu_valid_set | (clu_valid[beam*SLOTS+:SLOTS] & ~clu_valid_clear)) :
          clu_valid[beam*SLOTS+:SLOTS];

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
          .sl_write(wb_write_strobe[beam*SLOTS+:SLOTS]),
          .sl_write_data(mg_entry),
          .sl_write_trig(mg_entry_trig),
          .sl_trig_set(wb_trig_strobe[beam*SLOTS+:SLOTS]),
          .sl_slots(clu_beam_slots[beam]),
          .sl_triggered(clu_trig_all[beam*SLOTS+:SLOTS])
      );

      assign clu_slots_flat[beam*SLOTS*ENTRY_W+:SLOTS*ENTRY_W] = clu_beam_slots[beam];
    end
  endgenerate

  ovf_cluster_view #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .ENTRY_W     (ENTRY_W)
  ) u_view (
      .clk         (clk),
      .rst_n       (rst_n),
      .vw_sel_beam (nx_sel_beam),
      .vw_valid    (clu_valid_next),
      .vw_slots    (clu_slots_flat),
      .vw_triggered(clu_trig_all),
      .v_slots     (v_slots),
      .v_valid     (v_valid),
      .v_trig      (v_trig)
  );

  // ==========================================================================
  // Creation order of every open cluster
  // ==========================================================================
  ovf_cluster_order #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .or_young   (wb_young_strobe),
      .or_sel_beam(clu_sel_beam),
      .or_older   (clu_older),
      .or_view    (v_older)
  );

  // ==========================================================================
  // Point compare, select and merge
  // ==========================================================================
  ovf_cluster_merge #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_merge (
      .clk               (clk),
      .mg_compare        (clu_state == ST_COMPARE),
      .mg_select         (clu_state == ST_SELECT),
      .mg_merge          (clu_state == ST_MERGE),
      .it_res            (it_res),
      .it_box            (it_box),
      .it_snr            (it_snr),
      .it_rnd            (it_rnd),
      .it_epoch          (it_epoch),
      .it_gap            (it_gap),
      .it_trial          (it_trial),
      .it_run_lo         (it_run_lo),
      .it_run_hi         (it_run_hi),
      .it_amp            (it_amp),
      .it_rnd_near       (it_rnd_near),
      .it_snr_near       (it_snr_near),
      .it_reach          (it_reach),
      .it_extent         (it_extent),
      .it_delay          (it_delay),
      .it_delay_hi       (it_delay_hi),
      .it_delay_box_hi   (it_delay_box_hi),
      .it_rnd_floor      (it_rnd_floor),
      .it_link_key       (it_link_key),
      .it_link_key_box   (it_link_key_box),
      .it_box_len        (it_box_len),
      .dec_time          (dec_time),
      .clu_trig_act      (clu_trig_act),
      .v_slots           (v_slots),
      .v_valid           (v_valid),
      .v_trig            (v_trig),
      .v_older           (v_older),
      .mg_hit            (mg_hit),
      .mg_any_hit        (mg_any_hit),
      .mg_target         (mg_target),
      .mg_target_slot    (mg_target_slot),
      .mg_victim_slot    (mg_victim_slot),
      .mg_victim_slot_now(mg_victim_slot_now),
      .mg_early          (mg_early),
      .mg_early_trig_now (mg_early_trig_now),
      .mg_entry          (mg_entry),
      .mg_entry_trig     (mg_entry_trig)
  );

  // ==========================================================================
  // Write-back
  // ==========================================================================
  assign wb_write = (clu_state == ST_WRITE);

  // ==========================================================================
  // Close and hold scan at an end marker
  // ==========================================================================
  // One cycle per beam marks the held peaks and the expired clusters. Then
  // every marked cluster of every beam is taken in creation order, held
  // peaks first: a pick cycle, a trigger or record cycle, and a record
  // cycle after a trigger at close. The next item waits for the scan, so
  // every point sees the table that the scan left.
  wire              sc_any_hold;
  wire              sc_any_close;
  wire              sc_pick_hold;
  wire              sc_pick_needs_trig;
  wire [ SLOTS-1:0] sc_pick_onehot;
  wire [FLAT_W-1:0] nx_pick;
  wire              nx_pick_needs;
  wire              sc_last_beam;

  ovf_cluster_scan #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .ENTRY_W     (ENTRY_W)
  ) u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .sc_mark       (clu_state == ST_SCAN_MASK),
      .sc_take       (clu_state == ST_SCAN_PICK),
      .sc_emit       (clu_state == ST_SCAN_EMIT),
      .sc_beam       (clu_scan_beam[BEAM_W-1:0]),
      .sc_newest     (clu_newest),
      .sc_trig_thresh(clu_trig_act),
      .sc_hold_len   (clu_hold_act),
      .sc_link_t     (clu_link_t_act),
      .v_slots       (v_slots),
      .v_valid       (v_valid),
      .v_trig        (v_trig),
      .sc_older      (clu_older),
      .sc_any_hold   (sc_any_hold),
      .sc_any_close  (sc_any_close),
      .sc_pick_hold  (sc_pick_hold),
      .sc_pick_needs (sc_pick_needs_trig),
      .sc_pick_onehot(sc_pick_onehot),
      .sc_next_pick  (nx_pick),
      .sc_next_needs (nx_pick_needs)
  );

  assign sc_last_beam = (clu_scan_beam == LAST_BEAM);

  // ==========================================================================
  // Emission selects
  // ==========================================================================
  // A point's early close uses the victim in its merge and write cycles, and
  // the scan uses its pick in every other state. The select and both fire
  // strobes are registered below.
  reg  [NS-1:0] em_select;
  reg           em_trg_fire;
  reg           em_rec_fire;
  wire          em_rec_early;

  assign em_rec_early = (clu_state == ST_WRITE);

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
      ST_SCAN_PICK:   clu_state_next = (sc_any_hold | sc_any_close) ? ST_SCAN_EMIT : ST_RETIRE;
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
    end else begin
      clu_state <= clu_state_next;
      if (clu_state == ST_SCAN_MASK) begin
        clu_scan_beam <= clu_scan_beam + 1'b1;
      end else if (clu_pop) begin
        clu_scan_beam <= {SCAN_BEAM_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Registered selects and strobes
  // ==========================================================================
  // The beam view, the emission select and every strobe into the slots are
  // decoded one cycle early and registered, so that no decode of the state
  // fans out to every beam's slots. Each register holds exactly the value
  // that the decode of the state would give in the next cycle. MERGE and
  // WRITE always follow SELECT and MERGE, so their strobes are decoded from
  // the current state.
  wire    [    BEAM_W-1:0] nx_scan_beam;
  wire    [SLOT_IDX_W-1:0] nx_em_index;
  wire    [    FLAT_W-1:0] nx_em_flat;
  wire    [    FLAT_W-1:0] nx_write_flat;
  wire                     nx_write;
  wire                     nx_scan_emit;
  wire                     nx_trg_fire;
  wire                     nx_rec_fire;
  wire                     nx_pop_slot;
  integer                  flat;

  assign nx_scan_beam = (clu_state == ST_SCAN_MASK) ? clu_scan_beam[BEAM_W-1:0] + 1'b1 :
      (clu_pop ? {BEAM_W{1'b0}} : clu_scan_beam[BEAM_W-1:0]);

  assign nx_sel_beam = (clu_state_next == ST_SCAN_MASK) ? nx_scan_beam :
      (((clu_state_next == ST_SCAN_EMIT) | (clu_state_next == ST_SCAN_RECORD)) ?
      nx_pick[FLAT_W-1:SLOT_IDX_W] : (clu_pop ? f_beam : it_beam));

  assign nx_em_index = (clu_state == ST_SELECT) ? mg_victim_slot_now :
      ((clu_state == ST_MERGE) ? mg_victim_slot : nx_pick[SLOT_IDX_W-1:0]);
  assign nx_em_flat = {nx_sel_beam, nx_em_index};

  assign nx_write = (clu_state == ST_MERGE);
  assign nx_write_flat = {it_beam, mg_target_slot};

  assign nx_scan_emit = (clu_state_next == ST_SCAN_EMIT);
  assign nx_trg_fire = ((clu_state == ST_SELECT) & mg_early_trig_now) |
      (nx_scan_emit & (sc_any_hold | nx_pick_needs));
  assign nx_rec_fire = (nx_write & mg_early) | (nx_scan_emit & ~sc_any_hold & ~nx_pick_needs) |
      (clu_state_next == ST_SCAN_RECORD);
  assign nx_pop_slot = (clu_state_next == ST_IDLE) | (clu_state_next == ST_WRITE) |
      (clu_state_next == ST_RETIRE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clu_pop_slot    <= 1'b1;
      clu_sel_beam    <= {BEAM_W{1'b0}};
      clu_sel_onehot  <= {{(N_BEAM - 1) {1'b0}}, 1'b1};
      em_select       <= {NS{1'b0}};
      em_trg_fire     <= 1'b0;
      em_rec_fire     <= 1'b0;
      wb_write_strobe <= {NS{1'b0}};
      wb_young_strobe <= {NS{1'b0}};
      wb_trig_strobe  <= {NS{1'b0}};
    end else begin
      clu_pop_slot <= nx_pop_slot;
      clu_sel_beam <= nx_sel_beam;
      em_trg_fire  <= nx_trg_fire;
      em_rec_fire  <= nx_rec_fire;
      for (flat = 0; flat < N_BEAM; flat = flat + 1) begin
        clu_sel_onehot[flat] <= (nx_sel_beam == flat[BEAM_W-1:0]);
      end
      for (flat = 0; flat < NS; flat = flat + 1) begin
        em_select[flat]       <= (nx_em_flat == flat[FLAT_W-1:0]);
        wb_write_strobe[flat] <= nx_write & (nx_write_flat == flat[FLAT_W-1:0]);
        wb_young_strobe[flat] <= nx_write & ~mg_any_hit & (nx_write_flat == flat[FLAT_W-1:0]);
        wb_trig_strobe[flat]  <= nx_trg_fire & (nx_em_flat == flat[FLAT_W-1:0]);
      end
    end
  end

  // ==========================================================================
  // Valid bits (outside the clock gates)
  // ==========================================================================
  assign clu_valid_set = {SLOTS{wb_write}} & mg_target;
  assign clu_valid_clear = ({SLOTS{wb_write & mg_any_hit}} & mg_hit) |
      ({SLOTS{em_rec_fire & ~em_rec_early}} & sc_pick_onehot);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clu_valid <= {NS{1'b0}};
    end else begin
      clu_valid <= clu_valid_next;
    end
  end

  // ==========================================================================
  // Trigger and record outputs
  // ==========================================================================
  reg               evt_point;
  reg               tag_retire;
  reg [EPOCH_W-1:0] epoch_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_point  <= 1'b0;
      tag_retire <= 1'b0;
      epoch_done <= {EPOCH_W{1'b0}};
    end else begin
      evt_point  <= (clu_state == ST_COMPARE);
      tag_retire <= (clu_state == ST_RETIRE);
      if (clu_state == ST_RETIRE) begin
        epoch_done <= it_epoch;
      end
    end
  end

  ovf_cluster_emit #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .ENTRY_W     (ENTRY_W)
  ) u_emit (
      .clk          (clk),
      .rst_n        (rst_n),
      .em_select    (em_select),
      .em_trg_fire  (em_trg_fire),
      .em_rec_fire  (em_rec_fire),
      .em_rec_early (em_rec_early),
      .em_slots     (clu_slots_flat),
      .em_triggered (clu_trig_all),
      .em_beam      (clu_sel_beam),
      .em_trg_valid (clu_trg_valid),
      .em_trg_beam  (clu_trg_beam),
      .em_trg_res   (clu_trg_res),
      .em_trg_trial (clu_trg_trial),
      .em_trg_width (clu_trg_width),
      .em_trg_snr   (clu_trg_snr),
      .em_trg_time  (clu_trg_time),
      .em_rec_valid (clu_rec_valid),
      .em_rec_data  (clu_rec_data),
      .em_evt_closed(clu_evt_closed),
      .em_evt_early (clu_evt_early)
  );

  assign clu_epoch      = epoch_done;
  assign clu_evt_point  = evt_point;
  assign clu_tag_retire = tag_retire;

endmodule
