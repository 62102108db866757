// ----------------------------------------------------------------------------
// ovf_regs.vh: register offsets, fields and reset values
// ----------------------------------------------------------------------------

// ============================================================================
// Address map (byte addresses on the APB port)
// ============================================================================
localparam [17:0] REG_ID             = 18'h00000;
localparam [17:0] REG_PARAMS         = 18'h00004;
localparam [17:0] REG_STATUS         = 18'h00008;
localparam [17:0] REG_COMMIT         = 18'h0000C;
localparam [17:0] REG_BEAM_EN        = 18'h00010;
localparam [17:0] REG_RES_EN         = 18'h00014;
localparam [17:0] REG_NORM_CTRL      = 18'h00018;
localparam [17:0] REG_NORM_VAR_MIN   = 18'h0001C;
localparam [17:0] REG_REQ_CTRL       = 18'h00020;
localparam [17:0] REG_RFI_CTRL       = 18'h00024;
localparam [17:0] REG_RFI_SPEC       = 18'h00028;
localparam [17:0] REG_RFI_SK         = 18'h0002C;
localparam [17:0] REG_MF_CTRL        = 18'h00030;
localparam [17:0] REG_MF_VAR_MIN     = 18'h00034;
localparam [17:0] REG_THRESH         = 18'h00038;
localparam [17:0] REG_CLUSTER_CTRL   = 18'h0003C;
localparam [17:0] REG_SPP            = 18'h00040;
localparam [17:0] REG_TIME_EPOCH_LO  = 18'h00044;
localparam [17:0] REG_TIME_EPOCH_HI  = 18'h00048;
localparam [17:0] REG_IRQ_STATUS     = 18'h00060;
localparam [17:0] REG_IRQ_ENABLE     = 18'h00064;
localparam [17:0] REG_ERR_STATUS     = 18'h00068;
localparam [17:0] REG_DMA_CTRL       = 18'h00080;
localparam [17:0] REG_DMA_BASE_LO    = 18'h00084;
localparam [17:0] REG_DMA_BASE_HI    = 18'h00088;
localparam [17:0] REG_DMA_WR_IDX     = 18'h0008C;
localparam [17:0] REG_DMA_RD_IDX     = 18'h00090;
localparam [17:0] REG_DMA_STATUS     = 18'h00094;
localparam [17:0] REG_CNT_BASE       = 18'h00100;
localparam [17:0] WIN_PLAN_HDR       = 18'h00800;
localparam [17:0] WIN_CHAN_MASK      = 18'h01000;
localparam [17:0] WIN_MF_SEED        = 18'h08000;
localparam [17:0] WIN_MF_FACTOR      = 18'h10000;
localparam [17:0] WIN_PLAN           = 18'h20000;

localparam [31:0] OVF_ID_VALUE       = 32'h4F46_5242;

// ============================================================================
// Counters (index i at REG_CNT_BASE + 4 * i)
// ============================================================================
localparam integer CNT_SPECTRA       = 0;
localparam integer CNT_ROUNDS        = 1;
localparam integer CNT_GAP_FILLED    = 2;
localparam integer CNT_LATE          = 3;
localparam integer CNT_RESYNC        = 4;
localparam integer CNT_LOST          = 5;
localparam integer CNT_BAD_PACKET    = 6;
localparam integer CNT_DISABLED      = 7;
localparam integer CNT_STALL         = 8;
localparam integer CNT_MASKED        = 9;
localparam integer CNT_SPEC_CLIP     = 10;
localparam integer CNT_JOBS          = 11;
localparam integer CNT_POINTS        = 12;
localparam integer CNT_CLUSTERS      = 13;
localparam integer CNT_EARLY_CLOSE   = 14;
localparam integer CNT_TRIGGERS      = 15;
localparam integer CNT_RECORDS       = 16;
localparam integer CNT_DROPPED       = 17;
localparam integer CNT_AXI_ERR       = 18;
localparam integer CNT_PLAN_ERR      = 19;
localparam integer N_COUNTERS        = 20;

// ============================================================================
// Fields
// ============================================================================
// STATUS
localparam integer STATUS_COMMIT_PENDING = 0;
localparam integer STATUS_PLAN_BANK      = 1;
localparam integer STATUS_MASK_BANK      = 2;
localparam integer STATUS_EPOCH_LSB      = 4;
localparam integer STATUS_LOST_LSB       = 8;

// COMMIT
localparam integer COMMIT_GO         = 0;
localparam integer COMMIT_PLAN_SWAP  = 1;
localparam integer COMMIT_MASK_SWAP  = 2;

// NORM_CTRL: [3:0] shift, [11:4] clip threshold Q4.4
localparam integer NORM_SHIFT_LSB    = 0;
localparam integer NORM_CLIP_LSB     = 4;

// REQ_CTRL: [15:0] gain Q8.8, [16] zero-DM enable
localparam integer REQ_GAIN_LSB      = 0;
localparam integer REQ_ZERO_DM       = 16;

// RFI_CTRL: [0] clip en, [1] spectrum en, [2] SK en, [7:4] M-1, [19:8] channel threshold Q7.4
localparam integer RFI_CLIP_EN       = 0;
localparam integer RFI_SPEC_EN       = 1;
localparam integer RFI_SK_EN         = 2;
localparam integer RFI_SK_M_LSB      = 4;
localparam integer RFI_CHAN_THR_LSB  = 8;

// RFI_SPEC: [7:0] threshold Q4.4, [11:8] shift, [31:16] variance floor
localparam integer RFI_SPEC_THR_LSB  = 0;
localparam integer RFI_SPEC_SHIFT_LSB = 8;
localparam integer RFI_SPEC_VMIN_LSB = 16;

// RFI_SK: [15:0] low bound Q4.12, [31:16] high bound Q4.12
localparam integer RFI_SK_LO_LSB     = 0;
localparam integer RFI_SK_HI_LSB     = 16;

// MF_CTRL: [3:0] shift, [11:4] clip threshold Q4.4, [27:16] settle steps
localparam integer MF_SHIFT_LSB      = 0;
localparam integer MF_CLIP_LSB       = 4;
localparam integer MF_SETTLE_LSB     = 16;

// THRESH: [15:0] candidate Q8.8, [31:16] trigger Q8.8
localparam integer THR_CAND_LSB      = 0;
localparam integer THR_TRIG_LSB      = 16;

// CLUSTER_CTRL: [7:0] link time, [15:8] link delay, [23:16] trigger hold
localparam integer CLU_LINK_T_LSB    = 0;
localparam integer CLU_LINK_DM_LSB   = 8;
localparam integer CLU_HOLD_LSB      = 16;

// IRQ sources
localparam integer IRQ_COMMIT_DONE   = 0;
localparam integer IRQ_RECORD        = 1;
localparam integer IRQ_DROP          = 2;
localparam integer IRQ_AXI_ERR       = 3;
localparam integer IRQ_PLAN_ERR      = 4;
localparam integer IRQ_INGEST        = 5;
localparam integer IRQ_EARLY_CLOSE   = 6;
localparam integer IRQ_TRIGGER       = 7;
localparam integer N_IRQ             = 8;

// DMA_CTRL: [0] enable, [11:8] log2 of ring entries
localparam integer DMA_EN            = 0;
localparam integer DMA_LOG2_LSB      = 8;

// DMA_STATUS: [0] error (write one to clear), [1] draining
localparam integer DMA_STAT_ERR      = 0;
localparam integer DMA_STAT_DRAIN    = 1;

// ============================================================================
// Reset values
// ============================================================================
localparam [31:0] RST_BEAM_EN        = 32'h0000_0000;
localparam [31:0] RST_RES_EN         = 32'h0000_0000;
localparam [31:0] RST_NORM_CTRL      = 32'h0000_0608;
localparam [31:0] RST_NORM_VAR_MIN   = 32'h0000_0100;
localparam [31:0] RST_REQ_CTRL       = 32'h0001_0180;
localparam [31:0] RST_RFI_CTRL       = 32'h0000_60F7;
localparam [31:0] RST_RFI_SPEC       = 32'h0001_0660;
localparam [31:0] RST_RFI_SK         = 32'h1800_0000;
localparam [31:0] RST_MF_CTRL        = 32'h0040_0408;
localparam [31:0] RST_MF_VAR_MIN     = 32'h0000_0100;
localparam [31:0] RST_THRESH         = 32'h0800_0600;
localparam [31:0] RST_CLUSTER_CTRL   = 32'h0010_0820;
localparam [31:0] RST_SPP            = 32'h0000_0001;
