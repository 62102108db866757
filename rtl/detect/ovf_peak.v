// ----------------------------------------------------------------------------
// ovf_peak.v: local maxima over DM above the candidate threshold
// ----------------------------------------------------------------------------
module ovf_peak #(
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
    mf_res,
    mf_rnd,
    mf_tag,
    mf_epoch,
    mf_snr,
    mf_box,
    mf_live,
    mf_since_gap,
    cfg_thresh,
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
    pk_gap
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SPAN_W = GAP_W + 1;

  input clk;
  input rst_n;
  input mf_valid;
  output mf_ready;
  input mf_mark;
  input [BEAM_W-1:0] mf_beam;
  input [DM_W-1:0] mf_trial;
  input [RES_W-1:0] mf_res;
  input [RND_W-1:0] mf_rnd;
  input [TAG_W-1:0] mf_tag;
  input [EPOCH_W-1:0] mf_epoch;
  input [SN_W-1:0] mf_snr;
  input [BOX_W-1:0] mf_box;
  input mf_live;
  input [GAP_W-1:0] mf_since_gap;
  // Only the candidate field of the threshold register is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_thresh;
  /* verilator lint_on UNUSEDSIGNAL */
  output pk_valid;
  input pk_ready;
  output pk_mark;
  output [BEAM_W-1:0] pk_beam;
  output [RES_W-1:0] pk_res;
  output [DM_W-1:0] pk_trial;
  output [BOX_W-1:0] pk_box;
  output [SN_W-1:0] pk_snr;
  output [RND_W-1:0] pk_rnd;
  output [TAG_W-1:0] pk_tag;
  output [EPOCH_W-1:0] pk_epoch;
  output pk_gap;

  // box width in samples, less one
  function [5:0] width_less_one;
    input [BOX_W-1:0] box;
    begin
      case (box)
        4'd0:    width_less_one = 6'd0;
        4'd1:    width_less_one = 6'd1;
        4'd2:    width_less_one = 6'd2;
        4'd3:    width_less_one = 6'd3;
        4'd4:    width_less_one = 6'd5;
        4'd5:    width_less_one = 6'd7;
        4'd6:    width_less_one = 6'd11;
        4'd7:    width_less_one = 6'd15;
        4'd8:    width_less_one = 6'd23;
        default: width_less_one = 6'd31;
      endcase
    end
  endfunction

  // ==========================================================================
  // Active threshold
  // ==========================================================================
  reg  [EPOCH_W-1:0] pk_epoch_act;
  reg  [   SN_W-1:0] pk_cand_act;
  wire               pk_take;
  wire               pk_switch;
  wire [   SN_W-1:0] pk_cand_now;

  assign pk_switch   = (mf_epoch != pk_epoch_act);
  assign pk_cand_now = pk_switch ? cfg_thresh[THR_CAND_LSB+:SN_W] : pk_cand_act;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_epoch_act <= {EPOCH_W{1'b0}};
      pk_cand_act  <= RST_THRESH[THR_CAND_LSB+:SN_W];
    end else if (pk_take && pk_switch) begin
      pk_epoch_act <= mf_epoch;
      pk_cand_act  <= cfg_thresh[THR_CAND_LSB+:SN_W];
    end
  end

  // ==========================================================================
  // Incoming trial
  // ==========================================================================
  wire [  SN_W-1:0] pk_in_snr;
  wire              pk_in_above;
  wire [SPAN_W-1:0] pk_in_span;
  wire              pk_in_gap;

  assign pk_in_snr = mf_live ? mf_snr : {SN_W{1'b0}};
  assign pk_in_above = mf_live & (mf_snr >= pk_cand_now);
  assign pk_in_span = {{(SPAN_W - DM_W) {1'b0}}, mf_trial} + {{(SPAN_W - 6) {1'b0}}, width_less_one(
      mf_box
  )};
  assign pk_in_gap = ({1'b0, mf_since_gap} <= pk_in_span);

  // ==========================================================================
  // Held candidate and its left neighbour
  // ==========================================================================
  // A trial is decided when the next beat shows its right neighbour, or when
  // the job's end marker shows that it has none.
  reg                pk_hold_valid;
  reg  [ BEAM_W-1:0] pk_hold_beam;
  reg  [   DM_W-1:0] pk_hold_trial;
  reg  [  RES_W-1:0] pk_hold_res;
  reg  [  RND_W-1:0] pk_hold_rnd;
  reg  [  TAG_W-1:0] pk_hold_tag;
  reg  [EPOCH_W-1:0] pk_hold_epoch;
  reg  [   SN_W-1:0] pk_hold_snr;
  reg  [  BOX_W-1:0] pk_hold_box;
  reg                pk_hold_gap;
  reg                pk_hold_above;
  reg  [   SN_W-1:0] pk_left_snr;
  wire               pk_next;
  wire               pk_flush;
  wire [   SN_W-1:0] pk_right_snr;
  wire               pk_is_peak;
  wire               pk_out_free;
  wire               pk_decide;

  // the incoming trial is the held trial's right neighbour
  assign pk_next = pk_hold_valid & ~mf_mark & (mf_beam == pk_hold_beam) &
      (mf_trial == pk_hold_trial + 1'b1);

  assign pk_right_snr = pk_next ? pk_in_snr : {SN_W{1'b0}};
  assign pk_is_peak = pk_hold_above & (pk_hold_snr > pk_left_snr) & (pk_hold_snr >= pk_right_snr);

  // A marker that finds a held trial decides it first and is taken a cycle
  // later, so a point and the marker never compete for the output.
  assign pk_out_free = ~pk_valid | pk_ready;
  assign pk_flush = mf_valid & mf_mark & pk_hold_valid & pk_out_free;
  assign mf_ready = pk_out_free & ~(mf_mark & pk_hold_valid);
  assign pk_take = mf_valid & mf_ready;
  assign pk_decide = pk_hold_valid & ((pk_take & ~mf_mark) | pk_flush);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_hold_valid <= 1'b0;
    end else if (pk_take && !mf_mark) begin
      pk_hold_valid <= 1'b1;
    end else if (pk_flush) begin
      pk_hold_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pk_take && !mf_mark) begin
      pk_hold_beam  <= mf_beam;
      pk_hold_trial <= mf_trial;
      pk_hold_res   <= mf_res;
      pk_hold_rnd   <= mf_rnd;
      pk_hold_tag   <= mf_tag;
      pk_hold_epoch <= mf_epoch;
      pk_hold_snr   <= pk_in_snr;
      pk_hold_box   <= mf_box;
      pk_hold_gap   <= pk_in_gap;
      pk_hold_above <= pk_in_above;
      pk_left_snr   <= pk_next ? pk_hold_snr : {SN_W{1'b0}};
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  reg                pk_out_valid;
  reg                pk_out_mark;
  reg  [ BEAM_W-1:0] pk_out_beam;
  reg  [  RES_W-1:0] pk_out_res;
  reg  [   DM_W-1:0] pk_out_trial;
  reg  [  BOX_W-1:0] pk_out_box;
  reg  [   SN_W-1:0] pk_out_snr;
  reg  [  RND_W-1:0] pk_out_rnd;
  reg  [  TAG_W-1:0] pk_out_tag;
  reg  [EPOCH_W-1:0] pk_out_epoch;
  reg                pk_out_gap;
  wire               pk_emit_point;
  wire               pk_emit_mark;

  assign pk_emit_point = pk_decide & pk_is_peak;
  assign pk_emit_mark  = pk_take & mf_mark;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_out_valid <= 1'b0;
    end else if (pk_out_free) begin
      pk_out_valid <= pk_emit_point | pk_emit_mark;
    end
  end

  always @(posedge clk) begin
    if (pk_emit_point) begin
      pk_out_mark  <= 1'b0;
      pk_out_beam  <= pk_hold_beam;
      pk_out_res   <= pk_hold_res;
      pk_out_trial <= pk_hold_trial;
      pk_out_box   <= pk_hold_box;
      pk_out_snr   <= pk_hold_snr;
      pk_out_rnd   <= pk_hold_rnd;
      pk_out_tag   <= pk_hold_tag;
      pk_out_epoch <= pk_hold_epoch;
      pk_out_gap   <= pk_hold_gap;
    end else if (pk_emit_mark) begin
      pk_out_mark  <= 1'b1;
      pk_out_beam  <= {BEAM_W{1'b0}};
      pk_out_res   <= mf_res;
      pk_out_trial <= {DM_W{1'b0}};
      pk_out_box   <= {BOX_W{1'b0}};
      pk_out_snr   <= {SN_W{1'b0}};
      pk_out_rnd   <= mf_rnd;
      pk_out_tag   <= mf_tag;
      pk_out_epoch <= mf_epoch;
      pk_out_gap   <= 1'b0;
    end
  end

  assign pk_valid = pk_out_valid;
  assign pk_mark  = pk_out_mark;
  assign pk_beam  = pk_out_beam;
  assign pk_res   = pk_out_res;
  assign pk_trial = pk_out_trial;
  assign pk_box   = pk_out_box;
  assign pk_snr   = pk_out_snr;
  assign pk_rnd   = pk_out_rnd;
  assign pk_tag   = pk_out_tag;
  assign pk_epoch = pk_out_epoch;
  assign pk_gap   = pk_out_gap;

endmodule
