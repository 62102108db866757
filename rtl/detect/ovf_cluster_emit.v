// ----------------------------------------------------------------------------
// ovf_cluster_emit.v: trigger and candidate record packing
// ----------------------------------------------------------------------------
module ovf_cluster_emit #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer ENTRY_W      = 64
) (
    clk,
    rst_n,
    em_select,
    em_trg_fire,
    em_rec_fire,
    em_rec_early,
    em_slots,
    em_triggered,
    em_beam,
    em_trg_valid,
    em_trg_beam,
    em_trg_res,
    em_trg_trial,
    em_trg_width,
    em_trg_snr,
    em_trg_time,
    em_rec_valid,
    em_rec_data,
    em_evt_closed,
    em_evt_early
);

  `include "ovf_params.vh"
  `include "ovf_cluster_entry.vh"
  `include "ovf_box_width.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOTS = CLUSTER_SLOTS;
  localparam integer NS = N_BEAM * SLOTS;
  localparam integer DELAY_W = CLU_DELAY_W;

  input clk;
  input rst_n;
  input [NS-1:0] em_select;
  input em_trg_fire;
  input em_rec_fire;
  input em_rec_early;
  input [NS*ENTRY_W-1:0] em_slots;
  input [NS-1:0] em_triggered;
  input [BEAM_W-1:0] em_beam;
  output em_trg_valid;
  output [BEAM_W-1:0] em_trg_beam;
  output [RES_W-1:0] em_trg_res;
  output [DM_W-1:0] em_trg_trial;
  output [WIDTH_W-1:0] em_trg_width;
  output [SN_W-1:0] em_trg_snr;
  output [TIME_W-1:0] em_trg_time;
  output em_rec_valid;
  output [RECORD_W-1:0] em_rec_data;
  output em_evt_closed;
  output em_evt_early;

  // round difference clamped to 16 bits
  function [15:0] sat16;
    input [RND_W-1:0] value;
    begin
      sat16 = (|value[RND_W-1:16]) ? 16'hFFFF : value[15:0];
    end
  endfunction

  // ==========================================================================
  // Emitted slot
  // ==========================================================================
  // an AND-OR over the registered one-hot select
  reg     [ENTRY_W-1:0] em_slot;
  wire                  em_rec_trig;
  wire    [  RND_W-1:0] em_rec_first;
  wire    [  RND_W-1:0] em_rec_last;
  wire    [  RND_W-1:0] em_rec_est_rnd;
  wire    [        7:0] em_rec_flags;
  integer               flat;

  always @(*) begin
    em_slot = {ENTRY_W{1'b0}};
    for (flat = 0; flat < NS; flat = flat + 1) begin
      em_slot = em_slot | ({ENTRY_W{em_select[flat]}} & em_slots[flat*ENTRY_W+:ENTRY_W]);
    end
  end

  assign em_rec_trig    = |(em_select & em_triggered);
  assign em_rec_first   = em_slot[CE_FIRST+:RND_W];
  assign em_rec_last    = em_slot[CE_LAST+:RND_W];
  assign em_rec_est_rnd = em_slot[CE_EST_RND+:RND_W];
  assign em_rec_flags   = {4'd0, 1'b0, em_rec_trig, em_rec_early, em_slot[CE_GAP]};

  // ==========================================================================
  // Trigger and record registers
  // ==========================================================================
  reg                trg_valid;
  reg [  BEAM_W-1:0] trg_beam;
  reg [   RES_W-1:0] trg_res;
  reg [    DM_W-1:0] trg_trial;
  reg [ WIDTH_W-1:0] trg_width;
  reg [    SN_W-1:0] trg_snr;
  reg [  TIME_W-1:0] trg_time;
  reg                rec_valid;
  reg [RECORD_W-1:0] rec_data;
  reg [        15:0] rec_seq;
  reg                evt_closed;
  reg                evt_early;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_valid  <= 1'b0;
      rec_valid  <= 1'b0;
      rec_seq    <= 16'd0;
      evt_closed <= 1'b0;
      evt_early  <= 1'b0;
    end else begin
      trg_valid  <= em_trg_fire;
      rec_valid  <= em_rec_fire;
      evt_closed <= em_rec_fire;
      evt_early  <= em_rec_fire & em_rec_early;
      if (em_rec_fire) begin
        rec_seq <= rec_seq + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (em_trg_fire) begin
      trg_beam  <= em_beam;
      trg_res   <= em_slot[CE_EST_RES+:RES_W];
      trg_trial <= em_slot[CE_TRIAL+:DM_W];
      trg_width <= box_width(em_slot[CE_EST_BOX+:BOX_W]);
      trg_snr   <= em_slot[CE_SNR+:SN_W];
      trg_time  <= em_slot[CE_EST_TIME+:TIME_W];
    end
    if (em_rec_fire) begin
      rec_data <= {
        // word 3
        rec_seq,
        8'd0,
        {(8 - EPOCH_W) {1'b0}},
        em_slot[CE_EST_EPOCH+:EPOCH_W],
        em_slot[CE_MEMBERS+:CLU_MEMBERS_W],
        // word 2
        sat16(
            em_rec_last - em_rec_est_rnd
        ),
        sat16(em_rec_est_rnd - em_rec_first),
        {(16 - DELAY_W) {1'b0}},
        em_slot[CE_DMAX+:DELAY_W],
        {(16 - DELAY_W) {1'b0}},
        em_slot[CE_DMIN+:DELAY_W],
        // word 1
        em_rec_flags,
        {(8 - BEAM_W) {1'b0}},
        em_beam,
        {(8 - WIDTH_W) {1'b0}},
        box_width(em_slot[CE_EST_BOX+:BOX_W]),
        {(8 - RES_W) {1'b0}},
        em_slot[CE_EST_RES+:RES_W],
        {(16 - DM_W) {1'b0}},
        em_slot[CE_TRIAL+:DM_W],
        em_slot[CE_SNR+:SN_W],
        // word 0
        em_slot[CE_EST_TIME+:TIME_W]
      };
    end
  end

  assign em_trg_valid  = trg_valid;
  assign em_trg_beam   = trg_beam;
  assign em_trg_res    = trg_res;
  assign em_trg_trial  = trg_trial;
  assign em_trg_width  = trg_width;
  assign em_trg_snr    = trg_snr;
  assign em_trg_time   = trg_time;
  assign em_rec_valid  = rec_valid;
  assign em_rec_data   = rec_data;
  assign em_evt_closed = evt_closed;
  assign em_evt_early  = evt_early;

endmodule
