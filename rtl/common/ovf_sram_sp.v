// ----------------------------------------------------------------------------
// ovf_sram_sp.v: single-port RAM wrapper with sleep
// ----------------------------------------------------------------------------
module ovf_sram_sp #(
    parameter integer WIDTH      = 32,
    parameter integer DEPTH      = 256,
    parameter integer IN_STAGES  = 0,
    parameter integer OUT_STAGES = 0,
    parameter integer FLOP_BITS  = 4096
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
  localparam integer MACRO_COUNT = 9;

  // One register copy drives at most GROUP_PINS macros, and one copy of an
  // earlier stage drives at most TREE_FANOUT copies. Both are powers of two.
  localparam integer GROUP_PINS = 4;
  localparam integer TREE_FANOUT = 4;
  localparam integer FANOUT_SHIFT = 2;

  localparam integer REQ_W = 3 + ADDR_W + WIDTH;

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

  // largest power of two not above value, at least one
  function integer floor_pow2;
    input integer value;
    begin
      floor_pow2 = 1;
      while (floor_pow2 * 2 <= value) begin
        floor_pow2 = floor_pow2 * 2;
      end
    end
  endfunction

  // ceil(count / 2^shift)
  function integer div_up;
    input integer count;
    input integer shift;
    begin
      div_up = (count + (1 << shift) - 1) >> shift;
    end
  endfunction

  // ==========================================================================
  // Flop storage
  // ==========================================================================
  // The flow refuses flop memories over 4,096 bits, so FLOP_BITS may only
  // lower the default.
  generate
    if (BITS <= FLOP_BITS || USE_MACROS == 0) begin : g_array
      reg  [ WIDTH-1:0] mem         [0:DEPTH-1];
      reg  [ WIDTH-1:0] rdata_reg;
      wire [ REQ_W-1:0] request;
      wire [ REQ_W-1:0] late;
      wire              late_sleep;
      wire              late_ce;
      wire              late_we;
      wire [ADDR_W-1:0] late_addr;
      wire [ WIDTH-1:0] late_wdata;
      wire              late_access;

      assign request = {sleep, ce, we, addr, wdata};

      // request stages
      if (IN_STAGES > 0) begin : g_in
        reg     [REQ_W-1:0] stage_request[0:IN_STAGES-1];
        integer             stage;

        always @(posedge clk) begin
          stage_request[0] <= request;
          for (stage = 1; stage < IN_STAGES; stage = stage + 1) begin
            stage_request[stage] <= stage_request[stage-1];
          end
        end

        assign late = stage_request[IN_STAGES-1];
      end else begin : g_in_none
        assign late = request;
      end

      assign {late_sleep, late_ce, late_we, late_addr, late_wdata} = late;
      assign late_access = late_ce & ~late_sleep;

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
        if (late_access & late_we) begin
          mem[late_addr] <= late_wdata;
        end
        if (late_access & ~late_we) begin
          rdata_reg <= mem[late_addr];
        end
`ifdef VERILATOR
        // Sleep loses the contents, so scramble the array and the read
        // register on entry to let tests see the loss. Only the simulator
        // model does this, because synthesis and yosys cannot use $random.
        sleep_prev <= late_sleep;
        if (late_sleep & ~sleep_prev) begin
          for (word = 0; word < DEPTH; word = word + 1) begin
            mem[word] <= random_word(word);
          end
          rdata_reg <= random_word(DEPTH);
        end
`endif
      end

      // read data stages, held between reads like the macro outputs
      if (OUT_STAGES > 0) begin : g_out
        reg     [OUT_STAGES-1:0] stage_valid;
        reg     [     WIDTH-1:0] stage_data  [0:OUT_STAGES-1];
        integer                  stage;

        always @(posedge clk) begin
          stage_valid[0] <= late_access & ~late_we;
          if (stage_valid[0]) begin
            stage_data[0] <= rdata_reg;
          end
          for (stage = 1; stage < OUT_STAGES; stage = stage + 1) begin
            stage_valid[stage] <= stage_valid[stage-1];
            if (stage_valid[stage]) begin
              stage_data[stage] <= stage_data[stage-1];
            end
          end
        end

        assign rdata = stage_data[OUT_STAGES-1];
      end else begin : g_out_none
        assign rdata = rdata_reg;
      end
    end else begin : g_macro
      // ======================================================================
      // Macro storage
      // ======================================================================
      localparam integer MACRO = pick_macro(WIDTH, DEPTH);
      localparam integer M_DEPTH = macro_depth(MACRO);
      localparam integer M_WIDTH = macro_width(MACRO);
      localparam integer M_ADDR_W = $clog2(M_DEPTH);
      localparam integer COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam integer ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer WIDE = COLS * M_WIDTH;

      // macro rows per register copy, and the copies of each stage
      localparam integer GROUP_ROWS = floor_pow2((GROUP_PINS > COLS) ? GROUP_PINS / COLS : 1);
      localparam integer GROUP_SHIFT = $clog2(GROUP_ROWS);
      localparam integer GROUPS = div_up(ROWS, GROUP_SHIFT);

      // The padding bits of the macros and the low row bits of each mux level
      // are left unread.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [         ROWS*WIDE-1:0] tile_rdata;
      wire [         ROWS*COLS-1:0] tile_ce;
      wire [         ROWS*COLS-1:0] tile_we;
      wire [ROWS*COLS*M_ADDR_W-1:0] tile_addr;
      wire [         ROWS*WIDE-1:0] tile_wdata;
      wire [             ROW_W-1:0] row;
      wire [          M_ADDR_W-1:0] macro_addr;
      wire                          late_read;
      wire [             ROW_W-1:0] late_row;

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

      // ----------------------------------------------------------------------
      // Request distribution
      // ----------------------------------------------------------------------
      genvar tile_row;
      genvar tile_col;
      genvar stage;
      genvar copy;

      if (IN_STAGES == 0) begin : g_direct
        for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
          for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
            assign tile_ce[tile_row*COLS+tile_col] = ce & ~sleep & (row == tile_row);
            assign tile_we[tile_row*COLS+tile_col] = we;
            assign tile_addr[(tile_row*COLS+tile_col)*M_ADDR_W+:M_ADDR_W] = macro_addr;
          end
          if (WIDE > WIDTH) begin : g_pad
            assign tile_wdata[tile_row*WIDE+:WIDE] = {{(WIDE - WIDTH) {1'b0}}, wdata};
          end else begin : g_no_pad
            assign tile_wdata[tile_row*WIDE+:WIDE] = wdata;
          end
        end

        assign late_read = ce & ~sleep & ~we;
        assign late_row  = row;
      end else begin : g_staged
        // Stages ahead of the last form a tree of full request copies. The
        // address and data copies load only with an access, so that idle
        // cycles do not toggle the long nets to the macros.
        for (stage = 1; stage < IN_STAGES; stage = stage + 1) begin : g_tree
          localparam integer COPIES = div_up(GROUPS, FANOUT_SHIFT * (IN_STAGES - stage));
          reg [COPIES-1:0] copy_sleep;
          reg [COPIES-1:0] copy_ce;
          reg [COPIES-1:0] copy_we;
          reg [COPIES*ROW_W-1:0] copy_row;
          reg [COPIES*M_ADDR_W-1:0] copy_addr;
          reg [COPIES*WIDTH-1:0] copy_wdata;

          for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
            wire                source_sleep;
            wire                source_ce;
            wire                source_we;
            wire [   ROW_W-1:0] source_row;
            wire [M_ADDR_W-1:0] source_addr;
            wire [   WIDTH-1:0] source_wdata;

            if (stage == 1) begin : g_port
              assign source_sleep = sleep;
              assign source_ce    = ce;
              assign source_we    = we;
              assign source_row   = row;
              assign source_addr  = macro_addr;
              assign source_wdata = wdata;
            end else begin : g_prior
              localparam integer SOURCE = copy >> FANOUT_SHIFT;
              assign source_sleep = g_tree[stage-1].copy_sleep[SOURCE];
              assign source_ce    = g_tree[stage-1].copy_ce[SOURCE];
              assign source_we    = g_tree[stage-1].copy_we[SOURCE];
              assign source_row   = g_tree[stage-1].copy_row[SOURCE*ROW_W+:ROW_W];
              assign source_addr  = g_tree[stage-1].copy_addr[SOURCE*M_ADDR_W+:M_ADDR_W];
              assign source_wdata = g_tree[stage-1].copy_wdata[SOURCE*WIDTH+:WIDTH];
            end

            // keep stops synthesis from merging the copies back into one
            (* keep *)
            always @(posedge clk) begin
              copy_sleep[copy] <= source_sleep;
              copy_ce[copy]    <= source_ce;
              if (source_ce) begin
                copy_we[copy]                      <= source_we;
                copy_row[copy*ROW_W+:ROW_W]        <= source_row;
                copy_addr[copy*M_ADDR_W+:M_ADDR_W] <= source_addr;
                copy_wdata[copy*WIDTH+:WIDTH]      <= source_wdata;
              end
            end
          end
        end

        // last stage, one copy per group with decoded macro enables
        for (copy = 0; copy < GROUPS; copy = copy + 1) begin : g_group
          localparam integer SOURCE = copy >> FANOUT_SHIFT;
          localparam integer FIRST = copy * GROUP_ROWS;
          localparam integer COUNT = (ROWS - FIRST < GROUP_ROWS) ? ROWS - FIRST : GROUP_ROWS;
          localparam [ROW_W-GROUP_SHIFT-1:0] GROUP_ID = copy;
          wire                source_sleep;
          wire                source_ce;
          wire                source_we;
          wire [   ROW_W-1:0] source_row;
          wire [M_ADDR_W-1:0] source_addr;
          wire [   WIDTH-1:0] source_wdata;
          wire                source_hit;
          reg  [   COUNT-1:0] group_ce;
          reg                 group_we;
          reg  [M_ADDR_W-1:0] group_addr;
          reg  [   WIDTH-1:0] group_wdata;

          if (IN_STAGES == 1) begin : g_port
            assign source_sleep = sleep;
            assign source_ce    = ce;
            assign source_we    = we;
            assign source_row   = row;
            assign source_addr  = macro_addr;
            assign source_wdata = wdata;
          end else begin : g_prior
            assign source_sleep = g_tree[IN_STAGES-1].copy_sleep[SOURCE];
            assign source_ce    = g_tree[IN_STAGES-1].copy_ce[SOURCE];
            assign source_we    = g_tree[IN_STAGES-1].copy_we[SOURCE];
            assign source_row   = g_tree[IN_STAGES-1].copy_row[SOURCE*ROW_W+:ROW_W];
            assign source_addr  = g_tree[IN_STAGES-1].copy_addr[SOURCE*M_ADDR_W+:M_ADDR_W];
            assign source_wdata = g_tree[IN_STAGES-1].copy_wdata[SOURCE*WIDTH+:WIDTH];
          end

          if (GROUPS > 1) begin : g_hit
            assign source_hit = source_row[ROW_W-1:GROUP_SHIFT] == GROUP_ID;
          end else begin : g_hit_one
            assign source_hit = 1'b1;
          end

          genvar member;
          for (member = 0; member < COUNT; member = member + 1) begin : g_member
            localparam integer ROW_ID = FIRST + member;
            always @(posedge clk) begin
              group_ce[member] <= source_ce && !source_sleep && (source_row == ROW_ID[ROW_W-1:0]);
            end
          end

          (* keep *)
          always @(posedge clk) begin
            if (source_ce && source_hit) begin
              group_we    <= source_we;
              group_addr  <= source_addr;
              group_wdata <= source_wdata;
            end
          end

          for (tile_row = FIRST; tile_row < FIRST + COUNT; tile_row = tile_row + 1) begin : g_row
            for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
              assign tile_ce[tile_row*COLS+tile_col] = group_ce[tile_row-FIRST];
              assign tile_we[tile_row*COLS+tile_col] = group_we;
              assign tile_addr[(tile_row*COLS+tile_col)*M_ADDR_W+:M_ADDR_W] = group_addr;
            end
            if (WIDE > WIDTH) begin : g_pad
              assign tile_wdata[tile_row*WIDE+:WIDE] = {{(WIDE - WIDTH) {1'b0}}, group_wdata};
            end else begin : g_no_pad
              assign tile_wdata[tile_row*WIDE+:WIDE] = group_wdata;
            end
          end
        end

        // one control copy beside the groups for the read data select
        reg             track_read;
        reg [ROW_W-1:0] track_row;

        if (IN_STAGES == 1) begin : g_track_port
          always @(posedge clk) begin
            track_read <= ce & ~sleep & ~we;
            if (ce) begin
              track_row <= row;
            end
          end
        end else begin : g_track_prior
          always @(posedge clk) begin
            track_read <= g_tree[IN_STAGES-1].copy_ce[0] & ~g_tree[IN_STAGES-1].copy_sleep[0] &
                ~g_tree[IN_STAGES-1].copy_we[0];
            if (g_tree[IN_STAGES-1].copy_ce[0]) begin
              track_row <= g_tree[IN_STAGES-1].copy_row[ROW_W-1:0];
            end
          end
        end

        assign late_read = track_read;
        assign late_row  = track_row;
      end

      // ----------------------------------------------------------------------
      // Macros
      // ----------------------------------------------------------------------
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
          ovf_sram_macro #(
              .M_DEPTH(M_DEPTH),
              .M_WIDTH(M_WIDTH)
          ) u_macro (
              .clk  (clk),
              .ce   (tile_ce[tile_row*COLS+tile_col]),
              .we   (tile_we[tile_row*COLS+tile_col]),
              .addr (tile_addr[(tile_row*COLS+tile_col)*M_ADDR_W+:M_ADDR_W]),
              .wdata(tile_wdata[tile_row*WIDE+tile_col*M_WIDTH+:M_WIDTH]),
              .rdata(tile_rdata[(tile_row*COLS+tile_col)*M_WIDTH+:M_WIDTH])
          );
        end
      end

      // ----------------------------------------------------------------------
      // Read data mux tree
      // ----------------------------------------------------------------------
      // Level 0 is the macro rows, level 1 the groups of the request side and
      // each later level TREE_FANOUT nodes of the one before. Levels 1 to
      // OUT_STAGES are registered and load only with the data of a read, so
      // rdata holds between reads as a macro output does.
      reg [OUT_STAGES:0] select_valid;
      reg [ROW_W*(OUT_STAGES+1)-1:0] select_row;
      wire [ROWS*WIDTH-1:0] row_data;

      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row_data
        assign row_data[tile_row*WIDTH+:WIDTH] = tile_rdata[tile_row*WIDE+:WIDTH];
      end

      always @(posedge clk) begin : b_select
        integer level;
        select_valid[0] <= late_read;
        if (late_read) begin
          select_row[ROW_W-1:0] <= late_row;
        end
        for (level = 1; level <= OUT_STAGES; level = level + 1) begin
          select_valid[level] <= select_valid[level-1];
          if (select_valid[level-1]) begin
            select_row[level*ROW_W+:ROW_W] <= select_row[(level-1)*ROW_W+:ROW_W];
          end
        end
      end

      for (stage = 1; stage <= OUT_STAGES; stage = stage + 1) begin : g_level
        localparam integer SHIFT = GROUP_SHIFT + FANOUT_SHIFT * (stage - 1);
        localparam integer CHILD_SHIFT = (stage == 1) ? 0 : SHIFT - FANOUT_SHIFT;
        localparam integer RADIX = (stage == 1) ? GROUP_ROWS : TREE_FANOUT;
        localparam integer NODES = div_up(ROWS, SHIFT);
        localparam integer CHILDREN = div_up(ROWS, CHILD_SHIFT);
        reg  [      NODES*WIDTH-1:0] node_data;
        wire [NODES*RADIX*WIDTH-1:0] child_data;
        wire [        ROW_W+SHIFT:0] pick_row;

        if (stage == 1) begin : g_first
          assign child_data[CHILDREN*WIDTH-1:0] = row_data;
        end else begin : g_later
          assign child_data[CHILDREN*WIDTH-1:0] = g_level[stage-1].node_data;
        end
        if (NODES * RADIX > CHILDREN) begin : g_fill
          assign child_data[NODES*RADIX*WIDTH-1:CHILDREN*WIDTH] = {((NODES * RADIX - CHILDREN) * WIDTH) {1'b0}};
        end

        assign pick_row = {{(SHIFT + 1) {1'b0}}, select_row[(stage-1)*ROW_W+:ROW_W]};

        for (copy = 0; copy < NODES; copy = copy + 1) begin : g_node
          localparam [ROW_W:0] NODE_ID = copy;
          wire                   node_hit;
          wire [RADIX*WIDTH-1:0] node_children = child_data[copy*RADIX*WIDTH+:RADIX*WIDTH];

          if (NODES > 1) begin : g_hit
            assign node_hit = pick_row[ROW_W+SHIFT:SHIFT] == NODE_ID;
          end else begin : g_hit_one
            assign node_hit = 1'b1;
          end

          if (RADIX > 1) begin : g_mux
            wire [$clog2(RADIX)-1:0] child = pick_row[CHILD_SHIFT+:$clog2(RADIX)];
            always @(posedge clk) begin
              if (select_valid[stage-1] && node_hit) begin
                node_data[copy*WIDTH+:WIDTH] <= node_children[child*WIDTH+:WIDTH];
              end
            end
          end else begin : g_pass
            always @(posedge clk) begin
              if (select_valid[stage-1] && node_hit) begin
                node_data[copy*WIDTH+:WIDTH] <= node_children;
              end
            end
          end
        end
      end

      // last level, combinational
      if (OUT_STAGES == 0) begin : g_final_rows
        assign rdata = row_data[select_row[ROW_W-1:0]*WIDTH+:WIDTH];
      end else begin : g_final_nodes
        localparam integer SHIFT = GROUP_SHIFT + FANOUT_SHIFT * (OUT_STAGES - 1);
        wire [ROW_W+SHIFT:0] final_row = {
          {(SHIFT + 1) {1'b0}}, select_row[OUT_STAGES*ROW_W+:ROW_W]
        };
        wire [ROW_W:0] final_node = final_row[ROW_W+SHIFT:SHIFT];
        assign rdata = g_level[OUT_STAGES].node_data[final_node*WIDTH+:WIDTH];
      end
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
