// ----------------------------------------------------------------------------
// ovf_dd_plan.v: banked plan RAM and plan header
// ----------------------------------------------------------------------------
module ovf_dd_plan #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    win_wr_valid,
    win_wr_sel,
    win_wr_addr,
    win_wr_data,
    win_wr_bank,
    act_bank,
    fetch_valid,
    fetch_group,
    fetch_data,
    hdr_loaded,
    hdr_warmup,
    hdr_level_end
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer WAYS = ENGINE_LANES;
  localparam integer WAY_W = $clog2(WAYS);
  localparam integer GROUP_W = PLAN_ADDR_W - WAY_W;
  localparam integer GROUPS = PLAN_DEPTH / WAYS;
  localparam integer HALF_W = PLAN_ENTRY_W / 2;
  localparam integer WARMUP_W = 16;
  localparam [2:0] SEL_HEADER = 3'd0;
  localparam [2:0] SEL_ENTRIES = 3'd4;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire win_wr_valid;
  input wire [2:0] win_wr_sel;
  input wire [15:0] win_wr_addr;
  input wire [31:0] win_wr_data;
  input wire win_wr_bank;
  input wire act_bank;
  input wire fetch_valid;
  input wire [GROUP_W-1:0] fetch_group;
  output wire [WAYS*PLAN_ENTRY_W-1:0] fetch_data;
  output wire hdr_loaded;
  output wire [WARMUP_W-1:0] hdr_warmup;
  output wire [LEVELS*PLAN_ADDR_W-1:0] hdr_level_end;

  // ==========================================================================
  // Window input register
  // ==========================================================================
  // The window bus is registered once on entry, because it fans out to every
  // table copy of the unit and arrives from the register block.
  reg        pl_win_valid;
  reg [ 2:0] pl_win_sel;
  reg [15:0] pl_win_addr;
  reg [31:0] pl_win_data;
  reg        pl_win_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_win_valid <= 1'b0;
    end else begin
      pl_win_valid <= win_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (win_wr_valid) begin
      pl_win_sel  <= win_wr_sel;
      pl_win_addr <= win_wr_addr;
      pl_win_data <= win_wr_data;
      pl_win_bank <= win_wr_bank;
    end
  end

  // ==========================================================================
  // Signals
  // ==========================================================================
  wire                              pl_entry_wr;
  // the window index can exceed the plan depth, which is checked in full
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [                   15:0] pl_entry_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                              pl_entry_half;
  wire    [              WAY_W-1:0] pl_entry_way;
  wire    [            GROUP_W-1:0] pl_entry_group;
  wire                              pl_hdr_wr;
  reg                               pl_read_bank_q;

  reg     [                    1:0] pl_loaded;
  reg     [           WARMUP_W-1:0] pl_warmup      [0:1];
  reg     [ LEVELS*PLAN_ADDR_W-1:0] pl_level_end   [0:1];
  wire    [2*WAYS*PLAN_ENTRY_W-1:0] pl_rdata;

  integer                           level;

  // ==========================================================================
  // Window decode
  // ==========================================================================
  assign pl_entry_wr = pl_win_valid && (pl_win_sel == SEL_ENTRIES) && ({17'd0, pl_win_addr[15:1]} < PLAN_DEPTH);
  assign pl_entry_idx = {1'b0, pl_win_addr[15:1]};
  assign pl_entry_half = pl_win_addr[0];
  assign pl_entry_way = pl_entry_idx[WAY_W-1:0];
  assign pl_entry_group = pl_entry_idx[PLAN_ADDR_W-1:WAY_W];
  assign pl_hdr_wr = pl_win_valid && (pl_win_sel == SEL_HEADER);

  // ==========================================================================
  // Entry RAMs
  // ==========================================================================
  // One RAM per copy, way and half entry, so that a window write never meets
  // a fetch of the active copy and needs no write mask.
  genvar copy_g;
  genvar way_g;
  genvar half_g;
  generate
    for (copy_g = 0; copy_g < 2; copy_g = copy_g + 1) begin : g_copy
      for (way_g = 0; way_g < WAYS; way_g = way_g + 1) begin : g_way
        for (half_g = 0; half_g < 2; half_g = half_g + 1) begin : g_half
          wire pl_wr_hit;
          wire pl_rd_hit;

          assign pl_wr_hit = pl_entry_wr && (pl_win_bank == copy_g) &&
              (pl_entry_way == way_g) && (pl_entry_half == half_g);
          assign pl_rd_hit = fetch_valid && (act_bank == copy_g);

          ovf_sram_sp #(
              .WIDTH(HALF_W),
              .DEPTH(GROUPS)
          ) u_ram (
              .clk  (clk),
              .sleep(1'b0),
              .ce   (pl_wr_hit | pl_rd_hit),
              .we   (pl_wr_hit),
              .addr (pl_wr_hit ? pl_entry_group : fetch_group),
              .wdata(pl_win_data),
              .rdata(pl_rdata[((copy_g*WAYS+way_g)*2+half_g)*HALF_W+:HALF_W])
          );
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_read_bank_q <= 1'b0;
    end else if (fetch_valid) begin
      pl_read_bank_q <= act_bank;
    end
  end

  assign fetch_data = pl_read_bank_q ? pl_rdata[2*WAYS*PLAN_ENTRY_W-1:WAYS*PLAN_ENTRY_W] :
      pl_rdata[WAYS*PLAN_ENTRY_W-1:0];

  // ==========================================================================
  // Header
  // ==========================================================================
  // Word 0 marks the copy loaded, so a copy never written runs no operation.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_loaded       <= 2'b00;
      pl_warmup[0]    <= {WARMUP_W{1'b0}};
      pl_warmup[1]    <= {WARMUP_W{1'b0}};
      pl_level_end[0] <= {(LEVELS * PLAN_ADDR_W) {1'b0}};
      pl_level_end[1] <= {(LEVELS * PLAN_ADDR_W) {1'b0}};
    end else if (pl_hdr_wr) begin
      if (pl_win_addr == 16'd0) begin
        pl_loaded[pl_win_bank] <= 1'b1;
        pl_warmup[pl_win_bank] <= pl_win_data[WARMUP_W-1:0];
      end
      for (level = 0; level < LEVELS; level = level + 1) begin
        if ({16'd0, pl_win_addr} == level + 1) begin
          pl_level_end[pl_win_bank][level*PLAN_ADDR_W+:PLAN_ADDR_W] <= pl_win_data[PLAN_ADDR_W-1:0];
        end
      end
    end
  end

  assign hdr_loaded    = pl_loaded[act_bank];
  assign hdr_warmup    = pl_warmup[act_bank];
  assign hdr_level_end = pl_level_end[act_bank];

endmodule
