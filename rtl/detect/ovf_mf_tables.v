// ----------------------------------------------------------------------------
// ovf_mf_tables.v: matched-filter seed and factor tables
// ----------------------------------------------------------------------------
module ovf_mf_tables #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    tab_bank,
    seed_rd_valid,
    seed_rd_trial,
    factor_rd_valid,
    factor_rd_trial,
    win_wr_valid,
    win_wr_sel,
    win_wr_addr,
    win_wr_data,
    win_wr_bank,
    seed_var,
    factors
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // Reads are registered once per table, one stage ahead of the port, and
  // return two stages after it: seeds requested in stage 1 arrive in stage 4
  // and factors requested in stage 5 arrive in stage 8. Window writes take
  // the same registers and reach the port one cycle late.
  localparam integer OUT_STAGES = 1;
  localparam [2:0] WIN_SEL_SEED = 3'd2;
  localparam [2:0] WIN_SEL_FACTOR = 3'd3;
  localparam [3:0] WIDTH_COUNT = N_BOX[3:0];

  input clk;
  input rst_n;
  input tab_bank;
  input seed_rd_valid;
  input [DM_W-1:0] seed_rd_trial;
  input factor_rd_valid;
  input [DM_W-1:0] factor_rd_trial;
  input win_wr_valid;
  input [2:0] win_wr_sel;
  input [15:0] win_wr_addr;
  input [31:0] win_wr_data;
  input win_wr_bank;
  output [MF_VAR_W-1:0] seed_var;
  output [N_BOX*MF_FACT_W-1:0] factors;

  // ==========================================================================
  // Window input register
  // ==========================================================================
  // The window bus is registered once on entry, because it fans out to every
  // table copy of the unit and arrives from the register block.
  reg        tab_win_valid;
  reg [ 2:0] tab_win_sel;
  reg [15:0] tab_win_addr;
  reg [31:0] tab_win_data;
  reg        tab_win_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_win_valid <= 1'b0;
    end else begin
      tab_win_valid <= win_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (win_wr_valid) begin
      tab_win_sel  <= win_wr_sel;
      tab_win_addr <= win_wr_addr;
      tab_win_data <= win_wr_data;
      tab_win_bank <= win_wr_bank;
    end
  end

  // ==========================================================================
  // Window decode
  // ==========================================================================
  wire            tab_seed_wr;
  wire            tab_factor_wr;
  wire [DM_W-1:0] tab_win_trial_seed;
  wire [DM_W-1:0] tab_win_trial_factor;
  wire [     3:0] tab_win_width;
  wire [    15:0] tab_factor_top;

  assign tab_win_trial_seed = tab_win_addr[DM_W-1:0];
  assign tab_win_trial_factor = tab_win_addr[DM_W+3:4];
  assign tab_win_width = tab_win_addr[3:0];
  assign tab_seed_wr = tab_win_valid & (tab_win_sel == WIN_SEL_SEED) &
      (tab_win_addr[15:DM_W] == {(16 - DM_W) {1'b0}});
  assign tab_factor_top = tab_win_addr >> (DM_W + 4);
  assign tab_factor_wr = tab_win_valid & (tab_win_sel == WIN_SEL_FACTOR) &
      (tab_win_width < WIDTH_COUNT) & (tab_factor_top == 16'd0);

  // ==========================================================================
  // Copy select, carried to the outputs
  // ==========================================================================
  reg tab_bank_s3;
  reg tab_bank_s4;

  always @(posedge clk) begin
    tab_bank_s3 <= tab_bank;
    tab_bank_s4 <= tab_bank_s3;
  end

  // ==========================================================================
  // Tables, two copies
  // ==========================================================================
  wire [       2*MF_VAR_W-1:0] tab_seed_rdata;
  wire [2*N_BOX*MF_FACT_W-1:0] tab_factor_rdata;
  wire [                  1:0] tab_seed_rd_hit;
  wire [                  1:0] tab_seed_wr_hit;
  wire [          2*N_BOX-1:0] tab_factor_rd_hit;
  wire [          2*N_BOX-1:0] tab_factor_wr_hit;
  reg  [                  1:0] tab_seed_ce;
  reg  [                  1:0] tab_seed_we;
  reg  [          2*N_BOX-1:0] tab_factor_ce;
  reg  [          2*N_BOX-1:0] tab_factor_we;

  // request enables, one flop per table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_seed_ce   <= 2'b00;
      tab_seed_we   <= 2'b00;
      tab_factor_ce <= {(2 * N_BOX) {1'b0}};
      tab_factor_we <= {(2 * N_BOX) {1'b0}};
    end else begin
      tab_seed_ce   <= tab_seed_rd_hit | tab_seed_wr_hit;
      tab_seed_we   <= tab_seed_wr_hit;
      tab_factor_ce <= tab_factor_rd_hit | tab_factor_wr_hit;
      tab_factor_we <= tab_factor_wr_hit;
    end
  end

  genvar copy;
  genvar width;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      reg [    DM_W-1:0] tab_seed_addr;
      reg [MF_VAR_W-1:0] tab_seed_wdata;

      assign tab_seed_rd_hit[copy] = seed_rd_valid & (tab_bank == copy);
      assign tab_seed_wr_hit[copy] = tab_seed_wr & (tab_win_bank == copy);

      always @(posedge clk) begin
        if (tab_seed_rd_hit[copy] | tab_seed_wr_hit[copy]) begin
          tab_seed_addr <= tab_seed_wr_hit[copy] ? tab_win_trial_seed : seed_rd_trial;
        end
        if (tab_seed_wr_hit[copy]) begin
          tab_seed_wdata <= tab_win_data[MF_VAR_W-1:0];
        end
      end

      ovf_sram_sp #(
          .WIDTH     (MF_VAR_W),
          .DEPTH     (N_DM),
          .IN_STAGES (0),
          .OUT_STAGES(OUT_STAGES)
      ) u_seed (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (tab_seed_ce[copy]),
          .we   (tab_seed_we[copy]),
          .addr (tab_seed_addr),
          .wdata(tab_seed_wdata),
          .rdata(tab_seed_rdata[copy*MF_VAR_W+:MF_VAR_W])
      );

      for (width = 0; width < N_BOX; width = width + 1) begin : g_factor
        localparam integer TABLE = copy * N_BOX + width;
        reg [     DM_W-1:0] tab_factor_addr;
        reg [MF_FACT_W-1:0] tab_factor_wdata;

        assign tab_factor_rd_hit[TABLE] = factor_rd_valid & (tab_bank == copy);
        assign tab_factor_wr_hit[TABLE] = tab_factor_wr & (tab_win_bank == copy) &
            (tab_win_width == width);

        always @(posedge clk) begin
          if (tab_factor_rd_hit[TABLE] | tab_factor_wr_hit[TABLE]) begin
            tab_factor_addr <= tab_factor_wr_hit[TABLE] ? tab_win_trial_factor : factor_rd_trial;
          end
          if (tab_factor_wr_hit[TABLE]) begin
            tab_factor_wdata <= tab_win_data[MF_FACT_W-1:0];
          end
        end

        ovf_sram_sp #(
            .WIDTH     (MF_FACT_W),
            .DEPTH     (N_DM),
            .IN_STAGES (0),
            .OUT_STAGES(OUT_STAGES)
        ) u_factor (
            .clk  (clk),
            .sleep(1'b0),
            .ce   (tab_factor_ce[TABLE]),
            .we   (tab_factor_we[TABLE]),
            .addr (tab_factor_addr),
            .wdata(tab_factor_wdata),
            .rdata(tab_factor_rdata[(copy*N_BOX+width)*MF_FACT_W+:MF_FACT_W])
        );
      end
    end
  endgenerate

  assign seed_var = tab_seed_rdata[tab_bank_s4*MF_VAR_W+:MF_VAR_W];

  // ==========================================================================
  // Factor copy select, one per width
  // ==========================================================================
  // Each width's product multiplier gets the select from its own flops,
  // because one select flop for all ten widths failed timing on its fanout.
  generate
    for (width = 0; width < N_BOX; width = width + 1) begin : g_factor_out
      localparam integer COPY0_LSB = width * MF_FACT_W;
      localparam integer COPY1_LSB = (N_BOX + width) * MF_FACT_W;
      reg tab_factor_bank_s7;
      reg tab_factor_bank_s8;

      // keep stops synthesis from merging the copies back into one
      (* keep *)
      always @(posedge clk) begin
        tab_factor_bank_s7 <= tab_bank;
        tab_factor_bank_s8 <= tab_factor_bank_s7;
      end

      assign factors[width*MF_FACT_W+:MF_FACT_W] = tab_factor_bank_s8 ?
          tab_factor_rdata[COPY1_LSB+:MF_FACT_W] : tab_factor_rdata[COPY0_LSB+:MF_FACT_W];
    end
  endgenerate

endmodule
