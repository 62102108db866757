// ----------------------------------------------------------------------------
// ovf_cluster_order.v: creation order of every open cluster
// ----------------------------------------------------------------------------
module ovf_cluster_order #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    or_young,
    or_sel_beam,
    or_older,
    or_view
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOTS = CLUSTER_SLOTS;
  localparam integer NS = N_BEAM * SLOTS;

  input clk;
  input rst_n;
  input [NS-1:0] or_young;
  input [BEAM_W-1:0] or_sel_beam;
  output [NS*NS-1:0] or_older;
  output [SLOTS*SLOTS-1:0] or_view;

  // ==========================================================================
  // Pairwise order
  // ==========================================================================
  // Bit [i][j] of or_older is set when flat slot i was opened before slot j.
  // Only the pairs with i < j are stored, and the other half is their
  // complement. A new cluster clears its row and sets its column, so it is
  // younger than every other slot, and a merge keeps the order of the slot
  // it keeps. The relation is exact between slots that are both open.
  // The bits sit outside the clock gates because a new cluster in one beam
  // changes the bits of every beam. or_young is a registered one-hot strobe
  // and there is no common enable, so each strobe bit drives one row and
  // one column only.
  genvar row;
  genvar col;
  generate
    for (row = 0; row < NS; row = row + 1) begin : g_row
      assign or_older[row*NS+row] = 1'b0;

      if (row < NS - 1) begin : g_upper
        localparam integer UPPER = NS - 1 - row;

        reg [UPPER-1:0] or_upper;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            or_upper <= {UPPER{1'b0}};
          end else if (or_young[row]) begin
            or_upper <= {UPPER{1'b0}};
          end else begin
            or_upper <= or_upper | or_young[NS-1:row+1];
          end
        end

        for (col = row + 1; col < NS; col = col + 1) begin : g_col
          assign or_older[row*NS+col] = or_upper[col-row-1];
          assign or_older[col*NS+row] = ~or_upper[col-row-1];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Selected beam's view
  // ==========================================================================
  wire [SLOTS*SLOTS-1:0] or_beam_view[0:N_BEAM-1];

  genvar beam;
  genvar sub_row;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam
      for (sub_row = 0; sub_row < SLOTS; sub_row = sub_row + 1) begin : g_sub
        assign or_beam_view[beam][sub_row*SLOTS+:SLOTS] =
            or_older[(beam*SLOTS+sub_row)*NS+beam*SLOTS+:SLOTS];
      end
    end
  endgenerate

  assign or_view = or_beam_view[or_sel_beam];

endmodule
