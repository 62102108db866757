// ----------------------------------------------------------------------------
// ovf_cluster_slots.v: one beam's cluster slots behind a clock gate
// ----------------------------------------------------------------------------
module ovf_cluster_slots #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer ENTRY_W      = 64
) (
    clk,
    rst_n,
    test_en,
    sl_gate_en,
    sl_write,
    sl_write_slot,
    sl_write_data,
    sl_write_trig,
    sl_trig_set,
    sl_trig_slot,
    sl_slots,
    sl_triggered
);

  `include "ovf_params.vh"

  localparam integer SLOT_IDX_W = $clog2(CLUSTER_SLOTS);

  input clk;
  input rst_n;
  input test_en;
  input sl_gate_en;
  input sl_write;
  input [SLOT_IDX_W-1:0] sl_write_slot;
  input [ENTRY_W-1:0] sl_write_data;
  input sl_write_trig;
  input sl_trig_set;
  input [SLOT_IDX_W-1:0] sl_trig_slot;
  output [CLUSTER_SLOTS*ENTRY_W-1:0] sl_slots;
  output [CLUSTER_SLOTS-1:0] sl_triggered;

  // ==========================================================================
  // Clock gate
  // ==========================================================================
  wire sl_clk;

  ovf_clock_gate u_gate (
      .clk    (clk),
      .en     (sl_gate_en),
      .test_en(test_en),
      .gclk   (sl_clk)
  );

  // ==========================================================================
  // Slot contents
  // ==========================================================================
  reg [ENTRY_W-1:0] sl_data[0:CLUSTER_SLOTS-1];

  always @(posedge sl_clk) begin
    if (sl_write) begin
      sl_data[sl_write_slot] <= sl_write_data;
    end
  end

  // ==========================================================================
  // Triggered flags
  // ==========================================================================
  reg [CLUSTER_SLOTS-1:0] sl_trig;
  integer trig_slot;

  always @(posedge sl_clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_trig <= {CLUSTER_SLOTS{1'b0}};
    end else begin
      for (trig_slot = 0; trig_slot < CLUSTER_SLOTS; trig_slot = trig_slot + 1) begin
        if (sl_write && (sl_write_slot == trig_slot[SLOT_IDX_W-1:0])) begin
          sl_trig[trig_slot] <= sl_write_trig;
        end else if (sl_trig_set && (sl_trig_slot == trig_slot[SLOT_IDX_W-1:0])) begin
          sl_trig[trig_slot] <= 1'b1;
        end
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < CLUSTER_SLOTS; index = index + 1) begin : g_out
      assign sl_slots[index*ENTRY_W+:ENTRY_W] = sl_data[index];
    end
  endgenerate

  assign sl_triggered = sl_trig;

endmodule
