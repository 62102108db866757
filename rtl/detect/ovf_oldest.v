// ----------------------------------------------------------------------------
// ovf_oldest.v: first set entry under a pairwise order
// ----------------------------------------------------------------------------
module ovf_oldest #(
    parameter integer N = 8
) (
    ol_mask,
    ol_older,
    ol_oldest,
    ol_index
);

  localparam integer INDEX_W = (N > 1) ? $clog2(N) : 1;

  input [N-1:0] ol_mask;
  input [N*N-1:0] ol_older;
  output [N-1:0] ol_oldest;
  output [INDEX_W-1:0] ol_index;

  // Entry i wins when no other set entry j has ol_older[i*N+j] clear. The
  // diagonal is ignored.
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      wire [N-1:0] ol_self;
      wire [N-1:0] ol_beaten;

      assign ol_self = {{(N - 1) {1'b0}}, 1'b1} << entry;
      assign ol_beaten = ol_mask & ~ol_older[entry*N+:N] & ~ol_self;
      assign ol_oldest[entry] = ol_mask[entry] & ~(|ol_beaten);
    end
  endgenerate

  // index of the winner, zero for an empty mask
  reg     [INDEX_W-1:0] ol_index_or;
  integer               i;

  always @(*) begin
    ol_index_or = {INDEX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (ol_oldest[i]) begin
        ol_index_or = ol_index_or | i[INDEX_W-1:0];
      end
    end
  end

  assign ol_index = ol_index_or;

endmodule
