// ----------------------------------------------------------------------------
// ovf_trigger_chk.sv: trigger port assertions
// ----------------------------------------------------------------------------
module ovf_trigger_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    clu_trg_valid,
    clu_trg_snr,
    clu_trg_time,
    trig_valid,
    trig_res,
    trig_snr,
    trig_time
);

  `include "ovf_params.vh"

  input logic clk;
  input logic rst_n;
  input logic clu_trg_valid;
  input logic [SN_W-1:0] clu_trg_snr;
  input logic [TIME_W-1:0] clu_trg_time;
  input logic trig_valid;
  input logic [RES_W-1:0] trig_res;
  input logic [SN_W-1:0] trig_snr;
  input logic [TIME_W-1:0] trig_time;

  // Armed from the first reset
  logic reset_seen;
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !trig_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(trig_valid));

  a_one_cycle_later :
  assert property (@(posedge clk) disable iff (!armed)
      clu_trg_valid |=> trig_valid && trig_snr == $past(
      clu_trg_snr
  ) && trig_time == $past(
      clu_trg_time
  ));

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!armed) !clu_trg_valid |=> !trig_valid);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_trigger_res0 :
  cover property (@(posedge clk) disable iff (!armed) trig_valid && trig_res == 3'd0);

  c_trigger_res1 :
  cover property (@(posedge clk) disable iff (!armed) trig_valid && trig_res == 3'd1);

  c_trigger_res2 :
  cover property (@(posedge clk) disable iff (!armed) trig_valid && trig_res == 3'd2);

  c_trigger_res3 :
  cover property (@(posedge clk) disable iff (!armed) trig_valid && trig_res == 3'd3);

  c_trigger_res4 :
  cover property (@(posedge clk) disable iff (!armed) trig_valid && trig_res == 3'd4);

endmodule

bind ovf_trigger ovf_trigger_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_trigger_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clu_trg_valid(clu_trg_valid),
    .clu_trg_snr  (clu_trg_snr),
    .clu_trg_time (clu_trg_time),
    .trig_valid   (trig_valid),
    .trig_res     (trig_res),
    .trig_snr     (trig_snr),
    .trig_time    (trig_time)
);
