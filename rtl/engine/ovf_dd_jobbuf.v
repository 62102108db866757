// ----------------------------------------------------------------------------
// ovf_dd_jobbuf.v: job buffer, one RAM per slot
// ----------------------------------------------------------------------------
module ovf_dd_jobbuf #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    dec_jb_valid,
    dec_jb_slot,
    dec_jb_beam,
    dec_jb_word,
    dec_jb_data,
    rd_valid,
    rd_slot,
    rd_beam,
    rd_word,
    rd_data
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer WORD_W = CHAN_W - 4;
  localparam integer WORDS = N_BEAM << WORD_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire dec_jb_valid;
  input wire [SLOT_W-1:0] dec_jb_slot;
  input wire [BEAM_W-1:0] dec_jb_beam;
  input wire [WORD_W-1:0] dec_jb_word;
  input wire [63:0] dec_jb_data;
  input wire rd_valid;
  input wire [SLOT_W-1:0] rd_slot;
  input wire [BEAM_W-1:0] rd_beam;
  input wire [WORD_W-1:0] rd_word;
  output wire [63:0] rd_data;

  // ==========================================================================
  // Slot RAMs
  // ==========================================================================
  // The decimator only writes slots that hold no queued job, so a write and
  // the engine's read never meet in one RAM.
  wire [JOB_SLOTS*64-1:0] jb_rdata;
  reg  [      SLOT_W-1:0] jb_rd_slot_q;

  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < JOB_SLOTS; slot_g = slot_g + 1) begin : g_slot
      wire jb_wr_hit;
      wire jb_rd_hit;

      assign jb_wr_hit = dec_jb_valid && (dec_jb_slot == slot_g);
      assign jb_rd_hit = rd_valid && (rd_slot == slot_g);

      ovf_sram_sp #(
          .WIDTH(64),
          .DEPTH(WORDS)
      ) u_ram (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (jb_wr_hit | jb_rd_hit),
          .we   (jb_wr_hit),
          .addr (jb_wr_hit ? {dec_jb_beam, dec_jb_word} : {rd_beam, rd_word}),
          .wdata(dec_jb_data),
          .rdata(jb_rdata[slot_g*64+:64])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jb_rd_slot_q <= {SLOT_W{1'b0}};
    end else if (rd_valid) begin
      jb_rd_slot_q <= rd_slot;
    end
  end

  assign rd_data = jb_rdata[jb_rd_slot_q*64+:64];

endmodule
