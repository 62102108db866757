// ----------------------------------------------------------------------------
// ovf_mf_ram.v: matched-filter history and statistics macros
// ----------------------------------------------------------------------------
module ovf_mf_ram #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    ram_awake,
    rd_valid,
    rd_beam,
    rd_odd,
    rd_row,
    hist_wr_valid,
    hist_wr_beam,
    hist_wr_odd,
    hist_wr_row,
    hist_wr_data,
    stats_wr_valid,
    stats_wr_beam,
    stats_wr_odd,
    stats_wr_row,
    stats_wr_data,
    hist_rdata,
    stats_rdata
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // Requests are registered once per bank at stage 0, so each source net
  // drives one copy per bank, and the wrapper fans them out further. Read
  // data comes out of the wrappers at stage 3 and out of the bank select
  // register at stage 4.
  localparam integer HIST_W = HIST_DEPTH * STATE_W;
  localparam integer STATS_W = MF_MEAN_W + MF_VAR_W + MF_HOLD_W;
  localparam integer ROWS = N_RES * N_DM / 2;
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer BANKS = 2 * N_BEAM;
  localparam integer SEL_W = BEAM_W + 1;
  localparam integer READ_DELAY = 1 + MF_RAM_IN_STAGES + MF_RAM_OUT_STAGES;

  input clk;
  input rst_n;
  input [N_BEAM-1:0] ram_awake;
  input rd_valid;
  input [BEAM_W-1:0] rd_beam;
  input rd_odd;
  input [ROW_W-1:0] rd_row;
  input hist_wr_valid;
  input [BEAM_W-1:0] hist_wr_beam;
  input hist_wr_odd;
  input [ROW_W-1:0] hist_wr_row;
  input [HIST_W-1:0] hist_wr_data;
  input stats_wr_valid;
  input [BEAM_W-1:0] stats_wr_beam;
  input stats_wr_odd;
  input [ROW_W-1:0] stats_wr_row;
  input [STATS_W-1:0] stats_wr_data;
  output [HIST_W-1:0] hist_rdata;
  output [STATS_W-1:0] stats_rdata;

  // ==========================================================================
  // Read select, carried to the wrapper outputs
  // ==========================================================================
  reg     [SEL_W-1:0] ram_sel_pipe[0:READ_DELAY];
  integer             stage;

  always @(posedge clk) begin
    ram_sel_pipe[0] <= {rd_beam, rd_odd};
    for (stage = 1; stage <= READ_DELAY; stage = stage + 1) begin
      ram_sel_pipe[stage] <= ram_sel_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [ BANKS*HIST_W-1:0] ram_hist_out;
  wire [BANKS*STATS_W-1:0] ram_stats_out;
  wire [        BANKS-1:0] ram_rd_hit;
  wire [        BANKS-1:0] ram_hist_hit;
  wire [        BANKS-1:0] ram_stats_hit;
  reg  [        BANKS-1:0] ram_hist_ce;
  reg  [        BANKS-1:0] ram_hist_we;
  reg  [        BANKS-1:0] ram_stats_ce;
  reg  [        BANKS-1:0] ram_stats_we;

  // request enables, a write taking the port over a read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_hist_ce  <= {BANKS{1'b0}};
      ram_hist_we  <= {BANKS{1'b0}};
      ram_stats_ce <= {BANKS{1'b0}};
      ram_stats_we <= {BANKS{1'b0}};
    end else begin
      ram_hist_ce  <= ram_rd_hit | ram_hist_hit;
      ram_hist_we  <= ram_hist_hit;
      ram_stats_ce <= ram_rd_hit | ram_stats_hit;
      ram_stats_we <= ram_stats_hit;
    end
  end

  genvar beam;
  genvar bank;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        localparam integer INDEX = 2 * beam + bank;
        reg [  ROW_W-1:0] ram_hist_addr;
        reg [  ROW_W-1:0] ram_stats_addr;
        reg [ HIST_W-1:0] ram_hist_wdata;
        reg [STATS_W-1:0] ram_stats_wdata;

        assign ram_rd_hit[INDEX] = rd_valid & (rd_beam == beam) & (rd_odd == bank);
        assign ram_hist_hit[INDEX] = hist_wr_valid & (hist_wr_beam == beam) & (hist_wr_odd == bank);
        assign ram_stats_hit[INDEX] = stats_wr_valid & (stats_wr_beam == beam) &
            (stats_wr_odd == bank);

        // request copies, loaded only with an access
        always @(posedge clk) begin
          if (ram_rd_hit[INDEX] | ram_hist_hit[INDEX]) begin
            ram_hist_addr <= ram_hist_hit[INDEX] ? hist_wr_row : rd_row;
          end
          if (ram_hist_hit[INDEX]) begin
            ram_hist_wdata <= hist_wr_data;
          end
          if (ram_rd_hit[INDEX] | ram_stats_hit[INDEX]) begin
            ram_stats_addr <= ram_stats_hit[INDEX] ? stats_wr_row : rd_row;
          end
          if (ram_stats_hit[INDEX]) begin
            ram_stats_wdata <= stats_wr_data;
          end
        end

        ovf_sram_sp #(
            .WIDTH     (HIST_W),
            .DEPTH     (ROWS),
            .IN_STAGES (MF_RAM_IN_STAGES),
            .OUT_STAGES(MF_RAM_OUT_STAGES)
        ) u_hist (
            .clk  (clk),
            .sleep(~ram_awake[beam]),
            .ce   (ram_hist_ce[INDEX]),
            .we   (ram_hist_we[INDEX]),
            .addr (ram_hist_addr),
            .wdata(ram_hist_wdata),
            .rdata(ram_hist_out[(2*beam+bank)*HIST_W+:HIST_W])
        );

        ovf_sram_sp #(
            .WIDTH     (STATS_W),
            .DEPTH     (ROWS),
            .IN_STAGES (MF_RAM_IN_STAGES),
            .OUT_STAGES(MF_RAM_OUT_STAGES)
        ) u_stats (
            .clk  (clk),
            .sleep(~ram_awake[beam]),
            .ce   (ram_stats_ce[INDEX]),
            .we   (ram_stats_we[INDEX]),
            .addr (ram_stats_addr),
            .wdata(ram_stats_wdata),
            .rdata(ram_stats_out[(2*beam+bank)*STATS_W+:STATS_W])
        );
      end
    end
  endgenerate

  // ==========================================================================
  // Bank select register
  // ==========================================================================
  reg [ HIST_W-1:0] ram_hist_s4;
  reg [STATS_W-1:0] ram_stats_s4;

  always @(posedge clk) begin
    ram_hist_s4  <= ram_hist_out[ram_sel_pipe[READ_DELAY]*HIST_W+:HIST_W];
    ram_stats_s4 <= ram_stats_out[ram_sel_pipe[READ_DELAY]*STATS_W+:STATS_W];
  end

  assign hist_rdata  = ram_hist_s4;
  assign stats_rdata = ram_stats_s4;

endmodule
