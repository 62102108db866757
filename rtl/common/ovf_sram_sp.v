// ----------------------------------------------------------------------------
// ovf_sram_sp.v: single-port RAM wrapper with sleep
// ----------------------------------------------------------------------------
module ovf_sram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    clk,
    sleep,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer BITS = WIDTH * DEPTH;
  localparam integer FLOP_LIMIT = 4096;
  localparam integer MACRO_COUNT = 9;

`ifdef SYNTHESIS
  localparam integer USE_MACROS = 1;
`elsif OVF_SRAM_MACROS
  localparam integer USE_MACROS = 1;
`else
  localparam integer USE_MACROS = 0;
`endif

  input clk;
  input sleep;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  // ==========================================================================
  // Macro table
  // ==========================================================================
  // The footprint is the macro outline grown by the 2 um placement halo on
  // every side, in um^2, so that many small macros are charged for their halos.
  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 64;
        1: macro_depth = 64;
        2: macro_depth = 64;
        3: macro_depth = 64;
        4: macro_depth = 128;
        5: macro_depth = 256;
        6: macro_depth = 256;
        7: macro_depth = 256;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 256;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_footprint;
    input integer index;
    begin
      case (index)
        0: macro_footprint = 145;
        1: macro_footprint = 171;
        2: macro_footprint = 186;
        3: macro_footprint = 1892;
        4: macro_footprint = 530;
        5: macro_footprint = 569;
        6: macro_footprint = 595;
        7: macro_footprint = 3278;
        default: macro_footprint = 4151;
      endcase
    end
  endfunction

  // smallest total footprint, the first macro in table order on a tie
  function integer pick_macro;
    input integer width;
    input integer depth;
    integer index;
    integer cost;
    integer best_cost;
    begin
      pick_macro = 0;
      best_cost  = 0;
      for (index = 0; index < MACRO_COUNT; index = index + 1) begin
        cost = ((width + macro_width(index) - 1) / macro_width(index)) *
            ((depth + macro_depth(index) - 1) / macro_depth(index)) * macro_footprint(index);
        if (index == 0 || cost < best_cost) begin
          pick_macro = index;
          best_cost  = cost;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================
  wire access;

  assign access = ce & ~sleep;

  generate
    if (BITS <= FLOP_LIMIT || USE_MACROS == 0) begin : g_array
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

`ifdef VERILATOR
      reg     sleep_prev;
      integer word;

      function [WIDTH-1:0] random_word;
        input integer salt;
        integer bit_index;
        begin
          for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
            random_word[bit_index] = (($random ^ salt) & 1) != 0;
          end
        end
      endfunction
`endif

      always @(posedge clk) begin
        if (access & we) begin
          mem[addr] <= wdata;
        end
        if (access & ~we) begin
          rdata_reg <= mem[addr];
        end
`ifdef VERILATOR
        // Sleep loses the contents, so scramble the array and the read
        // register on entry to let tests see the loss. Only the simulator
        // model does this, because synthesis and yosys cannot use $random.
        sleep_prev <= sleep;
        if (sleep & ~sleep_prev) begin
          for (word = 0; word < DEPTH; word = word + 1) begin
            mem[word] <= random_word(word);
          end
          rdata_reg <= random_word(DEPTH);
        end
`endif
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      localparam integer MACRO = pick_macro(WIDTH, DEPTH);
      localparam integer M_DEPTH = macro_depth(MACRO);
      localparam integer M_WIDTH = macro_width(MACRO);
      localparam integer M_ADDR_W = $clog2(M_DEPTH);
      localparam integer COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam integer ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer WIDE = COLS * M_WIDTH;

      wire [ M_ADDR_W-1:0] macro_addr;
      wire [    ROW_W-1:0] row;
      wire [     WIDE-1:0] wdata_wide;
      wire [ROWS*WIDE-1:0] tile_rdata;
      reg  [    ROW_W-1:0] read_row;

      // address split
      if (ROWS > 1) begin : g_rows
        assign macro_addr = addr[M_ADDR_W-1:0];
        assign row        = addr[ADDR_W-1:M_ADDR_W];
      end else if (M_ADDR_W > ADDR_W) begin : g_short
        assign macro_addr = {{(M_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row        = 1'b0;
      end else begin : g_exact
        assign macro_addr = addr;
        assign row        = 1'b0;
      end

      // data padding
      if (WIDE > WIDTH) begin : g_pad
        assign wdata_wide = {{(WIDE - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_wide = wdata;
      end

      // tiles
      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
          ovf_sram_macro #(
              .M_DEPTH(M_DEPTH),
              .M_WIDTH(M_WIDTH)
          ) u_macro (
              .clk  (clk),
              .ce   (access & (row == tile_row)),
              .we   (we),
              .addr (macro_addr),
              .wdata(wdata_wide[tile_col*M_WIDTH+:M_WIDTH]),
              .rdata(tile_rdata[(tile_row*COLS+tile_col)*M_WIDTH+:M_WIDTH])
          );
        end
      end

      // read row select, held like the macro outputs
      always @(posedge clk) begin
        if (access & ~we) begin
          read_row <= row;
        end
      end

      assign rdata = tile_rdata[read_row*WIDE+:WIDTH];
    end
  endgenerate

endmodule
