// ----------------------------------------------------------------------------
// ovf_params.vh: sizes, widths and formats of the block
// ----------------------------------------------------------------------------
// Included inside every module body after its parameter list. The including
// module declares the parameters N_BEAM, N_CHAN, N_DM and STREAM_WORDS.

// ============================================================================
// Fixed sizes
// ============================================================================
localparam integer N_RES             = 5;
localparam integer BOX_MAX           = 32;
localparam integer N_BOX             = 10;
localparam integer HIST_DEPTH        = BOX_MAX - 1;
localparam integer ENGINE_LANES      = 4;
localparam integer STATE_BANKS       = 16;
localparam integer STATE_IN_STAGES   = 1;
localparam integer STATE_OUT_STAGES  = 1;
localparam integer STATE_READ_DELAY  = 10;
localparam integer STATE_WBUF_DEPTH  = 8;
localparam integer CLUSTER_SLOTS     = 8;
localparam integer REORDER_WINDOW    = 4;
localparam integer GAP_FILL_MAX      = 12;
localparam integer IDLE_ROUNDS       = 8;
localparam integer IDLE_FILL_MAX     = 320;
localparam integer RFI_BLOCK_MAX     = 16;
localparam integer ROUND_QUEUE_DEPTH = 64;
localparam integer JOB_SLOTS         = 8;
localparam integer JOB_TAGS          = 32;
localparam integer DMA_OUTSTANDING   = 4;
localparam integer RECORD_FIFO_DEPTH = 32;
localparam integer RSQRT_LATENCY     = 6;

// Cycles of a round at full rate, 36,621 at the chip size
localparam integer ROUND_CYCLES      = (36621 * N_BEAM * N_CHAN + 4095) / 4096;

// ============================================================================
// Index widths
// ============================================================================
localparam integer BEAM_W    = (N_BEAM > 1) ? $clog2(N_BEAM) : 1;
localparam integer CHAN_W    = $clog2(N_CHAN);
localparam integer DM_W      = $clog2(N_DM);
localparam integer RES_W     = 3;
localparam integer BOX_W     = 4;
localparam integer WIDTH_W   = 6;
localparam integer LEVELS    = CHAN_W + 1;
localparam integer LEVEL_W   = $clog2(LEVELS + 1);
localparam integer EPOCH_W   = 4;
localparam integer RND_W     = 24;
localparam integer TAG_W     = $clog2(JOB_TAGS);
localparam integer SLOT_W    = $clog2(JOB_SLOTS);
localparam integer GAP_W     = DM_W + 1;

// ============================================================================
// Value formats
// ============================================================================
localparam integer TIME_W    = 64;
localparam integer SEQ_W     = 48;
localparam integer SAMPLE_W  = 8;
localparam integer MEAN_W    = 16;
localparam integer VAR_W     = 24;
localparam integer Z_W       = 12;
localparam integer Z_FRAC    = 4;
localparam integer Q_W       = 4;
localparam integer STATE_W   = Q_W + CHAN_W;
localparam integer SN_W      = 16;
localparam integer SN_FRAC   = 8;
localparam integer RSQ_IN_W  = 32;
localparam integer RSQ_MANT_W = 16;
localparam integer RSQ_SHIFT_W = 5;
localparam integer MF_MEAN_W = STATE_W + 8;
localparam integer MF_VAR_W  = 32;
localparam integer MF_FACT_W = 16;
localparam integer MF_HOLD_W = 6;
// History and statistics macros: request and read-data register stages in
// the RAM wrapper. The matched filter's stage numbers assume both are one.
localparam integer MF_RAM_IN_STAGES  = 1;
localparam integer MF_RAM_OUT_STAGES = 1;

// ============================================================================
// Plan and state memory
// ============================================================================
localparam integer PLAN_DEPTH       = 16 * N_DM;
localparam integer PLAN_ADDR_W      = $clog2(PLAN_DEPTH);
localparam integer PLAN_ENTRY_W     = 64;
localparam integer PLAN_BASE_W      = 19;
localparam integer PLAN_LEN_W       = 5;
localparam integer PLAN_LAG_W       = 10;
localparam integer STREAM_ADDR_W    = $clog2(STREAM_WORDS);
localparam integer SM_ADDR_W        = $clog2(N_RES * STREAM_WORDS);
localparam integer BANK_W           = $clog2(STATE_BANKS);
localparam integer SM_ROW_W         = SM_ADDR_W - BANK_W;
// Stream steps wrap at 3 x 2^PLAN_LAG_W, a multiple of every ring length.
localparam integer STEP_WRAP        = 3 * (1 << PLAN_LAG_W);
localparam integer STEP_W           = PLAN_LAG_W + 2;

// plan entry fields
localparam integer PE_KIND          = 0;
localparam integer PE_POP           = 1;
localparam integer PE_DST_LSB       = 2;
localparam integer PE_RD_BASE_LSB   = 4;
localparam integer PE_RD_LEN_LSB    = 23;
localparam integer PE_LAG_LSB       = 28;
localparam integer PE_WR_BASE_LSB   = 38;
localparam integer PE_WR_LEN_LSB    = 57;

localparam [0:0] PE_KIND_MOVE       = 1'b0;
localparam [0:0] PE_KIND_ADD        = 1'b1;
localparam [1:0] PE_DST_FIFO        = 2'd0;
localparam [1:0] PE_DST_RING        = 2'd1;
localparam [1:0] PE_DST_TRIAL       = 2'd2;

// ============================================================================
// Candidate record and AXI
// ============================================================================
localparam integer RECORD_W         = 256;
localparam integer AXI_ADDR_W       = 64;
localparam integer AXI_DATA_W       = 64;
localparam integer AXI_ID_W         = 4;
localparam integer APB_ADDR_W       = 18;

localparam integer REC_FLAG_GAP       = 0;
localparam integer REC_FLAG_EARLY     = 1;
localparam integer REC_FLAG_TRIGGERED = 2;
localparam integer REC_FLAG_BLANKED   = 3;

// ============================================================================
// Cluster slot entry
// ============================================================================
localparam integer CLU_DELAY_W      = DM_W + 4;
localparam integer CLU_MEMBERS_W    = 32;
// estimate margin, a quarter of the peak S/N
localparam integer EST_SHIFT        = 2;
// run of a point, a sixteenth of its S/N and twelve trials each side
localparam integer RUN_SHIFT        = 4;
localparam integer RUN_REACH        = 12;
// amplitude of a trial, its best product without the measured noise
localparam integer AMP_W            = 24;
localparam integer AMP_SHIFT        = 12;
// S/N 32 in Q8.8, from which points are placed by amplitude
localparam integer AMP_GATE         = 8192;

// box of a point less one base round, and the same plus its delay
localparam integer CLU_REACH_W      = $clog2(BOX_MAX) + N_RES - 1;
localparam integer CLU_EXTENT_W     = CLU_DELAY_W + 1;
// box length w x 2^r in base rounds, up to 512, and a cluster's widest box
localparam integer CLU_BOX_LEN_W    = CLU_REACH_W + 1;
