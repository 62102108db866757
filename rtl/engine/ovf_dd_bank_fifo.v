// ----------------------------------------------------------------------------
// ovf_dd_bank_fifo.v: banked FIFO with multiple pushes and pops
// ----------------------------------------------------------------------------
module ovf_dd_bank_fifo #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer WIDTH        = 14,
    parameter integer DEPTH        = 8192
) (
    clk,
    rst_n,
    flush,
    push_valid,
    push_data,
    push_drop,
    pop_count,
    head_data,
    avail,
    total
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer LANES = ENGINE_LANES;
  localparam integer BANKS = 2 * ENGINE_LANES;
  localparam integer BSEL_W = $clog2(BANKS);
  localparam integer BANK_DEPTH = DEPTH / BANKS;
  localparam integer BADDR_W = $clog2(BANK_DEPTH);
  localparam integer IDX_W = $clog2(DEPTH) + 1;
  localparam integer PF_DEPTH = 2 * BANKS;
  localparam integer PF_W = $clog2(PF_DEPTH);
  localparam integer CNT_W = $clog2(DEPTH + PF_DEPTH + 1) + 1;
  localparam integer LCNT_W = $clog2(LANES + 1);
  localparam integer BCNT_W = $clog2(BANKS + 1);

  localparam integer PF_ROOM = PF_DEPTH - BANKS;
  localparam [PF_W:0] PF_REFILL = PF_ROOM[PF_W:0];
  localparam [IDX_W-1:0] IDX_BANKS = BANKS[IDX_W-1:0];
  localparam [BCNT_W-1:0] CNT_BANKS = BANKS[BCNT_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [LANES-1:0] push_valid;
  input wire [LANES*WIDTH-1:0] push_data;
  output reg [LCNT_W-1:0] push_drop;
  input wire [LCNT_W-1:0] pop_count;
  output reg [LANES*WIDTH-1:0] head_data;
  output wire [PF_W:0] avail;
  output reg [CNT_W-1:0] total;

  // ==========================================================================
  // Signals
  // ==========================================================================
  reg                         bf_wr_phase;
  reg     [        IDX_W-1:0] bf_wr_idx;
  reg     [        IDX_W-1:0] bf_rd_idx;
  reg     [       LCNT_W-1:0] bf_stage_n;
  reg     [        WIDTH-1:0] bf_stage     [   0:LANES-1];
  reg     [        WIDTH-1:0] bf_pf        [0:PF_DEPTH-1];
  reg     [           PF_W:0] bf_pf_wp;
  reg     [           PF_W:0] bf_pf_rp;
  reg     [           PF_W:0] bf_pf_avail;
  reg     [       BCNT_W-1:0] bf_fill_n;
  reg     [       BSEL_W-1:0] bf_fill_bank;

  reg     [        WIDTH-1:0] bf_push_c    [   0:LANES-1];
  reg     [       LCNT_W-1:0] bf_push_n;
  reg     [       LCNT_W-1:0] bf_push_acc;
  reg     [        IDX_W-1:0] bf_ram_used;
  reg     [        IDX_W-1:0] bf_room;
  reg     [       BCNT_W-1:0] bf_wr_n;
  reg     [       BCNT_W-1:0] bf_rd_n;
  reg     [        IDX_W-1:0] bf_ram_fill;

  reg     [        BANKS-1:0] bf_ce;
  reg     [        BANKS-1:0] bf_we;
  reg     [BANKS*BADDR_W-1:0] bf_addr;
  reg     [  BANKS*WIDTH-1:0] bf_wdata;
  wire    [  BANKS*WIDTH-1:0] bf_rdata;

  reg     [       BSEL_W-1:0] bf_off;
  // the source index of a push never exceeds the lane count
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [       BSEL_W-1:0] bf_src;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [         PF_W-1:0] bf_pf_idx;

  integer                     lane;
  integer                     slot;
  integer                     bank;
  integer                     slot_2;
  integer                     slot_3;

  // bank of the slot-th element of a read that started at bank first
  function [BSEL_W-1:0] bf_src_bank;
    input [BSEL_W-1:0] first;
    input [BSEL_W-1:0] slot_index;
    begin
      bf_src_bank = first + slot_index;
    end
  endfunction

  // ==========================================================================
  // Push compaction
  // ==========================================================================
  always @* begin
    bf_push_n = {LCNT_W{1'b0}};
    for (slot = 0; slot < LANES; slot = slot + 1) begin
      bf_push_c[slot] = {WIDTH{1'b0}};
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (push_valid[lane]) begin
        bf_push_c[bf_push_n[LCNT_W-2:0]] = push_data[lane*WIDTH+:WIDTH];
        bf_push_n = bf_push_n + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Capacity
  // ==========================================================================
  // Pushes beyond the capacity are dropped, which only a bad plan causes.
  always @* begin
    bf_ram_used = bf_wr_idx - bf_rd_idx + {{(IDX_W - LCNT_W) {1'b0}}, bf_stage_n};
    bf_room     = DEPTH[IDX_W-1:0] - bf_ram_used;
    if ({{(IDX_W - LCNT_W) {1'b0}}, bf_push_n} > bf_room) begin
      bf_push_acc = bf_room[LCNT_W-1:0];
    end else begin
      bf_push_acc = bf_push_n;
    end
    push_drop = bf_push_n - bf_push_acc;
  end

  // ==========================================================================
  // Bank accesses
  // ==========================================================================
  // Even and odd cycles alternate between writing and reading the banks, so
  // that eight consecutive elements always fall in eight different banks.
  always @* begin
    bf_ce = {BANKS{1'b0}};
    bf_we = {BANKS{1'b0}};
    bf_addr = {(BANKS * BADDR_W) {1'b0}};
    bf_wdata = {(BANKS * WIDTH) {1'b0}};
    bf_off = {BSEL_W{1'b0}};
    bf_src = {BSEL_W{1'b0}};
    bf_wr_n = {{(BCNT_W - LCNT_W) {1'b0}}, bf_stage_n} + {{(BCNT_W - LCNT_W) {1'b0}}, bf_push_acc};
    bf_ram_fill = bf_wr_idx - bf_rd_idx;
    bf_rd_n = {BCNT_W{1'b0}};
    if (!bf_wr_phase && bf_pf_avail <= PF_REFILL) begin
      if (bf_ram_fill >= IDX_BANKS) begin
        bf_rd_n = CNT_BANKS;
      end else begin
        bf_rd_n = bf_ram_fill[BCNT_W-1:0];
      end
    end
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (bf_wr_phase) begin
        bf_off = bank[BSEL_W-1:0] - bf_wr_idx[BSEL_W-1:0];
        bf_src = bf_off - bf_stage_n[BSEL_W-1:0];
        bf_addr[bank*BADDR_W+:BADDR_W] = bf_wr_idx[IDX_W-2:BSEL_W] +
            {{(BADDR_W - 1) {1'b0}}, (bank[BSEL_W-1:0] < bf_wr_idx[BSEL_W-1:0])};
        if ({1'b0, bf_off} < bf_wr_n) begin
          bf_ce[bank] = 1'b1;
          bf_we[bank] = 1'b1;
          if ({1'b0, bf_off} < {{(BCNT_W - LCNT_W) {1'b0}}, bf_stage_n}) begin
            bf_wdata[bank*WIDTH+:WIDTH] = bf_stage[bf_off[LCNT_W-2:0]];
          end else begin
            bf_wdata[bank*WIDTH+:WIDTH] = bf_push_c[bf_src[LCNT_W-2:0]];
          end
        end
      end else begin
        bf_off = bank[BSEL_W-1:0] - bf_rd_idx[BSEL_W-1:0];
        bf_addr[bank*BADDR_W+:BADDR_W] = bf_rd_idx[IDX_W-2:BSEL_W] +
            {{(BADDR_W - 1) {1'b0}}, (bank[BSEL_W-1:0] < bf_rd_idx[BSEL_W-1:0])};
        if ({1'b0, bf_off} < bf_rd_n) begin
          bf_ce[bank] = 1'b1;
        end
      end
    end
  end

  genvar bank_g;
  generate
    for (bank_g = 0; bank_g < BANKS; bank_g = bank_g + 1) begin : g_bank
      ovf_sram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (bf_ce[bank_g]),
          .we   (bf_we[bank_g]),
          .addr (bf_addr[bank_g*BADDR_W+:BADDR_W]),
          .wdata(bf_wdata[bank_g*WIDTH+:WIDTH]),
          .rdata(bf_rdata[bank_g*WIDTH+:WIDTH])
      );
    end
  endgenerate

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_wr_phase  <= 1'b0;
      bf_wr_idx    <= {IDX_W{1'b0}};
      bf_rd_idx    <= {IDX_W{1'b0}};
      bf_stage_n   <= {LCNT_W{1'b0}};
      bf_pf_wp     <= {(PF_W + 1) {1'b0}};
      bf_pf_rp     <= {(PF_W + 1) {1'b0}};
      bf_pf_avail  <= {(PF_W + 1) {1'b0}};
      bf_fill_n    <= {BCNT_W{1'b0}};
      bf_fill_bank <= {BSEL_W{1'b0}};
      total        <= {CNT_W{1'b0}};
    end else if (flush) begin
      bf_wr_phase  <= ~bf_wr_phase;
      bf_wr_idx    <= {IDX_W{1'b0}};
      bf_rd_idx    <= {IDX_W{1'b0}};
      bf_stage_n   <= {LCNT_W{1'b0}};
      bf_pf_wp     <= {(PF_W + 1) {1'b0}};
      bf_pf_rp     <= {(PF_W + 1) {1'b0}};
      bf_pf_avail  <= {(PF_W + 1) {1'b0}};
      bf_fill_n    <= {BCNT_W{1'b0}};
      bf_fill_bank <= {BSEL_W{1'b0}};
      total        <= {CNT_W{1'b0}};
    end else begin
      bf_wr_phase <= ~bf_wr_phase;
      if (bf_wr_phase) begin
        bf_wr_idx  <= bf_wr_idx + {{(IDX_W - BCNT_W) {1'b0}}, bf_wr_n};
        bf_stage_n <= {LCNT_W{1'b0}};
      end else begin
        bf_stage_n <= bf_push_acc;
      end
      bf_rd_idx <= bf_rd_idx + {{(IDX_W - BCNT_W) {1'b0}}, bf_rd_n};
      bf_fill_n <= bf_rd_n;
      bf_fill_bank <= bf_rd_idx[BSEL_W-1:0];
      bf_pf_wp <= bf_pf_wp + {{(PF_W + 1 - BCNT_W) {1'b0}}, bf_fill_n};
      bf_pf_rp <= bf_pf_rp + {{(PF_W + 1 - LCNT_W) {1'b0}}, pop_count};
      bf_pf_avail <= bf_pf_avail + {{(PF_W + 1 - BCNT_W) {1'b0}}, bf_fill_n} -
          {{(PF_W + 1 - LCNT_W) {1'b0}}, pop_count};
      total        <= total + {{(CNT_W - LCNT_W) {1'b0}}, bf_push_acc} -
          {{(CNT_W - LCNT_W) {1'b0}}, pop_count};
    end
  end

  // ==========================================================================
  // Staging and prefetch storage
  // ==========================================================================
  always @(posedge clk) begin
    if (!bf_wr_phase) begin
      for (slot_2 = 0; slot_2 < LANES; slot_2 = slot_2 + 1) begin
        bf_stage[slot_2] <= bf_push_c[slot_2];
      end
    end
    for (slot_2 = 0; slot_2 < BANKS; slot_2 = slot_2 + 1) begin
      if (slot_2[BCNT_W-1:0] < bf_fill_n) begin
        bf_pf[bf_pf_wp[PF_W-1:0]+slot_2[PF_W-1:0]] <=
            bf_rdata[bf_src_bank(bf_fill_bank, slot_2[BSEL_W-1:0])*WIDTH+:WIDTH];
      end
    end
  end

  // The prefetch count is kept as a register of its own, equal to wp - rp,
  // to take the pointer subtraction out of the issue stage's pop loop.
  assign avail = bf_pf_avail;

  always @* begin
    bf_pf_idx = {PF_W{1'b0}};
    for (slot_3 = 0; slot_3 < LANES; slot_3 = slot_3 + 1) begin
      bf_pf_idx = bf_pf_rp[PF_W-1:0] + slot_3[PF_W-1:0];
      head_data[slot_3*WIDTH+:WIDTH] = bf_pf[bf_pf_idx];
    end
  end

endmodule
