// ----------------------------------------------------------------------------
// ovf_dd_trial_out.v: trial FIFO, job field queue and trial bus
// ----------------------------------------------------------------------------
module ovf_dd_trial_out #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    push_valid,
    push_data,
    side_valid,
    side_ready,
    side_data,
    credit_ret,
    eng_tr_valid,
    eng_tr_ready,
    eng_tr_mark,
    eng_tr_beam,
    eng_tr_trial,
    eng_tr_value,
    eng_tr_res,
    eng_tr_rnd,
    eng_tr_tag,
    eng_tr_epoch,
    eng_tr_warm,
    eng_tr_since_gap
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer LANES = ENGINE_LANES;
  localparam integer LCNT_W = $clog2(LANES + 1);
  localparam integer TE_W = 1 + BEAM_W + DM_W + STATE_W;
  localparam integer TR_DEPTH = N_BEAM * N_DM;
  localparam integer TR_CNT_W = $clog2(TR_DEPTH + 16 + 1) + 1;
  localparam integer SIDE_W = RES_W + RND_W + TAG_W + EPOCH_W + N_BEAM + N_BEAM * GAP_W;
  localparam integer SIDE_DEPTH = 4;

  // side entry fields
  localparam integer SD_RES = 0;
  localparam integer SD_RND = SD_RES + RES_W;
  localparam integer SD_TAG = SD_RND + RND_W;
  localparam integer SD_EPOCH = SD_TAG + TAG_W;
  localparam integer SD_WARM = SD_EPOCH + EPOCH_W;
  localparam integer SD_GAP = SD_WARM + N_BEAM;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] push_valid;
  input wire [LANES*TE_W-1:0] push_data;
  input wire side_valid;
  output wire side_ready;
  input wire [SIDE_W-1:0] side_data;
  output wire credit_ret;
  output reg eng_tr_valid;
  input wire eng_tr_ready;
  output reg eng_tr_mark;
  output reg [BEAM_W-1:0] eng_tr_beam;
  output reg [DM_W-1:0] eng_tr_trial;
  output reg [STATE_W-1:0] eng_tr_value;
  output reg [RES_W-1:0] eng_tr_res;
  output reg [RND_W-1:0] eng_tr_rnd;
  output reg [TAG_W-1:0] eng_tr_tag;
  output reg [EPOCH_W-1:0] eng_tr_epoch;
  output reg eng_tr_warm;
  output reg [GAP_W-1:0] eng_tr_since_gap;

  // ==========================================================================
  // Signals
  // ==========================================================================
  wire [                     4:0] to_avail;
  wire                            to_load;
  wire [                TE_W-1:0] to_elem;
  wire                            to_elem_mark;
  wire [              BEAM_W-1:0] to_elem_beam;
  wire [              SIDE_W-1:0] sd_out;

  // One element leaves per cycle, so only the first head lane is read. The
  // drop count, fill levels and the side FIFO's valid are left to the bound
  // checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          LANES*TE_W-1:0] to_head;
  wire [            TR_CNT_W-1:0] to_total;
  wire [              LCNT_W-1:0] to_drop;
  wire                            sd_out_valid;
  wire [$clog2(SIDE_DEPTH+1)-1:0] sd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Trial FIFO
  // ==========================================================================
  ovf_dd_bank_fifo #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .WIDTH       (TE_W),
      .DEPTH       (TR_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(push_valid),
      .push_data (push_data),
      .push_drop (to_drop),
      .pop_count ({{(LCNT_W - 1) {1'b0}}, to_load}),
      .head_data (to_head),
      .avail     (to_avail),
      .total     (to_total)
  );

  // ==========================================================================
  // Job fields
  // ==========================================================================
  // One entry per job, pushed when the job starts and taken with its end
  // marker, so trials carry no job fields through the FIFO.
  ovf_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(SIDE_DEPTH)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (side_valid),
      .in_ready (side_ready),
      .in_data  (side_data),
      .out_valid(sd_out_valid),
      .out_ready(to_load && to_elem_mark),
      .out_data (sd_out),
      .count    (sd_count)
  );

  // ==========================================================================
  // Output register
  // ==========================================================================
  assign to_elem      = to_head[TE_W-1:0];
  assign to_elem_mark = to_elem[TE_W-1];
  assign to_elem_beam = to_elem[STATE_W+DM_W+:BEAM_W];
  assign to_load      = (to_avail != 5'd0) && (!eng_tr_valid || eng_tr_ready);
  assign credit_ret   = to_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_tr_valid <= 1'b0;
    end else if (to_load) begin
      eng_tr_valid <= 1'b1;
    end else if (eng_tr_ready) begin
      eng_tr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (to_load) begin
      eng_tr_mark      <= to_elem_mark;
      eng_tr_beam      <= to_elem_beam;
      eng_tr_trial     <= to_elem[STATE_W+:DM_W];
      eng_tr_value     <= to_elem[STATE_W-1:0];
      eng_tr_res       <= sd_out[SD_RES+:RES_W];
      eng_tr_rnd       <= sd_out[SD_RND+:RND_W];
      eng_tr_tag       <= sd_out[SD_TAG+:TAG_W];
      eng_tr_epoch     <= sd_out[SD_EPOCH+:EPOCH_W];
      eng_tr_warm      <= !to_elem_mark && sd_out[SD_WARM+{{(32-BEAM_W) {1'b0}}, to_elem_beam}];
      eng_tr_since_gap <= sd_out[SD_GAP+{{(32-BEAM_W) {1'b0}}, to_elem_beam}*GAP_W+:GAP_W];
    end
  end

endmodule
