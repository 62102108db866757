// ----------------------------------------------------------------------------
// ovf_sram_macro.v: one ASAP7 fakeram macro by size
// ----------------------------------------------------------------------------
module ovf_sram_macro #(
    parameter integer M_DEPTH = 64,
    parameter integer M_WIDTH = 21
) (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  localparam integer M_ADDR_W = $clog2(M_DEPTH);

  input clk;
  input ce;
  input we;
  input [M_ADDR_W-1:0] addr;
  input [M_WIDTH-1:0] wdata;
  output [M_WIDTH-1:0] rdata;

  wire macro_clk;

  // ==========================================================================
  // Macro clock gate
  // ==========================================================================
  // The fakeram macros draw their clock energy on every edge whatever ce, so
  // the clock reaches a macro only in the cycles of its own accesses. The
  // macros sit outside the scan chains, so the gate takes no test enable.
  ovf_clock_gate u_gate (
      .clk    (clk),
      .en     (ce),
      .test_en(1'b0),
      .gclk   (macro_clk)
  );

  // ==========================================================================
  // Macro instance
  // ==========================================================================
  generate
    if (M_DEPTH == 64 && M_WIDTH == 21) begin : g_64x21
      fakeram7_64x21 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (M_DEPTH == 64 && M_WIDTH == 25) begin : g_64x25
      fakeram7_64x25 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (M_DEPTH == 64 && M_WIDTH == 28) begin : g_64x28
      fakeram7_64x28 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (M_DEPTH == 64 && M_WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (M_DEPTH == 128 && M_WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (M_DEPTH == 256 && M_WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (M_DEPTH == 256 && M_WIDTH == 34) begin : g_256x34
      fakeram7_256x34 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (M_DEPTH == 256 && M_WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (macro_clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endgenerate

endmodule
