// ----------------------------------------------------------------------------
// ovf_trigger.v: trigger port register
// ----------------------------------------------------------------------------
module ovf_trigger #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    clu_trg_valid,
    clu_trg_beam,
    clu_trg_res,
    clu_trg_trial,
    clu_trg_width,
    clu_trg_snr,
    clu_trg_time,
    trig_valid,
    trig_beam,
    trig_res,
    trig_trial,
    trig_width,
    trig_snr,
    trig_time,
    trg_evt_trigger
);

  `include "ovf_params.vh"

  input wire clk;
  input wire rst_n;
  input wire clu_trg_valid;
  input wire [BEAM_W-1:0] clu_trg_beam;
  input wire [RES_W-1:0] clu_trg_res;
  input wire [DM_W-1:0] clu_trg_trial;
  input wire [WIDTH_W-1:0] clu_trg_width;
  input wire [SN_W-1:0] clu_trg_snr;
  input wire [TIME_W-1:0] clu_trg_time;
  output reg trig_valid;
  output reg [BEAM_W-1:0] trig_beam;
  output reg [RES_W-1:0] trig_res;
  output reg [DM_W-1:0] trig_trial;
  output reg [WIDTH_W-1:0] trig_width;
  output reg [SN_W-1:0] trig_snr;
  output reg [TIME_W-1:0] trig_time;
  output wire trg_evt_trigger;

  // ==========================================================================
  // Port register
  // ==========================================================================
  // The payload is reset as well, so the port is never unknown from X.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_valid <= 1'b0;
      trig_beam  <= {BEAM_W{1'b0}};
      trig_res   <= {RES_W{1'b0}};
      trig_trial <= {DM_W{1'b0}};
      trig_width <= {WIDTH_W{1'b0}};
      trig_snr   <= {SN_W{1'b0}};
      trig_time  <= {TIME_W{1'b0}};
    end else begin
      trig_valid <= clu_trg_valid;
      if (clu_trg_valid) begin
        trig_beam  <= clu_trg_beam;
        trig_res   <= clu_trg_res;
        trig_trial <= clu_trg_trial;
        trig_width <= clu_trg_width;
        trig_snr   <= clu_trg_snr;
        trig_time  <= clu_trg_time;
      end
    end
  end

  assign trg_evt_trigger = trig_valid;

endmodule
