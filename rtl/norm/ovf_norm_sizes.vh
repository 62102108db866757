// ----------------------------------------------------------------------------
// ovf_norm_sizes.vh: field widths of the statistics pipeline
// ----------------------------------------------------------------------------
localparam integer SHIFT_W = 4;
localparam integer CLIP_W = 8;
localparam integer COUNT_W = 16;
localparam integer DIFF_W = MEAN_W + 1;
localparam integer STAT_W = MEAN_W + VAR_W;
localparam integer RAM_DEPTH = N_BEAM * N_CHAN / 2;
localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);
localparam integer ZPROD_W = DIFF_W + RSQ_MANT_W;
localparam integer SPROD_W = VAR_W + RSQ_MANT_W;
localparam integer SIGMA_W = SPROD_W - 11;
localparam integer LPROD_W = SIGMA_W + CLIP_W;
localparam integer LIMIT_W = LPROD_W - 4;
localparam integer SQ_W = 2 * DIFF_W;
localparam integer VSTEP_W = SQ_W - 8 + 1;
localparam integer BEAT_W = 4 + BEAM_W + CHAN_W + EPOCH_W + SAMPLE_W;
