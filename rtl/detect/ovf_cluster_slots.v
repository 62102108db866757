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
    sl_write_data,
    sl_write_trig,
    sl_trig_set,
    sl_slots,
    sl_triggered
);

  `include "ovf_params.vh"

  input clk;
  input rst_n;
  input test_en;
  input sl_gate_en;
  input [CLUSTER_SLOTS-1:0] sl_write;
  input [ENTRY_W-1:0] sl_write_data;
  input sl_write_trig;
  input [CLUSTER_SLOTS-1:0] sl_trig_set;
  output [CLUSTER_SLOTS*ENTRY_W-1:0] sl_slots;
  output [CLUSTER_SLOTS-1:0] sl_triggered;

  // ==========================================================================
  // Beam clock gate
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
  // Each slot is clocked through its own gate, opened by the registered
  // one-hot write strobe, so the write reaches the entry flops as a clock
  // enable and no enable net fans out over the entry's bits.
  genvar index;
  generate
    for (index = 0; index < CLUSTER_SLOTS; index = index + 1) begin : g_slot
      wire               sl_slot_clk;
      reg  [ENTRY_W-1:0] sl_data;

      ovf_clock_gate u_gate (
          .clk    (sl_clk),
          .en     (sl_write[index]),
          .test_en(test_en),
          .gclk   (sl_slot_clk)
      );

      always @(posedge sl_slot_clk) begin
        sl_data <= sl_write_data;
      end

      assign sl_slots[index*ENTRY_W+:ENTRY_W] = sl_data;
    end
  endgenerate

  // ==========================================================================
  // Triggered flags
  // ==========================================================================
  reg [CLUSTER_SLOTS-1:0] sl_trig;

  always @(posedge sl_clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_trig <= {CLUSTER_SLOTS{1'b0}};
    end else begin
      sl_trig <= (sl_write & {CLUSTER_SLOTS{sl_write_trig}}) |
          (~sl_write & (sl_trig | sl_trig_set));
    end
  end

  assign sl_triggered = sl_trig;

endmodule
