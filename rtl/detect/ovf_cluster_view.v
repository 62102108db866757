// ----------------------------------------------------------------------------
// ovf_cluster_view.v: selected beam's slots through registered selects
// ----------------------------------------------------------------------------
module ovf_cluster_view #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer ENTRY_W      = 64
) (
    clk,
    rst_n,
    vw_sel_beam,
    vw_valid,
    vw_slots,
    vw_triggered,
    v_slots,
    v_valid,
    v_trig
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOTS = CLUSTER_SLOTS;
  localparam integer SLOT_IDX_W = $clog2(SLOTS);
  localparam integer NS = N_BEAM * SLOTS;
  localparam integer FLAT_W = BEAM_W + SLOT_IDX_W;
  localparam integer COPIES = 8;

  input clk;
  input rst_n;
  input [BEAM_W-1:0] vw_sel_beam;
  input [NS-1:0] vw_valid;
  input [NS*ENTRY_W-1:0] vw_slots;
  input [NS-1:0] vw_triggered;
  output [SLOTS*ENTRY_W-1:0] v_slots;
  output [SLOTS-1:0] v_valid;
  output [SLOTS-1:0] v_trig;

  // ==========================================================================
  // Select copies
  // ==========================================================================
  // Each slot has its own registered select, which also carries the slot's
  // valid bit, so an invalid slot reads as zero. There is one copy of the
  // select for each eighth of the slot entry, to split its fan-out into the
  // merge. The copies are marked keep, because synthesis would otherwise
  // merge the equal registers back into one.
  wire [       NS-1:0] vw_next;
  wire [COPIES*NS-1:0] vw_select;

  genvar flat;
  generate
    for (flat = 0; flat < NS; flat = flat + 1) begin : g_next
      assign vw_next[flat] = (vw_sel_beam == flat[FLAT_W-1:SLOT_IDX_W]) & vw_valid[flat];
    end
  endgenerate

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      reg [NS-1:0] vw_reg;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vw_reg <= {NS{1'b0}};
        end else begin
          vw_reg <= vw_next;
        end
      end

      assign vw_select[copy*NS+:NS] = vw_reg;
    end
  endgenerate

  // ==========================================================================
  // AND-OR over the beams
  // ==========================================================================
  genvar slot;
  genvar bit_index;
  genvar beam;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (bit_index = 0; bit_index < ENTRY_W; bit_index = bit_index + 1) begin : g_bit
        localparam integer COPY = (bit_index * COPIES) / ENTRY_W;

        wire [N_BEAM-1:0] vw_terms;

        for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam
          assign vw_terms[beam] = vw_select[COPY*NS+beam*SLOTS+slot] &
              vw_slots[(beam*SLOTS+slot)*ENTRY_W+bit_index];
        end

        assign v_slots[slot*ENTRY_W+bit_index] = |vw_terms;
      end

      wire [N_BEAM-1:0] vw_valid_terms;
      wire [N_BEAM-1:0] vw_trig_terms;

      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_flag
        assign vw_valid_terms[beam] = vw_select[beam*SLOTS+slot];
        assign vw_trig_terms[beam]  = vw_select[beam*SLOTS+slot] & vw_triggered[beam*SLOTS+slot];
      end

      assign v_valid[slot] = |vw_valid_terms;
      assign v_trig[slot]  = |vw_trig_terms;
    end
  endgenerate

endmodule
