// ----------------------------------------------------------------------------
// ovf_peak_chk.sv: peak-finder handshake and point assertions
// ----------------------------------------------------------------------------
module ovf_peak_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    mf_valid,
    mf_ready,
    mf_mark,
    mf_beam,
    mf_trial,
    mf_snr,
    mf_amp,
    mf_epoch,
    pk_valid,
    pk_ready,
    pk_mark,
    pk_beam,
    pk_trial,
    pk_snr,
    pk_amp,
    pk_box,
    pk_epoch,
    pk_cand_act,
    pk_epoch_act,
    pk_win_busy,
    pk_run_lo,
    pk_run_hi,
    win_valid,
    win_bright,
    win_floor,
    ce_snr,
    ce_amp
);

  `include "ovf_params.vh"

  input logic clk;
  input logic rst_n;
  input logic mf_valid;
  input logic mf_ready;
  input logic mf_mark;
  input logic [BEAM_W-1:0] mf_beam;
  input logic [DM_W-1:0] mf_trial;
  input logic [SN_W-1:0] mf_snr;
  input logic [AMP_W-1:0] mf_amp;
  input logic [EPOCH_W-1:0] mf_epoch;
  input logic pk_valid;
  input logic pk_ready;
  input logic pk_mark;
  input logic [BEAM_W-1:0] pk_beam;
  input logic [DM_W-1:0] pk_trial;
  input logic [SN_W-1:0] pk_snr;
  input logic [AMP_W-1:0] pk_amp;
  input logic [BOX_W-1:0] pk_box;
  input logic [EPOCH_W-1:0] pk_epoch;
  input logic [SN_W-1:0] pk_cand_act;
  input logic [EPOCH_W-1:0] pk_epoch_act;
  input logic pk_win_busy;
  input logic [DM_W-1:0] pk_run_lo;
  input logic [DM_W-1:0] pk_run_hi;
  input logic [2*RUN_REACH:0] win_valid;
  input logic win_bright;
  input logic [AMP_W-1:0] win_floor;
  input logic [SN_W-1:0] ce_snr;
  input logic [AMP_W-1:0] ce_amp;

  // Armed from the first reset
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .armed     (armed)
  );

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!armed)
      mf_valid && !mf_ready |=> mf_valid && $stable(
      {mf_mark, mf_beam, mf_trial, mf_snr, mf_amp, mf_epoch}
  ));
  assert property (@(posedge clk) disable iff (!armed)
      pk_valid && !pk_ready |=> pk_valid &&
      $stable(
      {pk_mark, pk_beam, pk_trial, pk_snr, pk_amp, pk_box, pk_epoch, pk_run_lo, pk_run_hi}
  ));
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({pk_valid, mf_ready}));
  assert property (@(posedge clk) disable iff (!armed) pk_valid |-> !$isunknown(pk_mark));

  // ==========================================================================
  // Points
  // ==========================================================================
  // a point clears the threshold of its own epoch
  assert property (@(posedge clk) disable iff (!armed)
      pk_valid && !pk_mark && pk_epoch == pk_epoch_act |-> pk_snr >= pk_cand_act);
  assert property (@(posedge clk) disable iff (!armed) pk_valid && !pk_mark |-> pk_box < N_BOX);

  // a marker leaves only after every trial of its job was decided
  assert property (@(posedge clk) disable iff (!armed)
      mf_valid && mf_ready && mf_mark |-> !pk_win_busy);

  // the run holds its point and reaches at most RUN_REACH trials each side
  assert property (@(posedge clk) disable iff (!armed)
      pk_valid && !pk_mark |-> pk_run_lo <= pk_trial && pk_trial <= pk_run_hi &&
      pk_trial - pk_run_lo <= RUN_REACH && pk_run_hi - pk_trial <= RUN_REACH);

  // ==========================================================================
  // Run floor
  // ==========================================================================
  // The floor and the amplitude gate are registered ahead of the centre, so
  // they must match the trial that sits there.
  logic             centre_bright;
  logic [ SN_W-1:0] centre_snr_floor;
  logic [AMP_W-1:0] centre_floor;

  assign centre_bright = ce_snr >= AMP_GATE[SN_W-1:0];
  assign centre_snr_floor = ce_snr - (ce_snr >> RUN_SHIFT);
  assign centre_floor = centre_bright ? ce_amp - (ce_amp >> RUN_SHIFT) :
      {{(AMP_W - SN_W) {1'b0}}, centre_snr_floor};

  assert property (@(posedge clk) disable iff (!armed)
      win_valid[RUN_REACH] |-> win_bright == centre_bright && win_floor == centre_floor);

endmodule

bind ovf_peak ovf_peak_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_peak_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mf_valid    (mf_valid),
    .mf_ready    (mf_ready),
    .mf_mark     (mf_mark),
    .mf_beam     (mf_beam),
    .mf_trial    (mf_trial),
    .mf_snr      (mf_snr),
    .mf_amp      (mf_amp),
    .mf_epoch    (mf_epoch),
    .pk_valid    (pk_valid),
    .pk_ready    (pk_ready),
    .pk_mark     (pk_mark),
    .pk_beam     (pk_beam),
    .pk_trial    (pk_trial),
    .pk_snr      (pk_snr),
    .pk_amp      (pk_amp),
    .pk_box      (pk_box),
    .pk_epoch    (pk_epoch),
    .pk_cand_act (pk_cand_act),
    .pk_epoch_act(pk_epoch_act),
    .pk_win_busy (pk_win_busy),
    .pk_run_lo   (pk_run_lo),
    .pk_run_hi   (pk_run_hi),
    .win_valid   (win_valid),
    .win_bright  (win_bright),
    .win_floor   (win_floor),
    .ce_snr      (ce_snr),
    .ce_amp      (ce_amp)
);
