// ----------------------------------------------------------------------------
// ovf_cluster_scan.v: hold and close marks of the end-marker scan
// ----------------------------------------------------------------------------
module ovf_cluster_scan #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer ENTRY_W      = 64
) (
    clk,
    rst_n,
    sc_mark,
    sc_take,
    sc_emit,
    sc_beam,
    sc_newest,
    sc_trig_thresh,
    sc_hold_len,
    sc_link_t,
    v_slots,
    v_valid,
    v_trig,
    sc_older,
    sc_any_hold,
    sc_any_close,
    sc_pick_hold,
    sc_pick_needs,
    sc_pick_onehot,
    sc_next_pick,
    sc_next_needs
);

  `include "ovf_params.vh"
  `include "ovf_cluster_entry.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOTS = CLUSTER_SLOTS;
  localparam integer SLOT_IDX_W = $clog2(SLOTS);
  localparam integer NS = N_BEAM * SLOTS;
  localparam integer FLAT_W = BEAM_W + SLOT_IDX_W;

  localparam [RND_W-1:0] RES_LAG = (1 << (N_RES - 1)) - 1;

  input clk;
  input rst_n;
  input sc_mark;
  input sc_take;
  input sc_emit;
  input [BEAM_W-1:0] sc_beam;
  input [RND_W-1:0] sc_newest;
  input [SN_W-1:0] sc_trig_thresh;
  input [7:0] sc_hold_len;
  input [7:0] sc_link_t;
  // only the last round and the peak are read
  /* verilator lint_off UNUSEDSIGNAL */
  input [SLOTS*ENTRY_W-1:0] v_slots;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SLOTS-1:0] v_valid;
  input [SLOTS-1:0] v_trig;
  input [NS*NS-1:0] sc_older;
  output sc_any_hold;
  output sc_any_close;
  output sc_pick_hold;
  output sc_pick_needs;
  output [SLOTS-1:0] sc_pick_onehot;
  output [FLAT_W-1:0] sc_next_pick;
  output sc_next_needs;

  // ==========================================================================
  // Marks of one beam
  // ==========================================================================
  reg  [    NS-1:0] sc_hold;
  reg  [    NS-1:0] sc_close;
  reg  [    NS-1:0] sc_needs;
  reg  [FLAT_W-1:0] sc_pick_reg;
  reg               sc_pick_hold_reg;
  wire [ SLOTS-1:0] sc_needs_now;
  wire [ SLOTS-1:0] sc_hold_now;
  wire [ SLOTS-1:0] sc_close_now;
  wire [       8:0] sc_close_after;

  assign sc_close_after = {1'b0, sc_link_t} + RES_LAG[8:0];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [RND_W-1:0] sc_last;
      wire [RND_W-1:0] sc_prnd;
      wire [ SN_W-1:0] sc_snr;
      wire [RND_W-1:0] sc_since_peak;
      wire [RND_W-1:0] sc_since_last;

      assign sc_last = v_slots[slot*ENTRY_W+CE_LAST+:RND_W];
      assign sc_prnd = v_slots[slot*ENTRY_W+CE_PRND+:RND_W];
      assign sc_snr = v_slots[slot*ENTRY_W+CE_SNR+:SN_W];
      assign sc_since_peak = sc_newest - sc_prnd;
      assign sc_since_last = sc_newest - sc_last;
      assign sc_needs_now[slot] = v_valid[slot] & ~v_trig[slot] & (sc_snr >= sc_trig_thresh);
      assign sc_hold_now[slot] = sc_needs_now[slot] &
          (sc_since_peak >= {{(RND_W - 8) {1'b0}}, sc_hold_len});
      assign sc_close_now[slot] = v_valid[slot] &
          (sc_since_last > {{(RND_W - 9) {1'b0}}, sc_close_after});
      assign sc_pick_onehot[slot] = (sc_pick_reg[SLOT_IDX_W-1:0] == slot);
    end
  endgenerate

  // ==========================================================================
  // Oldest marked cluster, held peaks first
  // ==========================================================================
  wire [    NS-1:0] sc_order_mask;
  // only the index of the winner is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    NS-1:0] sc_oldest;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FLAT_W-1:0] sc_oldest_index;

  assign sc_order_mask = (|sc_hold) ? sc_hold : sc_close;

  ovf_oldest #(
      .N(NS)
  ) u_pick (
      .ol_mask  (sc_order_mask),
      .ol_older (sc_older),
      .ol_oldest(sc_oldest),
      .ol_index (sc_oldest_index)
  );

  // ==========================================================================
  // Mark, pick and clear
  // ==========================================================================
  // Whether a closing cluster still needs its trigger is marked with the
  // rest, and cleared when its held peak triggers, to keep the slot view off
  // the emit path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_hold          <= {NS{1'b0}};
      sc_close         <= {NS{1'b0}};
      sc_needs         <= {NS{1'b0}};
      sc_pick_reg      <= {FLAT_W{1'b0}};
      sc_pick_hold_reg <= 1'b0;
    end else begin
      if (sc_mark) begin
        sc_hold[sc_beam*SLOTS+:SLOTS]  <= sc_hold_now;
        sc_close[sc_beam*SLOTS+:SLOTS] <= sc_close_now;
        sc_needs[sc_beam*SLOTS+:SLOTS] <= sc_needs_now;
      end
      if (sc_take) begin
        sc_pick_hold_reg <= |sc_hold;
        sc_pick_reg      <= sc_oldest_index;
      end
      if (sc_emit) begin
        if (sc_pick_hold_reg) begin
          sc_hold[sc_pick_reg]  <= 1'b0;
          sc_needs[sc_pick_reg] <= 1'b0;
        end else begin
          sc_close[sc_pick_reg] <= 1'b0;
        end
      end
    end
  end

  assign sc_any_hold   = |sc_hold;
  assign sc_any_close  = |sc_close;
  assign sc_pick_hold  = sc_pick_hold_reg;
  assign sc_pick_needs = sc_needs[sc_pick_reg];
  assign sc_next_pick  = sc_take ? sc_oldest_index : sc_pick_reg;
  assign sc_next_needs = sc_needs[sc_oldest_index];

endmodule
