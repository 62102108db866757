// ----------------------------------------------------------------------------
// ovf_mf_ram_chk.sv: matched-filter macro bank assertions
// ----------------------------------------------------------------------------
module ovf_mf_ram_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    ram_awake,
    rd_valid,
    rd_beam,
    rd_odd,
    hist_wr_valid,
    hist_wr_beam,
    hist_wr_odd,
    stats_wr_valid,
    stats_wr_beam,
    stats_wr_odd
);

  `include "ovf_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [N_BEAM-1:0] ram_awake;
  input logic rd_valid;
  input logic [BEAM_W-1:0] rd_beam;
  input logic rd_odd;
  input logic hist_wr_valid;
  input logic [BEAM_W-1:0] hist_wr_beam;
  input logic hist_wr_odd;
  input logic stats_wr_valid;
  input logic [BEAM_W-1:0] stats_wr_beam;
  input logic stats_wr_odd;

  // Armed from the first reset
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .armed     (armed)
  );

  wire hist_same_bank = (rd_beam == hist_wr_beam) && (rd_odd == hist_wr_odd);
  wire stats_same_bank = (rd_beam == stats_wr_beam) && (rd_odd == stats_wr_odd);

  // ==========================================================================
  // Port conflicts
  // ==========================================================================
  // A write takes the macro port over a read, so a read that meets a write
  // on its bank would return the wrong row without any error.
  a_no_read_with_hist_write :
  assert property (@(posedge clk) disable iff (!armed)
      !(rd_valid && hist_wr_valid && hist_same_bank));

  a_no_read_with_stats_write :
  assert property (@(posedge clk) disable iff (!armed)
      !(rd_valid && stats_wr_valid && stats_same_bank));

  // ==========================================================================
  // Request sanity
  // ==========================================================================
  a_known_valid :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {rd_valid, hist_wr_valid, stats_wr_valid}
  ));

  a_known_read_bank :
  assert property (@(posedge clk) disable iff (!armed) rd_valid |-> !$isunknown({rd_beam, rd_odd}));

  a_known_hist_bank :
  assert property (@(posedge clk) disable iff (!armed) hist_wr_valid |-> !$isunknown(
      {hist_wr_beam, hist_wr_odd}
  ));

  a_known_stats_bank :
  assert property (@(posedge clk) disable iff (!armed) stats_wr_valid |-> !$isunknown(
      {stats_wr_beam, stats_wr_odd}
  ));

  a_read_awake :
  assert property (@(posedge clk) disable iff (!armed) rd_valid |-> ram_awake[rd_beam]);

  a_hist_write_awake :
  assert property (@(posedge clk) disable iff (!armed) hist_wr_valid |-> ram_awake[hist_wr_beam]);

  a_stats_write_awake :
  assert property (@(posedge clk) disable iff (!armed) stats_wr_valid |-> ram_awake[stats_wr_beam]);

endmodule

bind ovf_mf_ram ovf_mf_ram_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_mf_ram_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ram_awake     (ram_awake),
    .rd_valid      (rd_valid),
    .rd_beam       (rd_beam),
    .rd_odd        (rd_odd),
    .hist_wr_valid (hist_wr_valid),
    .hist_wr_beam  (hist_wr_beam),
    .hist_wr_odd   (hist_wr_odd),
    .stats_wr_valid(stats_wr_valid),
    .stats_wr_beam (stats_wr_beam),
    .stats_wr_odd  (stats_wr_odd)
);
