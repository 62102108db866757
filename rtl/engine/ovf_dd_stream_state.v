// ----------------------------------------------------------------------------
// ovf_dd_stream_state.v: per-stream step, warm-up and gap counters
// ----------------------------------------------------------------------------
module ovf_dd_stream_state #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    blank_all,
    blank_beams,
    upd_valid,
    upd_res,
    upd_beams,
    upd_blank,
    upd_gap,
    warmup,
    cur_step,
    cur_warm,
    cur_since_gap
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer STREAMS = N_BEAM * N_RES;
  localparam integer WARM_W = 16;
  localparam integer STEP_MAX = STEP_WRAP - 1;
  localparam [STEP_W-1:0] STEP_LAST = STEP_MAX[STEP_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire blank_all;
  input wire [N_BEAM-1:0] blank_beams;
  input wire upd_valid;
  input wire [RES_W-1:0] upd_res;
  input wire [N_BEAM-1:0] upd_beams;
  input wire [N_BEAM-1:0] upd_blank;
  input wire [N_BEAM-1:0] upd_gap;
  input wire [WARM_W-1:0] warmup;
  output reg [N_BEAM*STEP_W-1:0] cur_step;
  output reg [N_BEAM-1:0] cur_warm;
  output reg [N_BEAM*GAP_W-1:0] cur_since_gap;

  // ==========================================================================
  // Signals
  // ==========================================================================
  reg     [STEP_W-1:0] ss_step     [0:STREAMS-1];
  reg     [WARM_W-1:0] ss_since    [0:STREAMS-1];
  reg     [ GAP_W-1:0] ss_gap      [0:STREAMS-1];

  reg     [WARM_W-1:0] ss_since_now[ 0:N_BEAM-1];
  reg     [ GAP_W-1:0] ss_gap_now  [ 0:N_BEAM-1];
  reg                  ss_res_ok;

  integer              beam;
  integer              res;
  // stream index, only its low bits address the counters
  /* verilator lint_off UNUSEDSIGNAL */
  integer              stream;
  /* verilator lint_on UNUSEDSIGNAL */
  integer              beam_2;
  integer              stream_2;

  // ==========================================================================
  // Values of the job's streams
  // ==========================================================================
  // A stream counts steps from the start of its blanking, and its trials are
  // warm once that count reaches the plan's WARMUP.
  always @* begin
    ss_res_ok = ({{(32 - RES_W) {1'b0}}, upd_res} < N_RES);
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
      stream = beam * N_RES + (ss_res_ok ? {{(32 - RES_W) {1'b0}}, upd_res} : 0);
      ss_since_now[beam] = upd_blank[beam] ? {WARM_W{1'b0}} : ss_since[stream];
      ss_gap_now[beam] = upd_gap[beam] ? {GAP_W{1'b0}} : ss_gap[stream];
      cur_step[beam*STEP_W+:STEP_W] = ss_step[stream];
      cur_warm[beam] = ss_res_ok && (ss_since_now[beam] >= warmup);
      cur_since_gap[beam*GAP_W+:GAP_W] = ss_gap_now[beam];
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stream_2 = 0; stream_2 < STREAMS; stream_2 = stream_2 + 1) begin
        ss_step[stream_2]  <= {STEP_W{1'b0}};
        ss_since[stream_2] <= {WARM_W{1'b0}};
        ss_gap[stream_2]   <= {GAP_W{1'b1}};
      end
    end else begin
      for (beam_2 = 0; beam_2 < N_BEAM; beam_2 = beam_2 + 1) begin
        for (res = 0; res < N_RES; res = res + 1) begin
          stream_2 = beam_2 * N_RES + res;
          if (blank_all || blank_beams[beam_2]) begin
            ss_since[stream_2] <= {WARM_W{1'b0}};
          end else if (upd_valid && upd_beams[beam_2] && ({{(32 - RES_W) {1'b0}}, upd_res} == res)) begin
            ss_step[stream_2] <= (ss_step[stream_2] == STEP_LAST) ? {STEP_W{1'b0}} :
                ss_step[stream_2] + 1'b1;
            if (ss_since_now[beam_2] != {WARM_W{1'b1}}) begin
              ss_since[stream_2] <= ss_since_now[beam_2] + 1'b1;
            end else begin
              ss_since[stream_2] <= ss_since_now[beam_2];
            end
            if (ss_gap_now[beam_2] != {GAP_W{1'b1}}) begin
              ss_gap[stream_2] <= ss_gap_now[beam_2] + 1'b1;
            end else begin
              ss_gap[stream_2] <= ss_gap_now[beam_2];
            end
          end
        end
      end
    end
  end

endmodule
