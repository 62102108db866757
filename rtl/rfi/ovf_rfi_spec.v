// ----------------------------------------------------------------------------
// ovf_rfi_spec.v: zero-DM spectrum statistics and spectrum clip
// ----------------------------------------------------------------------------
module ovf_rfi_spec #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    s1_sample,
    s1_beam,
    s1_chan,
    s1_gap,
    s1_blank,
    s1_z,
    s1_static,
    s1_spec_en,
    s1_spec_thr,
    s1_spec_shift,
    s1_spec_vmin,
    spec_flag_s7
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer SUM_W = Z_W + CHAN_W;
  localparam integer MEAN_SHIFT = CHAN_W - 4;
  localparam integer U_W = SUM_W - MEAN_SHIFT;
  localparam integer U8_W = U_W + 8;
  localparam integer SMEAN_W = U8_W + 1;
  localparam integer SDIFF_W = SMEAN_W + 1;
  localparam integer SMAG_W = SDIFF_W - 1;
  localparam integer SVAR_W = 32;
  localparam integer SCOUNT_W = 16;
  localparam integer THR_W = 8;
  localparam integer SHIFT_W = 4;
  localparam integer VMIN_W = 16;
  localparam integer HALF_W = 16;
  localparam integer BYTE_W = 8;
  localparam integer PART_W = HALF_W + BYTE_W;
  localparam integer VPROD_W = SVAR_W + RSQ_MANT_W;
  localparam integer SIGMA_W = 27;
  localparam integer SIGMA_LO_W = SIGMA_W / 2;
  localparam integer SIGMA_HI_W = SIGMA_W - SIGMA_LO_W;
  localparam integer LIMIT_W = SIGMA_W + THR_W - 4;
  localparam integer SQ_LOW_W = 12;
  localparam integer SQ_HIGH_W = SMAG_W - SQ_LOW_W;
  localparam integer SQ_W = 2 * SMAG_W;
  localparam integer TERM_W = SQ_W - 16;
  localparam integer VDIFF_W = TERM_W + 1;

  // Launch the rsqrt of a spectrum's variance at this channel, late enough
  // that the previous spectrum of the same beam has written its update and
  // early enough that the limit is ready before the last channel.
  localparam integer LAUNCH_CHAN = 16;

  // sigma_S = (V_S x y) >> (7 + k) is in the Q.16 scale of D
  localparam integer SIGMA_SHIFT = 7;

  localparam integer CHAN_MAX = N_CHAN - 1;

  localparam [CHAN_W-1:0] CHAN_LAUNCH = LAUNCH_CHAN[CHAN_W-1:0];
  localparam [CHAN_W-1:0] CHAN_LAST = CHAN_MAX[CHAN_W-1:0];
  localparam [RSQ_SHIFT_W-1:0] SIGMA_SHIFT_K = SIGMA_SHIFT[RSQ_SHIFT_W-1:0];
  localparam [SCOUNT_W-1:0] SCOUNT_ONE = 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input s1_sample;
  input [BEAM_W-1:0] s1_beam;
  input [CHAN_W-1:0] s1_chan;
  input s1_gap;
  input s1_blank;
  input [Z_W-1:0] s1_z;
  input s1_static;
  input s1_spec_en;
  input [THR_W-1:0] s1_spec_thr;
  input [SHIFT_W-1:0] s1_spec_shift;
  input [VMIN_W-1:0] s1_spec_vmin;
  output spec_flag_s7;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // floor(log2(value)) for value >= 1
  function [SHIFT_W-1:0] floor_log2;
    input [SCOUNT_W-1:0] value;
    integer bit_index;
    begin
      floor_log2 = {SHIFT_W{1'b0}};
      for (bit_index = 1; bit_index < SCOUNT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          floor_log2 = bit_index[SHIFT_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Statistics per beam
  // ==========================================================================
  reg signed [          SMEAN_W-1:0] spec_mean        [0:N_BEAM-1];
  reg        [           SVAR_W-1:0] spec_var         [0:N_BEAM-1];
  reg        [         SCOUNT_W-1:0] spec_count       [0:N_BEAM-1];

  // ==========================================================================
  // Limit from the variance, once per spectrum
  // ==========================================================================
  wire                               lim_launch;
  reg        [            THR_W-1:0] lim_thr;
  reg        [           SVAR_W-1:0] lim_var;
  wire                               lim_rsq_valid;
  wire       [       RSQ_MANT_W-1:0] lim_rsq_mant;
  wire       [      RSQ_SHIFT_W-1:0] lim_rsq_shift;
  // one launch in flight at a time, so the tag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               lim_rsq_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                                lim_valid_r1;
  reg                                lim_valid_r2;
  reg                                lim_valid_r3;
  reg                                lim_valid_r4;
  reg                                lim_valid_r5;
  reg        [           PART_W-1:0] lim_upper_hi_r1;
  reg        [           PART_W-1:0] lim_upper_lo_r1;
  reg        [           PART_W-1:0] lim_lower_hi_r1;
  reg        [           PART_W-1:0] lim_lower_lo_r1;
  reg        [      RSQ_SHIFT_W-1:0] lim_k_r1;
  reg        [HALF_W+RSQ_MANT_W-1:0] lim_upper_r2;
  reg        [HALF_W+RSQ_MANT_W-1:0] lim_lower_r2;
  reg        [      RSQ_SHIFT_W-1:0] lim_k_r2;
  reg        [          VPROD_W-1:0] lim_prod_r3;
  reg        [      RSQ_SHIFT_W-1:0] lim_k_r3;
  reg        [          SIGMA_W-1:0] lim_sigma_r4;
  reg        [ THR_W+SIGMA_LO_W-1:0] lim_scaled_lo_r5;
  reg        [ THR_W+SIGMA_HI_W-1:0] lim_scaled_hi_r5;
  reg        [          LIMIT_W-1:0] spec_limit;
  // sigma is below 2^(k + 11) and the fraction of the limit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [          VPROD_W-1:0] lim_shifted_r3;
  wire       [    THR_W+SIGMA_W-1:0] lim_scaled_r5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lim_launch = s1_sample & (s1_chan == CHAN_LAUNCH);

  always @(posedge clk) begin
    if (lim_launch) begin
      lim_thr <= s1_spec_thr;
      lim_var <= spec_var[s1_beam];
    end
  end

  ovf_rsqrt #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .TAG_WIDTH   (1)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lim_launch),
      .in_value (spec_var[s1_beam]),
      .in_tag   (1'b0),
      .out_valid(lim_rsq_valid),
      .out_mant (lim_rsq_mant),
      .out_shift(lim_rsq_shift),
      .out_tag  (lim_rsq_tag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lim_valid_r1 <= 1'b0;
      lim_valid_r2 <= 1'b0;
      lim_valid_r3 <= 1'b0;
      lim_valid_r4 <= 1'b0;
      lim_valid_r5 <= 1'b0;
    end else begin
      lim_valid_r1 <= lim_rsq_valid;
      lim_valid_r2 <= lim_valid_r1;
      lim_valid_r3 <= lim_valid_r2;
      lim_valid_r4 <= lim_valid_r3;
      lim_valid_r5 <= lim_valid_r4;
    end
  end

  // V x y as four 16 x 8 products, summed over two stages, then the shift to
  // Q.16 and the threshold product in two halves
  assign lim_shifted_r3 = lim_prod_r3 >> (SIGMA_SHIFT_K + lim_k_r3);
  assign lim_scaled_r5  = {lim_scaled_hi_r5, {SIGMA_LO_W{1'b0}}} + {{SIGMA_HI_W{1'b0}}, lim_scaled_lo_r5};

  always @(posedge clk) begin
    if (lim_rsq_valid) begin
      lim_upper_hi_r1 <= lim_var[SVAR_W-1:HALF_W] * lim_rsq_mant[RSQ_MANT_W-1:BYTE_W];
      lim_upper_lo_r1 <= lim_var[SVAR_W-1:HALF_W] * lim_rsq_mant[BYTE_W-1:0];
      lim_lower_hi_r1 <= lim_var[HALF_W-1:0] * lim_rsq_mant[RSQ_MANT_W-1:BYTE_W];
      lim_lower_lo_r1 <= lim_var[HALF_W-1:0] * lim_rsq_mant[BYTE_W-1:0];
      lim_k_r1        <= lim_rsq_shift;
    end
    if (lim_valid_r1) begin
      lim_upper_r2 <= {lim_upper_hi_r1, {BYTE_W{1'b0}}} + {{BYTE_W{1'b0}}, lim_upper_lo_r1};
      lim_lower_r2 <= {lim_lower_hi_r1, {BYTE_W{1'b0}}} + {{BYTE_W{1'b0}}, lim_lower_lo_r1};
      lim_k_r2     <= lim_k_r1;
    end
    if (lim_valid_r2) begin
      lim_prod_r3 <= {lim_upper_r2, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, lim_lower_r2};
      lim_k_r3    <= lim_k_r2;
    end
    if (lim_valid_r3) begin
      lim_sigma_r4 <= lim_shifted_r3[SIGMA_W-1:0];
    end
    if (lim_valid_r4) begin
      lim_scaled_lo_r5 <= lim_thr * lim_sigma_r4[SIGMA_LO_W-1:0];
      lim_scaled_hi_r5 <= lim_thr * lim_sigma_r4[SIGMA_W-1:SIGMA_LO_W];
    end
    if (lim_valid_r5) begin
      spec_limit <= lim_scaled_r5[THR_W+SIGMA_W-1:4];
    end
  end

  // ==========================================================================
  // Spectrum sum
  // ==========================================================================
  reg               sum_valid_s2;
  reg               sum_first_s2;
  reg               sum_last_s2;
  reg [    Z_W-1:0] sum_term_s2;
  reg [  SUM_W-1:0] spec_sum;
  reg               end_valid_s3;

  // spectrum end values, stable until the next spectrum ends
  reg [ BEAM_W-1:0] end_beam;
  reg               end_gap;
  reg               end_blank;
  reg               end_en;
  reg [SHIFT_W-1:0] end_shift;
  reg [ VMIN_W-1:0] end_vmin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s2 <= 1'b0;
      end_valid_s3 <= 1'b0;
    end else begin
      sum_valid_s2 <= s1_sample;
      end_valid_s3 <= sum_valid_s2 & sum_last_s2;
    end
  end

  always @(posedge clk) begin
    sum_first_s2 <= s1_chan == {CHAN_W{1'b0}};
    sum_last_s2  <= s1_chan == CHAN_LAST;
    sum_term_s2  <= (s1_gap | s1_static) ? {Z_W{1'b0}} : s1_z;
    if (sum_valid_s2) begin
      spec_sum <= (sum_first_s2 ? {SUM_W{1'b0}} : spec_sum)
                + {{(SUM_W - Z_W) {sum_term_s2[Z_W-1]}}, sum_term_s2};
    end
    if (s1_sample & (s1_chan == CHAN_LAST)) begin
      end_beam  <= s1_beam;
      end_gap   <= s1_gap;
      end_blank <= s1_blank;
      end_en    <= s1_spec_en;
      end_shift <= s1_spec_shift;
      end_vmin  <= s1_spec_vmin;
    end
  end

  // ==========================================================================
  // Stage 3: difference from the running mean
  // ==========================================================================
  wire signed [    U8_W-1:0] end_u8_s3;
  reg                        end_valid_s4;
  reg signed  [ SDIFF_W-1:0] end_diff_s4;
  reg signed  [    U8_W-1:0] end_u8_s4;
  reg         [SCOUNT_W-1:0] end_count_s4;

  assign end_u8_s3 = {spec_sum[SUM_W-1:MEAN_SHIFT], 8'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_s4 <= 1'b0;
    end else begin
      end_valid_s4 <= end_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (end_valid_s3) begin
      end_diff_s4  <= $signed({end_u8_s3[U8_W-1], end_u8_s3}) - spec_mean[end_beam];
      end_u8_s4    <= end_u8_s3;
      end_count_s4 <= end_blank ? {SCOUNT_W{1'b0}} : spec_count[end_beam];
    end
  end

  // ==========================================================================
  // Stage 4: magnitude and seeding state
  // ==========================================================================
  wire       [SCOUNT_W-1:0] end_full_s4;
  reg                       end_valid_s5;
  reg signed [ SDIFF_W-1:0] end_diff_s5;
  reg        [  SMAG_W-1:0] end_mag_s5;
  reg                       end_seeded_s5;
  reg                       end_load_s5;
  reg        [ SHIFT_W-1:0] end_step_s5;
  reg        [SCOUNT_W-1:0] end_count_next_s5;

  assign end_full_s4 = SCOUNT_ONE << end_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_s5 <= 1'b0;
    end else begin
      end_valid_s5 <= end_valid_s4;
    end
  end

  always @(posedge clk) begin
    if (end_valid_s4) begin
      end_diff_s5 <= end_diff_s4;
      end_mag_s5 <= end_diff_s4[SDIFF_W-1] ? -end_diff_s4[SMAG_W-1:0] : end_diff_s4[SMAG_W-1:0];
      end_seeded_s5 <= end_count_s4 >= end_full_s4;
      end_load_s5 <= end_count_s4 == {SCOUNT_W{1'b0}};
      end_step_s5 <= (end_count_s4 >= end_full_s4) ? end_shift : floor_log2(
          end_count_s4 + SCOUNT_ONE
      );
      end_count_next_s5 <= (end_count_s4 >= end_full_s4) ? end_full_s4 : end_count_s4 + SCOUNT_ONE;
    end
  end

  // ==========================================================================
  // Stage 5: flag and limited difference
  // ==========================================================================
  wire                     upd_over_s5;
  reg                      spec_flag_q;
  reg                      spec_flag_out;
  reg                      upd_valid_s6;
  reg signed [SDIFF_W-1:0] upd_diff_s6;
  reg        [ SMAG_W-1:0] upd_mag_s6;
  reg                      upd_load_s6;
  reg        [SHIFT_W-1:0] upd_step_s6;

  assign upd_over_s5 = {{(LIMIT_W - SMAG_W) {1'b0}}, end_mag_s5} > spec_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_s6  <= 1'b0;
      spec_flag_q   <= 1'b0;
      spec_flag_out <= 1'b0;
    end else begin
      upd_valid_s6  <= end_valid_s5;
      spec_flag_out <= spec_flag_q;
      if (end_valid_s5) begin
        spec_flag_q <= end_en & ~end_gap & ~end_load_s5 & end_seeded_s5 & upd_over_s5;
      end
    end
  end

  // The limit fits the difference whenever it is the smaller, so the
  // limited value keeps the difference's width.
  always @(posedge clk) begin
    if (end_valid_s5) begin
      if (end_seeded_s5 & upd_over_s5) begin
        upd_diff_s6 <= end_diff_s5[SDIFF_W-1] ? -$signed(
            {1'b0, spec_limit[SMAG_W-1:0]}
        ) : $signed(
            {1'b0, spec_limit[SMAG_W-1:0]}
        );
        upd_mag_s6 <= spec_limit[SMAG_W-1:0];
      end else begin
        upd_diff_s6 <= end_diff_s5;
        upd_mag_s6  <= end_mag_s5;
      end
      upd_load_s6 <= end_load_s5;
      upd_step_s6 <= end_step_s5;
    end
  end

  assign spec_flag_s7 = spec_flag_out;

  // ==========================================================================
  // Stage 6: scaled difference and the square in parts
  // ==========================================================================
  reg                                 upd_valid_s7;
  reg signed [           SDIFF_W-1:0] upd_delta_s7;
  reg        [       2*SQ_HIGH_W-1:0] upd_high_s7;
  reg        [SQ_HIGH_W+SQ_LOW_W-1:0] upd_cross_s7;
  reg        [        2*SQ_LOW_W-1:0] upd_low_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_s7 <= 1'b0;
    end else begin
      upd_valid_s7 <= upd_valid_s6;
    end
  end

  always @(posedge clk) begin
    if (upd_valid_s6) begin
      upd_delta_s7 <= upd_diff_s6 >>> upd_step_s6;
      upd_high_s7  <= upd_mag_s6[SMAG_W-1:SQ_LOW_W] * upd_mag_s6[SMAG_W-1:SQ_LOW_W];
      upd_cross_s7 <= upd_mag_s6[SMAG_W-1:SQ_LOW_W] * upd_mag_s6[SQ_LOW_W-1:0];
      upd_low_s7   <= upd_mag_s6[SQ_LOW_W-1:0] * upd_mag_s6[SQ_LOW_W-1:0];
    end
  end

  // ==========================================================================
  // Stages 7 to 10: mean and variance update
  // ==========================================================================
  // the new mean stays between the old mean and u << 8
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SDIFF_W-1:0] upd_mean_s7;
  wire        [   SQ_W-1:0] upd_square_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                       upd_valid_s8;
  reg                       upd_valid_s9;
  reg                       upd_valid_s10;
  reg                       upd_valid_s11;
  reg         [ TERM_W-1:0] upd_term_s8;
  reg signed  [  VDIFF_W:0] upd_vdiff_s9;
  reg signed  [  VDIFF_W:0] upd_vstep_s10;
  reg signed  [  VDIFF_W:0] upd_var_s11;
  wire                      upd_floor_s11;

  assign upd_mean_s7 = spec_mean[end_beam] + upd_delta_s7;

  // The high and low squares do not overlap, so one add forms D' x D'.
  assign upd_square_s7 = {upd_high_s7, upd_low_s7}
                       + {{(SQ_W - SQ_HIGH_W - 2 * SQ_LOW_W - 1) {1'b0}}, upd_cross_s7, {(SQ_LOW_W + 1) {1'b0}}};
  assign upd_floor_s11 = upd_var_s11 < $signed({{(VDIFF_W - VMIN_W + 1) {1'b0}}, end_vmin});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_s8  <= 1'b0;
      upd_valid_s9  <= 1'b0;
      upd_valid_s10 <= 1'b0;
      upd_valid_s11 <= 1'b0;
    end else begin
      upd_valid_s8  <= upd_valid_s7;
      upd_valid_s9  <= upd_valid_s8;
      upd_valid_s10 <= upd_valid_s9;
      upd_valid_s11 <= upd_valid_s10;
    end
  end

  always @(posedge clk) begin
    if (upd_valid_s7) begin
      upd_term_s8 <= upd_square_s7[SQ_W-1:16];
    end
    if (upd_valid_s8) begin
      upd_vdiff_s9 <= $signed({2'b00, upd_term_s8}) -
          $signed({{(VDIFF_W - SVAR_W + 1) {1'b0}}, spec_var[end_beam]});
    end
    if (upd_valid_s9) begin
      upd_vstep_s10 <= upd_vdiff_s9 >>> upd_step_s6;
    end
    if (upd_valid_s10) begin
      upd_var_s11 <= $signed({{(VDIFF_W - SVAR_W + 1) {1'b0}}, spec_var[end_beam]}) + upd_vstep_s10;
    end
  end

  // ==========================================================================
  // Statistics write
  // ==========================================================================
  integer beam;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        spec_mean[beam]  <= {SMEAN_W{1'b0}};
        spec_var[beam]   <= {SVAR_W{1'b0}};
        spec_count[beam] <= {SCOUNT_W{1'b0}};
      end
    end else begin
      if (end_valid_s5) begin
        spec_count[end_beam] <= end_gap ? (end_blank ? {SCOUNT_W{1'b0}} : spec_count[end_beam])
                                        : end_count_next_s5;
      end
      if (upd_valid_s7 & ~end_gap) begin
        spec_mean[end_beam] <= upd_load_s6 ? {end_u8_s4[U8_W-1], end_u8_s4}
                                          : upd_mean_s7[SMEAN_W-1:0];
      end
      if (upd_valid_s11 & ~end_gap) begin
        if (upd_load_s6 | upd_floor_s11) begin
          spec_var[end_beam] <= {{(SVAR_W - VMIN_W) {1'b0}}, end_vmin};
        end else begin
          spec_var[end_beam] <= upd_var_s11[SVAR_W-1:0];
        end
      end
    end
  end

endmodule
