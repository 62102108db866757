// ----------------------------------------------------------------------------
// ovf_sram_macro_tb.sv: one macro behind the RAM wrapper ports
// ----------------------------------------------------------------------------
// The wrapper's footprint choice never selects some macro sizes, so this
// harness drives ovf_sram_macro at such a size directly. The parameters and
// ports are those of ovf_sram_sp, so that the same tests run on it.
module ovf_sram_macro_tb #(
    parameter integer WIDTH      = 256,
    parameter integer DEPTH      = 64,
    parameter integer IN_STAGES  = 0,
    parameter integer OUT_STAGES = 0,
    parameter integer USE_MACROS = 1
) (
    input  logic                     clk,
    input  logic                     sleep,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // a sleeping wrapper drops the access
  logic macro_ce;

  assign macro_ce = ce & ~sleep;

  ovf_sram_macro #(
      .M_DEPTH(DEPTH),
      .M_WIDTH(WIDTH)
  ) u_macro (
      .clk  (clk),
      .ce   (macro_ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

endmodule
