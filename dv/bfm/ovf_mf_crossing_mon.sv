// ----------------------------------------------------------------------------
// ovf_mf_crossing_mon.sv: threshold crossings at the matched filter
// ----------------------------------------------------------------------------
module ovf_mf_crossing_mon #(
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
    mf_live,
    mf_beam,
    mf_res,
    mf_rnd,
    mf_trial,
    mf_snr,
    mf_epoch
);

  `include "ovf_params.vh"

  localparam integer MON_SNR_W = SN_W;

  input logic clk;
  input logic rst_n;
  input logic mf_valid;
  input logic mf_ready;
  input logic mf_mark;
  input logic mf_live;
  input logic [BEAM_W-1:0] mf_beam;
  input logic [RES_W-1:0] mf_res;
  input logic [RND_W-1:0] mf_rnd;
  input logic [DM_W-1:0] mf_trial;
  input logic [MON_SNR_W-1:0] mf_snr;
  input logic [EPOCH_W-1:0] mf_epoch;

  // ==========================================================================
  // Threshold
  // ==========================================================================
  // The testbench deposits the lowest trigger threshold of the run here. It has
  // no driver in the design, and all ones reports no trial until it is set.
  logic [MON_SNR_W-1:0] mon_threshold;

  initial mon_threshold = {MON_SNR_W{1'b1}};

  // ==========================================================================
  // Crossings and end markers
  // ==========================================================================
  logic mon_take;

  assign mon_take = mf_valid && mf_ready
                 && (mf_mark || (mf_live && (mf_snr >= mon_threshold)));

  logic                 mon_valid;
  logic                 mon_mark;
  logic [BEAM_W-1:0]    mon_beam;
  logic [RES_W-1:0]     mon_res;
  logic [RND_W-1:0]     mon_rnd;
  logic [DM_W-1:0]      mon_trial;
  logic [MON_SNR_W-1:0] mon_snr;
  logic [EPOCH_W-1:0]   mon_epoch;
  logic [31:0]          mon_live_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_valid      <= 1'b0;
      mon_live_beats <= 32'd0;
    end else begin
      mon_valid <= mon_take;
      if (mf_valid && mf_ready && !mf_mark && mf_live) begin
        mon_live_beats <= mon_live_beats + 32'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mon_take) begin
      mon_mark  <= mf_mark;
      mon_beam  <= mf_beam;
      mon_res   <= mf_res;
      mon_rnd   <= mf_rnd;
      mon_trial <= mf_trial;
      mon_snr   <= mf_snr;
      mon_epoch <= mf_epoch;
    end
  end

endmodule

bind ovf_top ovf_mf_crossing_mon #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_mf_crossing_mon (
    .clk     (clk),
    .rst_n   (rst_n),
    .mf_valid(mf_valid),
    .mf_ready(mf_ready),
    .mf_mark (mf_mark),
    .mf_live (mf_live),
    .mf_beam (mf_beam),
    .mf_res  (mf_res),
    .mf_rnd  (mf_rnd),
    .mf_trial(mf_trial),
    .mf_snr  (mf_snr),
    .mf_epoch(mf_epoch)
);
