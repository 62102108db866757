// ----------------------------------------------------------------------------
// fakeram7_models.v: simulation models of the ASAP7 fakeram macros
// ----------------------------------------------------------------------------
// Behaviour assumed for the macros, which come without a model: one access
// per cycle while ce_in is high, a write when we_in is high, otherwise a read
// whose data appears after the clock edge and holds until the next read.

module ovf_fakeram_model #(
    parameter integer WORDS = 64,
    parameter integer BITS  = 21
) (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer ADDR_W = $clog2(WORDS);

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [BITS-1:0] wd_in;
  output reg [BITS-1:0] rd_out;

  reg [BITS-1:0] mem[0:WORDS-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_64x21 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [20:0] wd_in;
  output [20:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(64),
      .BITS (21)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x25 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [24:0] wd_in;
  output [24:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(64),
      .BITS (25)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x28 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [27:0] wd_in;
  output [27:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(64),
      .BITS (28)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(64),
      .BITS (256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [6:0] addr_in;
  input [63:0] wd_in;
  output [63:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [31:0] wd_in;
  output [31:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(256),
      .BITS (32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x34 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [33:0] wd_in;
  output [33:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(256),
      .BITS (34)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(256),
      .BITS (256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [10:0] addr_in;
  input [38:0] wd_in;
  output [38:0] rd_out;

  ovf_fakeram_model #(
      .WORDS(2048),
      .BITS (39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
