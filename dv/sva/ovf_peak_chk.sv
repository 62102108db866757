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
    mf_live,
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
  input logic mf_live;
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

  // ==========================================================================
  // Run ends against the trial values
  // ==========================================================================
  // Every trial taken is kept with its S/N, its amplitude, its job and
  // whether it came right after the trial below it of the same beam and job.
  // Each point is then checked against the values of its own job: every
  // trial within its run is at or above the point's floor, and the trial just
  // outside each run end lies beyond the trial range or RUN_REACH, is not in
  // the job next to the run, or is below the floor. The floor follows the
  // amplitudes for a point at or above AMP_GATE and the S/N otherwise. A
  // point leaves before the next job's first trial is taken, so its job's
  // values are still in place.
  localparam integer TRIALS = N_BEAM * N_DM;
  localparam integer REACH = RUN_REACH;
  localparam integer AMP_PAD_W = AMP_W - SN_W;

  logic [     SN_W-1:0] seen_snr      [TRIALS];
  logic [    AMP_W-1:0] seen_amp      [TRIALS];
  logic [         31:0] seen_job      [TRIALS];
  logic [   TRIALS-1:0] seen_valid;
  logic [   TRIALS-1:0] seen_next;
  logic [         31:0] job_count;
  logic                 last_valid;
  logic [   BEAM_W-1:0] last_beam;
  logic [     DM_W-1:0] last_trial;
  logic                 trial_take;
  int unsigned          take_index;

  assign trial_take = mf_valid && mf_ready && !mf_mark;
  assign take_index = int'(mf_beam) * N_DM + int'(mf_trial);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_count  <= '0;
      seen_valid <= '0;
      last_valid <= 1'b0;
    end else if (mf_valid && mf_ready) begin
      if (mf_mark) begin
        job_count  <= job_count + 1;
        last_valid <= 1'b0;
      end else begin
        seen_valid[take_index] <= 1'b1;
        last_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trial_take) begin
      seen_snr[take_index]  <= mf_live ? mf_snr : '0;
      seen_amp[take_index]  <= mf_amp;
      seen_job[take_index]  <= job_count;
      seen_next[take_index] <= last_valid && mf_beam == last_beam &&
          {1'b0, mf_trial} == {1'b0, last_trial} + 1'b1;
      last_beam             <= mf_beam;
      last_trial            <= mf_trial;
    end
  end

  // Trial d - k and d + k of the point's job, in the stream next to the
  // trials between it and d, and at or above the floor
  int unsigned          point_index;
  logic                 point_bright;
  logic [    AMP_W-1:0] point_floor;
  logic [     DM_W-1:0] left_run;
  logic [     DM_W-1:0] right_run;
  logic [  REACH+1:1]   left_near;
  logic [  REACH+1:1]   right_near;
  logic [  REACH+1:1]   left_high;
  logic [  REACH+1:1]   right_high;
  logic                 left_inside;
  logic                 right_inside;
  logic                 left_end;
  logic                 right_end;

  function automatic logic [AMP_W-1:0] run_value(input int unsigned index);
    return point_bright ? seen_amp[index] : {{AMP_PAD_W{1'b0}}, seen_snr[index]};
  endfunction

  assign point_index = int'(pk_beam) * N_DM + int'(pk_trial);
  assign point_bright = pk_snr >= AMP_GATE[SN_W-1:0];
  assign point_floor = point_bright ? pk_amp - (pk_amp >> RUN_SHIFT) :
      {{AMP_PAD_W{1'b0}}, pk_snr - (pk_snr >> RUN_SHIFT)};
  assign left_run = pk_trial - pk_run_lo;
  assign right_run = pk_run_hi - pk_trial;

  always_comb begin
    logic left_chain;
    logic right_chain;
    left_chain = 1'b1;
    right_chain = 1'b1;
    for (int k = 1; k <= REACH + 1; k++) begin
      left_near[k]  = 1'b0;
      left_high[k]  = 1'b0;
      right_near[k] = 1'b0;
      right_high[k] = 1'b0;
      if (k <= int'(pk_trial)) begin
        left_chain   = left_chain && seen_next[point_index-k+1];
        left_near[k] = left_chain;
        left_high[k] = run_value(point_index - k) >= point_floor;
      end
      if (int'(pk_trial) + k < N_DM) begin
        right_chain = right_chain && seen_valid[point_index+k] && seen_next[point_index+k] &&
            seen_job[point_index+k] == seen_job[point_index];
        right_near[k] = right_chain;
        right_high[k] = run_value(point_index + k) >= point_floor;
      end
    end

    left_inside = 1'b1;
    right_inside = 1'b1;
    left_end = 1'b1;
    right_end = 1'b1;
    for (int k = 1; k <= REACH + 1; k++) begin
      if (k <= int'(left_run)) begin
        left_inside = left_inside && left_near[k] && left_high[k];
      end
      if (k <= int'(right_run)) begin
        right_inside = right_inside && right_near[k] && right_high[k];
      end
      if (k == int'(left_run) + 1 && k <= REACH) begin
        left_end = !(left_near[k] && left_high[k]);
      end
      if (k == int'(right_run) + 1 && k <= REACH) begin
        right_end = !(right_near[k] && right_high[k]);
      end
    end
  end

  // the point's own trial was taken with its values
  a_point_seen :
  assert property (@(posedge clk) disable iff (!armed)
      pk_valid && !pk_mark |-> seen_valid[point_index] && seen_snr[point_index] == pk_snr &&
      seen_amp[point_index] == pk_amp);
  a_run_inside :
  assert property (@(posedge clk) disable iff (!armed)
      pk_valid && !pk_mark |-> left_inside && right_inside);
  a_run_end :
  assert property (@(posedge clk) disable iff (!armed)
      pk_valid && !pk_mark |-> left_end && right_end);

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
    .mf_live     (mf_live),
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
