// ----------------------------------------------------------------------------
// ovf_regs.v: APB4 registers, commit, counters and interrupts
// ----------------------------------------------------------------------------
module ovf_regs #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    cfg_epoch,
    cfg_plan_bank,
    cfg_mask_bank,
    cfg_beam_en,
    cfg_res_en,
    cfg_norm_ctrl,
    cfg_norm_var_min,
    cfg_req_ctrl,
    cfg_rfi_ctrl,
    cfg_rfi_spec,
    cfg_rfi_sk,
    cfg_mf_ctrl,
    cfg_mf_var_min,
    cfg_thresh,
    cfg_cluster_ctrl,
    cfg_spp,
    cfg_time_epoch,
    win_wr_valid,
    win_wr_sel,
    win_wr_addr,
    win_wr_data,
    win_wr_bank,
    reg_dma_ctrl,
    reg_dma_base,
    reg_dma_rd_idx,
    reg_dma_err_clear,
    ing_lost,
    dma_wr_idx,
    dma_err,
    dma_drain,
    clu_epoch,
    evt,
    irq_src,
    irq
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Shadowed registers
  // ==========================================================================
  // Index s is at byte offset REG_BEAM_EN + 4s.
  localparam integer N_SHADOW = 15;
  localparam integer SH_BEAM_EN = 0;
  localparam integer SH_RES_EN = 1;
  localparam integer SH_NORM_CTRL = 2;
  localparam integer SH_NORM_VAR_MIN = 3;
  localparam integer SH_REQ_CTRL = 4;
  localparam integer SH_RFI_CTRL = 5;
  localparam integer SH_RFI_SPEC = 6;
  localparam integer SH_RFI_SK = 7;
  localparam integer SH_MF_CTRL = 8;
  localparam integer SH_MF_VAR_MIN = 9;
  localparam integer SH_THRESH = 10;
  localparam integer SH_CLUSTER_CTRL = 11;
  localparam integer SH_SPP = 12;
  localparam integer SH_TIME_EPOCH_LO = 13;
  localparam integer SH_TIME_EPOCH_HI = 14;

  // implemented bits, reserved bits read as zero
  localparam [31:0] MASK_BEAM_EN = {{(32 - N_BEAM) {1'b0}}, {N_BEAM{1'b1}}};
  localparam [31:0] MASK_RES_EN = 32'h0000_001F;
  localparam [31:0] MASK_NORM_CTRL = 32'h0000_0FFF;
  localparam [31:0] MASK_NORM_VAR_MIN = 32'h00FF_FFFF;
  localparam [31:0] MASK_REQ_CTRL = 32'h0001_FFFF;
  localparam [31:0] MASK_RFI_CTRL = 32'h000F_FFF7;
  localparam [31:0] MASK_RFI_SPEC = 32'hFFFF_0FFF;
  localparam [31:0] MASK_MF_CTRL = 32'h0FFF_0FFF;
  localparam [31:0] MASK_CLUSTER_CTRL = 32'h00FF_FFFF;
  localparam [31:0] MASK_ALL = 32'hFFFF_FFFF;

  localparam [32*N_SHADOW-1:0] SHADOW_MASK = {
    MASK_ALL,
    MASK_ALL,
    MASK_ALL,
    MASK_CLUSTER_CTRL,
    MASK_ALL,
    MASK_ALL,
    MASK_MF_CTRL,
    MASK_ALL,
    MASK_RFI_SPEC,
    MASK_RFI_CTRL,
    MASK_REQ_CTRL,
    MASK_NORM_VAR_MIN,
    MASK_NORM_CTRL,
    MASK_RES_EN,
    MASK_BEAM_EN
  };

  localparam [32*N_SHADOW-1:0] SHADOW_RESET = {
    32'd0,
    32'd0,
    RST_SPP,
    RST_CLUSTER_CTRL,
    RST_THRESH,
    RST_MF_VAR_MIN,
    RST_MF_CTRL,
    RST_RFI_SK,
    RST_RFI_SPEC,
    RST_RFI_CTRL,
    RST_REQ_CTRL,
    RST_NORM_VAR_MIN,
    RST_NORM_CTRL,
    RST_RES_EN,
    RST_BEAM_EN
  };

  // ==========================================================================
  // Address map
  // ==========================================================================
  localparam integer PLAN_HDR_WORDS = LEVELS + 1;
  localparam integer MASK_WORDS = N_BEAM * N_CHAN / 32;
  localparam integer SEED_WORDS = N_DM;
  localparam integer FACTOR_WORDS = N_DM * 16;
  localparam integer PLAN_WORDS = 2 * PLAN_DEPTH;

  localparam integer ADDR_PAD = 32 - APB_ADDR_W;
  localparam [31:0] PLAN_HDR_START = {{ADDR_PAD{1'b0}}, WIN_PLAN_HDR};
  localparam [31:0] MASK_START = {{ADDR_PAD{1'b0}}, WIN_CHAN_MASK};
  localparam [31:0] SEED_START = {{ADDR_PAD{1'b0}}, WIN_MF_SEED};
  localparam [31:0] FACTOR_START = {{ADDR_PAD{1'b0}}, WIN_MF_FACTOR};
  localparam [31:0] PLAN_START = {{ADDR_PAD{1'b0}}, WIN_PLAN};
  localparam [31:0] PLAN_HDR_END = PLAN_HDR_START + 4 * PLAN_HDR_WORDS;
  localparam [31:0] MASK_END = MASK_START + 4 * MASK_WORDS;
  localparam [31:0] SEED_END = SEED_START + 4 * SEED_WORDS;
  localparam [31:0] FACTOR_END = FACTOR_START + 4 * FACTOR_WORDS;
  localparam [31:0] PLAN_END = PLAN_START + 4 * PLAN_WORDS;

  localparam [2:0] WIN_SEL_PLAN_HDR = 3'd0;
  localparam [2:0] WIN_SEL_CHAN_MASK = 3'd1;
  localparam [2:0] WIN_SEL_SEED = 3'd2;
  localparam [2:0] WIN_SEL_FACTOR = 3'd3;
  localparam [2:0] WIN_SEL_PLAN = 3'd4;

  localparam [31:0] PARAMS_VALUE = {N_RES[7:0], DM_W[7:0], CHAN_W[7:0], N_BEAM[7:0]};
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam integer COUNT_IDX_W = 6;
  localparam [COUNT_IDX_W-1:0] COUNT_LIMIT = N_COUNTERS[COUNT_IDX_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input [APB_ADDR_W-1:0] paddr;
  input psel;
  input penable;
  input pwrite;
  input [31:0] pwdata;
  input [3:0] pstrb;
  // Protection attributes are accepted and ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [31:0] prdata;
  output pready;
  output pslverr;
  output reg [EPOCH_W-1:0] cfg_epoch;
  output reg cfg_plan_bank;
  output reg cfg_mask_bank;
  output [31:0] cfg_beam_en;
  output [31:0] cfg_res_en;
  output [31:0] cfg_norm_ctrl;
  output [31:0] cfg_norm_var_min;
  output [31:0] cfg_req_ctrl;
  output [31:0] cfg_rfi_ctrl;
  output [31:0] cfg_rfi_spec;
  output [31:0] cfg_rfi_sk;
  output [31:0] cfg_mf_ctrl;
  output [31:0] cfg_mf_var_min;
  output [31:0] cfg_thresh;
  output [31:0] cfg_cluster_ctrl;
  output [31:0] cfg_spp;
  output [TIME_W-1:0] cfg_time_epoch;
  output reg win_wr_valid;
  output reg [2:0] win_wr_sel;
  output reg [15:0] win_wr_addr;
  output reg [31:0] win_wr_data;
  output reg win_wr_bank;
  output reg [31:0] reg_dma_ctrl;
  output [63:0] reg_dma_base;
  output reg [15:0] reg_dma_rd_idx;
  output reg reg_dma_err_clear;
  input [N_BEAM-1:0] ing_lost;
  input [15:0] dma_wr_idx;
  input dma_err;
  input dma_drain;
  input [EPOCH_W-1:0] clu_epoch;
  input [N_COUNTERS-1:0] evt;
  input [N_IRQ-1:0] irq_src;
  output irq;

  // ==========================================================================
  // State
  // ==========================================================================
  reg apb_phase;
  reg decoded_q;
  reg apb_error;
  reg [32*N_SHADOW-1:0] shadow;
  reg [32*N_SHADOW-1:0] pending;
  reg commit_pending;
  reg plan_lock;
  reg mask_lock;
  reg [N_IRQ-1:0] irq_status;
  reg [N_IRQ-1:0] irq_enable;
  reg err_plan;
  reg [31:0] dma_base_lo;
  reg [31:0] dma_base_hi;
  reg [32*N_COUNTERS-1:0] counter;

  // ==========================================================================
  // APB access
  // ==========================================================================
  // Every transfer takes one wait state. The access acts in its first
  // access cycle and the response follows, so a master that samples PREADY
  // late still sees exactly one effect.
  wire access = psel & penable & ~apb_phase & decoded_q;
  wire do_write = access & pwrite;
  assign pready  = apb_phase;
  assign pslverr = apb_phase & apb_error;

  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] addr_word = {{(32 - APB_ADDR_W) {1'b0}}, paddr};
  wire aligned = paddr[1:0] == 2'b00;

  // ==========================================================================
  // Decode in the setup phase
  // ==========================================================================
  wire low_page = paddr[APB_ADDR_W-1:8] == {(APB_ADDR_W - 8) {1'b0}};
  wire [5:0] low_word = paddr[7:2];
  wire hit_id = aligned & low_page & (low_word == REG_ID[7:2]);
  wire hit_params = aligned & low_page & (low_word == REG_PARAMS[7:2]);
  wire hit_status = aligned & low_page & (low_word == REG_STATUS[7:2]);
  wire hit_commit = aligned & low_page & (low_word == REG_COMMIT[7:2]);
  wire hit_shadow = aligned & low_page & (low_word >= REG_BEAM_EN[7:2]) &
      (low_word <= REG_TIME_EPOCH_HI[7:2]);
  wire hit_irq_status = aligned & low_page & (low_word == REG_IRQ_STATUS[7:2]);
  wire hit_irq_enable = aligned & low_page & (low_word == REG_IRQ_ENABLE[7:2]);
  wire hit_err_status = aligned & low_page & (low_word == REG_ERR_STATUS[7:2]);
  wire hit_dma_ctrl = aligned & low_page & (low_word == REG_DMA_CTRL[7:2]);
  wire hit_dma_base_lo = aligned & low_page & (low_word == REG_DMA_BASE_LO[7:2]);
  wire hit_dma_base_hi = aligned & low_page & (low_word == REG_DMA_BASE_HI[7:2]);
  wire hit_dma_wr_idx = aligned & low_page & (low_word == REG_DMA_WR_IDX[7:2]);
  wire hit_dma_rd_idx = aligned & low_page & (low_word == REG_DMA_RD_IDX[7:2]);
  wire hit_dma_status = aligned & low_page & (low_word == REG_DMA_STATUS[7:2]);

  wire count_page = paddr[APB_ADDR_W-1:8] == REG_CNT_BASE[APB_ADDR_W-1:8];
  wire hit_counter = aligned & count_page & (paddr[7:2] < COUNT_LIMIT);

  wire hit_plan_hdr = aligned & (addr_word >= PLAN_HDR_START) & (addr_word < PLAN_HDR_END);
  wire hit_chan_mask = aligned & (addr_word >= MASK_START) & (addr_word < MASK_END);
  wire hit_seed = aligned & (addr_word >= SEED_START) & (addr_word < SEED_END);
  wire hit_factor = aligned & (addr_word >= FACTOR_START) & (addr_word < FACTOR_END);
  wire hit_plan = aligned & (addr_word >= PLAN_START) & (addr_word < PLAN_END);
  wire hit_window = hit_plan_hdr | hit_chan_mask | hit_seed | hit_factor | hit_plan;

  reg [2:0] hit_window_sel;
  reg [APB_ADDR_W-3:0] hit_window_base;
  always @(*) begin
    if (hit_plan) begin
      hit_window_sel  = WIN_SEL_PLAN;
      hit_window_base = WIN_PLAN[APB_ADDR_W-1:2];
    end else if (hit_factor) begin
      hit_window_sel  = WIN_SEL_FACTOR;
      hit_window_base = WIN_MF_FACTOR[APB_ADDR_W-1:2];
    end else if (hit_seed) begin
      hit_window_sel  = WIN_SEL_SEED;
      hit_window_base = WIN_MF_SEED[APB_ADDR_W-1:2];
    end else if (hit_chan_mask) begin
      hit_window_sel  = WIN_SEL_CHAN_MASK;
      hit_window_base = WIN_CHAN_MASK[APB_ADDR_W-1:2];
    end else begin
      hit_window_sel  = WIN_SEL_PLAN_HDR;
      hit_window_base = WIN_PLAN_HDR[APB_ADDR_W-1:2];
    end
  end

  wire hit_mapped = hit_id | hit_params | hit_status | hit_commit | hit_shadow | hit_irq_status |
      hit_irq_enable | hit_err_status | hit_dma_ctrl | hit_dma_base_lo | hit_dma_base_hi |
      hit_dma_wr_idx | hit_dma_rd_idx | hit_dma_status | hit_counter | hit_window;

  // ==========================================================================
  // Decode register
  // ==========================================================================
  // APB4 holds the address from the setup phase through the access, so the
  // access uses the decode registered in the first cycle of the transfer,
  // which is the setup phase. An access phase that comes without a setup
  // phase loads the decode in its own first cycle and takes a second wait
  // state. These flops have no reset, so that a setup phase in the last
  // cycle of reset still serves an access in the first cycle after it.
  wire decode_load = psel & ~decoded_q;

  reg sel_id;
  reg sel_params;
  reg sel_status;
  reg sel_commit;
  reg sel_shadow;
  reg sel_irq_status;
  reg sel_irq_enable;
  reg sel_err_status;
  reg sel_dma_ctrl;
  reg sel_dma_base_lo;
  reg sel_dma_base_hi;
  reg sel_dma_wr_idx;
  reg sel_dma_rd_idx;
  reg sel_dma_status;
  reg sel_counter;
  reg sel_window;
  reg sel_plan_bank;
  reg sel_read_only;
  reg mapped;
  reg [5:0] shadow_index;
  reg [COUNT_IDX_W-1:0] count_index;
  reg [2:0] window_sel;
  reg [APB_ADDR_W-3:0] window_index;

  always @(posedge clk) begin
    decoded_q <= psel & ~apb_phase;
    if (decode_load) begin
      sel_id          <= hit_id;
      sel_params      <= hit_params;
      sel_status      <= hit_status;
      sel_commit      <= hit_commit;
      sel_shadow      <= hit_shadow;
      sel_irq_status  <= hit_irq_status;
      sel_irq_enable  <= hit_irq_enable;
      sel_err_status  <= hit_err_status;
      sel_dma_ctrl    <= hit_dma_ctrl;
      sel_dma_base_lo <= hit_dma_base_lo;
      sel_dma_base_hi <= hit_dma_base_hi;
      sel_dma_wr_idx  <= hit_dma_wr_idx;
      sel_dma_rd_idx  <= hit_dma_rd_idx;
      sel_dma_status  <= hit_dma_status;
      sel_counter     <= hit_counter;
      sel_window      <= hit_window;
      sel_plan_bank   <= hit_plan_hdr | hit_seed | hit_factor | hit_plan;
      sel_read_only   <= hit_id | hit_params | hit_status | hit_dma_wr_idx;
      mapped          <= hit_mapped;
      shadow_index    <= low_word - REG_BEAM_EN[7:2];
      count_index     <= paddr[7:2];
      window_sel      <= hit_window_sel;
      window_index    <= paddr[APB_ADDR_W-1:2] - hit_window_base;
    end
  end

  wire commit_go = pwdata[COMMIT_GO] & pstrb[0];
  wire window_locked = sel_plan_bank ? plan_lock : mask_lock;

  wire access_error = ~mapped |
      (pwrite & sel_read_only) |
      (pwrite & sel_commit & commit_go & commit_pending) |
      (pwrite & sel_window & (window_locked | (pstrb != 4'hF)));

  wire write_ok = do_write & ~access_error;

  // ==========================================================================
  // Read data
  // ==========================================================================
  wire [31:0] status_value;
  assign status_value[STATUS_COMMIT_PENDING] = commit_pending;
  assign status_value[STATUS_PLAN_BANK] = cfg_plan_bank;
  assign status_value[STATUS_MASK_BANK] = cfg_mask_bank;
  assign status_value[3] = 1'b0;
  assign status_value[STATUS_EPOCH_LSB+:EPOCH_W] = cfg_epoch;
  assign status_value[31:STATUS_LOST_LSB] = {{(32 - STATUS_LOST_LSB - N_BEAM) {1'b0}}, ing_lost};

  wire [31:0] dma_status_value = {30'd0, dma_drain, dma_err};

  reg  [31:0] read_value;
  always @(*) begin
    read_value = 32'd0;
    if (sel_id) read_value = OVF_ID_VALUE;
    if (sel_params) read_value = PARAMS_VALUE;
    if (sel_status) read_value = status_value;
    if (sel_shadow) read_value = shadow[shadow_index*32+:32];
    if (sel_irq_status) read_value = {{(32 - N_IRQ) {1'b0}}, irq_status};
    if (sel_irq_enable) read_value = {{(32 - N_IRQ) {1'b0}}, irq_enable};
    if (sel_err_status) read_value = {31'd0, err_plan};
    if (sel_dma_ctrl) read_value = reg_dma_ctrl;
    if (sel_dma_base_lo) read_value = dma_base_lo;
    if (sel_dma_base_hi) read_value = dma_base_hi;
    if (sel_dma_wr_idx) read_value = {16'd0, dma_wr_idx};
    if (sel_dma_rd_idx) read_value = {16'd0, reg_dma_rd_idx};
    if (sel_dma_status) read_value = dma_status_value;
    if (sel_counter) read_value = counter[count_index*32+:32];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_phase <= 1'b0;
      prdata    <= 32'd0;
      apb_error <= 1'b0;
    end else begin
      apb_phase <= access;
      if (access) begin
        prdata <= pwrite ? 32'd0 : read_value;
        apb_error <= access_error;
      end
    end
  end

  // ==========================================================================
  // Shadows and commit
  // ==========================================================================
  wire shadow_write = write_ok & sel_shadow;
  wire commit_write = write_ok & sel_commit & commit_go;
  wire commit_done = commit_pending & (clu_epoch == cfg_epoch);

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow         <= SHADOW_RESET;
      pending        <= SHADOW_RESET;
      cfg_epoch      <= {EPOCH_W{1'b0}};
      cfg_plan_bank  <= 1'b0;
      cfg_mask_bank  <= 1'b0;
      commit_pending <= 1'b0;
      plan_lock      <= 1'b0;
      mask_lock      <= 1'b0;
    end else begin
      for (s = 0; s < N_SHADOW; s = s + 1) begin
        if (shadow_write && (shadow_index == s[5:0])) begin
          shadow[s*32+:32] <= ((shadow[s*32+:32] & ~byte_mask) | (pwdata & byte_mask)) &
              SHADOW_MASK[s*32+:32];
        end
      end

      if (commit_write) begin
        pending        <= shadow;
        cfg_epoch      <= cfg_epoch + 1'b1;
        commit_pending <= 1'b1;
        plan_lock      <= pwdata[COMMIT_PLAN_SWAP];
        mask_lock      <= pwdata[COMMIT_MASK_SWAP];
        cfg_plan_bank  <= cfg_plan_bank ^ pwdata[COMMIT_PLAN_SWAP];
        cfg_mask_bank  <= cfg_mask_bank ^ pwdata[COMMIT_MASK_SWAP];
      end else if (commit_done) begin
        commit_pending <= 1'b0;
        plan_lock      <= 1'b0;
        mask_lock      <= 1'b0;
      end
    end
  end

  assign cfg_beam_en      = pending[SH_BEAM_EN*32+:32];
  assign cfg_res_en       = pending[SH_RES_EN*32+:32];
  assign cfg_norm_ctrl    = pending[SH_NORM_CTRL*32+:32];
  assign cfg_norm_var_min = pending[SH_NORM_VAR_MIN*32+:32];
  assign cfg_req_ctrl     = pending[SH_REQ_CTRL*32+:32];
  assign cfg_rfi_ctrl     = pending[SH_RFI_CTRL*32+:32];
  assign cfg_rfi_spec     = pending[SH_RFI_SPEC*32+:32];
  assign cfg_rfi_sk       = pending[SH_RFI_SK*32+:32];
  assign cfg_mf_ctrl      = pending[SH_MF_CTRL*32+:32];
  assign cfg_mf_var_min   = pending[SH_MF_VAR_MIN*32+:32];
  assign cfg_thresh       = pending[SH_THRESH*32+:32];
  assign cfg_cluster_ctrl = pending[SH_CLUSTER_CTRL*32+:32];
  assign cfg_spp          = pending[SH_SPP*32+:32];
  assign cfg_time_epoch   = {pending[SH_TIME_EPOCH_HI*32+:32], pending[SH_TIME_EPOCH_LO*32+:32]};

  // ==========================================================================
  // Window writes
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wr_valid <= 1'b0;
      win_wr_sel   <= 3'd0;
      win_wr_addr  <= 16'd0;
      win_wr_data  <= 32'd0;
      win_wr_bank  <= 1'b0;
    end else begin
      win_wr_valid <= write_ok & sel_window;
      if (write_ok && sel_window) begin
        win_wr_sel  <= window_sel;
        win_wr_addr <= window_index;
        win_wr_data <= pwdata;
        win_wr_bank <= sel_plan_bank ? ~cfg_plan_bank : ~cfg_mask_bank;
      end
    end
  end

  // ==========================================================================
  // Interrupts and errors
  // ==========================================================================
  // A source that fires in the cycle of its W1C keeps the bit set.
  wire [N_IRQ-1:0] irq_fire = irq_src | {{(N_IRQ - 1) {1'b0}}, commit_done};
  wire [N_IRQ-1:0] irq_clear = (write_ok & sel_irq_status) ? pwdata[N_IRQ-1:0] & byte_mask[N_IRQ-1:0] :
      {N_IRQ{1'b0}};
  wire err_clear = write_ok & sel_err_status & pwdata[0] & pstrb[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {N_IRQ{1'b0}};
      irq_enable <= {N_IRQ{1'b0}};
      err_plan   <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_fire;
      if (write_ok && sel_irq_enable) begin
        irq_enable <= (irq_enable & ~byte_mask[N_IRQ-1:0]) | (pwdata[N_IRQ-1:0] & byte_mask[N_IRQ-1:0]);
      end
      err_plan <= (err_plan & ~err_clear) | evt[CNT_PLAN_ERR];
    end
  end

  assign irq = |(irq_status & irq_enable);

  // ==========================================================================
  // DMA registers
  // ==========================================================================
  localparam [31:0] MASK_DMA_CTRL = 32'h0000_0F01;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_dma_ctrl      <= 32'd0;
      dma_base_lo       <= 32'd0;
      dma_base_hi       <= 32'd0;
      reg_dma_rd_idx    <= 16'd0;
      reg_dma_err_clear <= 1'b0;
    end else begin
      if (write_ok && sel_dma_ctrl) begin
        reg_dma_ctrl <= ((reg_dma_ctrl & ~byte_mask) | (pwdata & byte_mask)) & MASK_DMA_CTRL;
      end
      if (write_ok && sel_dma_base_lo) begin
        dma_base_lo <= (dma_base_lo & ~byte_mask) | (pwdata & byte_mask);
      end
      if (write_ok && sel_dma_base_hi) begin
        dma_base_hi <= (dma_base_hi & ~byte_mask) | (pwdata & byte_mask);
      end
      if (write_ok && sel_dma_rd_idx) begin
        reg_dma_rd_idx <= (reg_dma_rd_idx & ~byte_mask[15:0]) | (pwdata[15:0] & byte_mask[15:0]);
      end
      reg_dma_err_clear <= write_ok & sel_dma_status & pwdata[DMA_STAT_ERR] & pstrb[0];
    end
  end

  assign reg_dma_base = {dma_base_hi, dma_base_lo};

  // ==========================================================================
  // Counters
  // ==========================================================================
  // A write clears the counter, and an event in the same cycle is kept, so
  // the counter then holds one.
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= {(32 * N_COUNTERS) {1'b0}};
    end else begin
      for (c = 0; c < N_COUNTERS; c = c + 1) begin
        if (write_ok && sel_counter && (count_index == c[COUNT_IDX_W-1:0])) begin
          counter[c*32+:32] <= {31'd0, evt[c]};
        end else if (evt[c] && (counter[c*32+:32] != COUNT_MAX)) begin
          counter[c*32+:32] <= counter[c*32+:32] + 32'd1;
        end
      end
    end
  end

endmodule
