// ----------------------------------------------------------------------------
// ovf_rfi_sk.v: spectral-kurtosis accumulators and channel flags
// ----------------------------------------------------------------------------
module ovf_rfi_sk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    acc_read,
    acc_beam,
    acc_pair,
    s1_sample,
    s1_close,
    s1_beam,
    s1_chan,
    s1_gap,
    s1_x,
    s1_sk_en,
    s1_sk_lo,
    s1_sk_hi,
    sk_flag_s7
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer BLOCK_W = 4;
  localparam integer SUM1_W = SAMPLE_W + BLOCK_W;
  localparam integer SUM2_W = 2 * SAMPLE_W + BLOCK_W;
  localparam integer ACC_W = SUM1_W + SUM2_W;
  localparam integer COUNT_W = BLOCK_W + 1;
  localparam integer ACC_DEPTH = N_BEAM * N_CHAN / 2;
  localparam integer ACC_ADDR_W = BEAM_W + CHAN_W - 1;
  localparam integer SK_W = 16;
  localparam integer SQ_W = 2 * SUM1_W;
  localparam integer SQ_HALF_W = SUM1_W;
  localparam integer NS2_W = COUNT_W + SUM2_W;
  localparam integer PART_W = SK_W + SQ_HALF_W;
  localparam integer PROD_W = SK_W + SQ_W;
  localparam integer SK_FRAC = 12;
  localparam integer LEFT_W = NS2_W + SK_FRAC;

  localparam [COUNT_W-1:0] COUNT_TWO = 2;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input acc_read;
  input [BEAM_W-1:0] acc_beam;
  input [CHAN_W-2:0] acc_pair;
  input s1_sample;
  input s1_close;
  input [BEAM_W-1:0] s1_beam;
  input [CHAN_W-1:0] s1_chan;
  input s1_gap;
  input [SAMPLE_W-1:0] s1_x;
  input s1_sk_en;
  input [SK_W-1:0] s1_sk_lo;
  input [SK_W-1:0] s1_sk_hi;
  output sk_flag_s7;

  // ==========================================================================
  // Block count per beam
  // ==========================================================================
  // The first spectrum of a beam in a block starts its sums from zero
  // instead of reading them, so the RAM needs no clearing between blocks.
  reg     [ N_BEAM-1:0] sk_beam_seen;
  reg     [COUNT_W-1:0] sk_beam_count     [0:N_BEAM-1];
  reg                   sk_spec_fresh;
  reg     [COUNT_W-1:0] sk_spec_count;
  integer               beam;

  wire                  sk_first_s1;
  wire                  sk_beam_fresh_s1;
  wire    [COUNT_W-1:0] sk_first_count_s1;
  wire                  sk_fresh_s1;
  wire    [COUNT_W-1:0] sk_count_s1;

  assign sk_first_s1 = s1_sample & (s1_chan == {CHAN_W{1'b0}});
  assign sk_beam_fresh_s1 = ~sk_beam_seen[s1_beam];
  assign sk_first_count_s1 = (sk_beam_fresh_s1 ? {COUNT_W{1'b0}} : sk_beam_count[s1_beam])
                           + {{(COUNT_W - 1) {1'b0}}, ~s1_gap};
  assign sk_fresh_s1 = sk_first_s1 ? sk_beam_fresh_s1 : sk_spec_fresh;
  assign sk_count_s1 = sk_first_s1 ? sk_first_count_s1 : sk_spec_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_beam_seen  <= {N_BEAM{1'b0}};
      sk_spec_fresh <= 1'b1;
      sk_spec_count <= {COUNT_W{1'b0}};
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        sk_beam_count[beam] <= {COUNT_W{1'b0}};
      end
    end else if (s1_close) begin
      sk_beam_seen <= {N_BEAM{1'b0}};
    end else if (sk_first_s1) begin
      sk_beam_seen[s1_beam]  <= 1'b1;
      sk_beam_count[s1_beam] <= sk_first_count_s1;
      sk_spec_fresh          <= sk_beam_fresh_s1;
      sk_spec_count          <= sk_first_count_s1;
    end
  end

  // ==========================================================================
  // Accumulator RAM
  // ==========================================================================
  // One word holds an even and an odd channel, so a pair costs one read and
  // one write. Reads come from accepted even samples and are never in
  // consecutive cycles, so a write that meets a read waits exactly one cycle.
  reg                   sk_hold_valid;
  reg  [ACC_ADDR_W-1:0] sk_hold_addr;
  reg  [   2*ACC_W-1:0] sk_hold_data;
  wire                  sk_wr_new;
  wire [ACC_ADDR_W-1:0] sk_wr_new_addr;
  wire [   2*ACC_W-1:0] sk_wr_new_data;
  wire                  sk_wr_req;
  wire                  sk_wr_go;
  wire [ACC_ADDR_W-1:0] sk_wr_addr;
  wire [   2*ACC_W-1:0] sk_wr_data;
  wire [ACC_ADDR_W-1:0] sk_rd_addr;
  wire [   2*ACC_W-1:0] sk_rdata;

  assign sk_rd_addr = {acc_beam, acc_pair};
  assign sk_wr_req  = sk_hold_valid | sk_wr_new;
  assign sk_wr_go   = sk_wr_req & ~acc_read;
  assign sk_wr_addr = sk_hold_valid ? sk_hold_addr : sk_wr_new_addr;
  assign sk_wr_data = sk_hold_valid ? sk_hold_data : sk_wr_new_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_hold_valid <= 1'b0;
    end else begin
      sk_hold_valid <= sk_wr_req & acc_read;
    end
  end

  always @(posedge clk) begin
    if (sk_wr_req & acc_read) begin
      sk_hold_addr <= sk_wr_addr;
      sk_hold_data <= sk_wr_data;
    end
  end

  ovf_sram_sp #(
      .WIDTH(2 * ACC_W),
      .DEPTH(ACC_DEPTH)
  ) u_acc_ram (
      .clk  (clk),
      .sleep(1'b0),
      .ce   (acc_read | sk_wr_go),
      .we   (~acc_read),
      .addr (acc_read ? sk_rd_addr : sk_wr_addr),
      .wdata(sk_wr_data),
      .rdata(sk_rdata)
  );

  // ==========================================================================
  // Stage 1: previous sums and x squared
  // ==========================================================================
  reg  [ACC_W-1:0] sk_odd_q;
  wire [ACC_W-1:0] sk_old_s1;

  assign sk_old_s1 = s1_chan[0] ? sk_odd_q : sk_rdata[ACC_W-1:0];

  always @(posedge clk) begin
    if (s1_sample & ~s1_chan[0]) begin
      sk_odd_q <= sk_rdata[2*ACC_W-1:ACC_W];
    end
  end

  reg                  sk_valid_s2;
  reg [    BEAM_W-1:0] sk_beam_s2;
  reg [    CHAN_W-1:0] sk_chan_s2;
  reg [    SUM1_W-1:0] sk_sum1_s2;
  reg [    SUM2_W-1:0] sk_sum2_s2;
  reg [  SAMPLE_W-1:0] sk_x_s2;
  reg [2*SAMPLE_W-1:0] sk_xsq_s2;
  reg [   COUNT_W-1:0] sk_count_s2;
  reg                  sk_en_s2;
  reg [      SK_W-1:0] sk_lo_s2;
  reg [      SK_W-1:0] sk_hi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_valid_s2 <= 1'b0;
    end else begin
      sk_valid_s2 <= s1_sample;
    end
  end

  always @(posedge clk) begin
    sk_beam_s2  <= s1_beam;
    sk_chan_s2  <= s1_chan;
    sk_sum1_s2  <= sk_fresh_s1 ? {SUM1_W{1'b0}} : sk_old_s1[SUM1_W-1:0];
    sk_sum2_s2  <= sk_fresh_s1 ? {SUM2_W{1'b0}} : sk_old_s1[ACC_W-1:SUM1_W];
    sk_x_s2     <= s1_gap ? {SAMPLE_W{1'b0}} : s1_x;
    sk_xsq_s2   <= s1_gap ? {2 * SAMPLE_W{1'b0}} : s1_x * s1_x;
    sk_count_s2 <= sk_count_s1;
    sk_en_s2    <= s1_sk_en;
    sk_lo_s2    <= s1_sk_lo;
    sk_hi_s2    <= s1_sk_hi;
  end

  // ==========================================================================
  // Stage 2: new sums
  // ==========================================================================
  reg               sk_valid_s3;
  reg [ BEAM_W-1:0] sk_beam_s3;
  reg [ CHAN_W-1:0] sk_chan_s3;
  reg [ SUM1_W-1:0] sk_sum1_s3;
  reg [ SUM2_W-1:0] sk_sum2_s3;
  reg [COUNT_W-1:0] sk_count_s3;
  reg               sk_en_s3;
  reg [   SK_W-1:0] sk_lo_s3;
  reg [   SK_W-1:0] sk_hi_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_valid_s3 <= 1'b0;
    end else begin
      sk_valid_s3 <= sk_valid_s2;
    end
  end

  always @(posedge clk) begin
    sk_beam_s3  <= sk_beam_s2;
    sk_chan_s3  <= sk_chan_s2;
    sk_sum1_s3  <= sk_sum1_s2 + {{(SUM1_W - SAMPLE_W) {1'b0}}, sk_x_s2};
    sk_sum2_s3  <= sk_sum2_s2 + {{(SUM2_W - 2 * SAMPLE_W) {1'b0}}, sk_xsq_s2};
    sk_count_s3 <= sk_count_s2;
    sk_en_s3    <= sk_en_s2;
    sk_lo_s3    <= sk_lo_s2;
    sk_hi_s3    <= sk_hi_s2;
  end

  // ==========================================================================
  // Stage 3: write back, square and count product
  // ==========================================================================
  reg [ACC_W-1:0] sk_even_q;

  assign sk_wr_new      = sk_valid_s3 & sk_chan_s3[0];
  assign sk_wr_new_addr = {sk_beam_s3, sk_chan_s3[CHAN_W-1:1]};
  assign sk_wr_new_data = {sk_sum2_s3, sk_sum1_s3, sk_even_q};

  always @(posedge clk) begin
    if (sk_valid_s3 & ~sk_chan_s3[0]) begin
      sk_even_q <= {sk_sum2_s3, sk_sum1_s3};
    end
  end

  reg [ SQ_W-1:0] sk_sq_s4;
  reg [NS2_W-1:0] sk_ns2_s4;
  reg             sk_ok_s4;
  reg [ SK_W-1:0] sk_lo_s4;
  reg [ SK_W-1:0] sk_hi_s4;

  always @(posedge clk) begin
    sk_sq_s4  <= sk_sum1_s3 * sk_sum1_s3;
    sk_ns2_s4 <= sk_count_s3 * sk_sum2_s3;
    sk_ok_s4  <= sk_en_s3 & (sk_count_s3 >= COUNT_TWO) & (sk_sum1_s3 != {SUM1_W{1'b0}});
    sk_lo_s4  <= sk_lo_s3;
    sk_hi_s4  <= sk_hi_s3;
  end

  // ==========================================================================
  // Stage 4: bound products in halves
  // ==========================================================================
  reg [PART_W-1:0] sk_hi_upper_s5;
  reg [PART_W-1:0] sk_hi_lower_s5;
  reg [PART_W-1:0] sk_lo_upper_s5;
  reg [PART_W-1:0] sk_lo_lower_s5;
  reg [ NS2_W-1:0] sk_ns2_s5;
  reg              sk_ok_s5;

  always @(posedge clk) begin
    sk_hi_upper_s5 <= sk_hi_s4 * sk_sq_s4[SQ_W-1:SQ_HALF_W];
    sk_hi_lower_s5 <= sk_hi_s4 * sk_sq_s4[SQ_HALF_W-1:0];
    sk_lo_upper_s5 <= sk_lo_s4 * sk_sq_s4[SQ_W-1:SQ_HALF_W];
    sk_lo_lower_s5 <= sk_lo_s4 * sk_sq_s4[SQ_HALF_W-1:0];
    sk_ns2_s5      <= sk_ns2_s4;
    sk_ok_s5       <= sk_ok_s4;
  end

  // ==========================================================================
  // Stage 5: bound products
  // ==========================================================================
  reg [PROD_W-1:0] sk_bound_hi_s6;
  reg [PROD_W-1:0] sk_bound_lo_s6;
  reg [ NS2_W-1:0] sk_ns2_s6;
  reg              sk_ok_s6;

  always @(posedge clk) begin
    sk_bound_hi_s6 <= {sk_hi_upper_s5, {SQ_HALF_W{1'b0}}} + {{SQ_HALF_W{1'b0}}, sk_hi_lower_s5};
    sk_bound_lo_s6 <= {sk_lo_upper_s5, {SQ_HALF_W{1'b0}}} + {{SQ_HALF_W{1'b0}}, sk_lo_lower_s5};
    sk_ns2_s6      <= sk_ns2_s5;
    sk_ok_s6       <= sk_ok_s5;
  end

  // ==========================================================================
  // Stage 6: compare against the bounds
  // ==========================================================================
  wire [LEFT_W-1:0] sk_left_s6;
  reg               sk_flag_q;

  assign sk_left_s6 = {sk_ns2_s6, {SK_FRAC{1'b0}}};

  always @(posedge clk) begin
    sk_flag_q <= sk_ok_s6
               & (({{(PROD_W - LEFT_W) {1'b0}}, sk_left_s6} > sk_bound_hi_s6)
               | ({{(PROD_W - LEFT_W) {1'b0}}, sk_left_s6} < sk_bound_lo_s6));
  end

  assign sk_flag_s7 = sk_flag_q;

endmodule
