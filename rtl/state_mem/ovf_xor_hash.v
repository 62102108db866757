// ----------------------------------------------------------------------------
// ovf_xor_hash.v: state-memory address to bank and row
// ----------------------------------------------------------------------------
// The map is the XOR address matrix of the banked-memory pattern in the paper
// on a two-port PCM virtually pipelined memory (section IV). The bank is the
// low address bits XORed with every higher group of the same width, and the
// row is the higher bits unchanged, so the matrix is unit upper triangular
// and invertible.
module ovf_xor_hash #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer SM_BANKS     = 0
) (
    addr,
    bank,
    row
);

  `include "ovf_params.vh"

  // 0 takes the bank count of ovf_params.vh, formal runs use fewer
  localparam integer BANKS = (SM_BANKS > 0) ? SM_BANKS : STATE_BANKS;
  localparam integer HASH_W = $clog2(BANKS);
  localparam integer ROW_W = SM_ADDR_W - HASH_W;

  input wire [SM_ADDR_W-1:0] addr;
  output reg [HASH_W-1:0] bank;
  output wire [ROW_W-1:0] row;

  integer bit_index;
  integer fold;

  assign row = addr[SM_ADDR_W-1:HASH_W];

  // ==========================================================================
  // Bank bits
  // ==========================================================================
  always @* begin
    for (bit_index = 0; bit_index < HASH_W; bit_index = bit_index + 1) begin
      bank[bit_index] = addr[bit_index];
      for (fold = 1; fold * HASH_W < SM_ADDR_W; fold = fold + 1) begin
        if (bit_index + fold * HASH_W < SM_ADDR_W) begin
          bank[bit_index] = bank[bit_index] ^ addr[bit_index+fold*HASH_W];
        end
      end
    end
  end

endmodule
