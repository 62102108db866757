// ----------------------------------------------------------------------------
// ovf_top.v: Ovalle-FRB top level and unit wiring
// ----------------------------------------------------------------------------
module ovf_top #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    test_en,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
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
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    trig_valid,
    trig_beam,
    trig_res,
    trig_trial,
    trig_width,
    trig_snr,
    trig_time,
    irq
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input                   clk;
  input                   rst_n;
  input                   test_en;

  input  [          63:0] s_axis_tdata;
  input                   s_axis_tvalid;
  output                  s_axis_tready;
  input                   s_axis_tlast;

  input  [APB_ADDR_W-1:0] paddr;
  input                   psel;
  input                   penable;
  input                   pwrite;
  input  [          31:0] pwdata;
  input  [           3:0] pstrb;
  input  [           2:0] pprot;
  output [          31:0] prdata;
  output                  pready;
  output                  pslverr;

  output [  AXI_ID_W-1:0] m_axi_awid;
  output [AXI_ADDR_W-1:0] m_axi_awaddr;
  output [           7:0] m_axi_awlen;
  output [           2:0] m_axi_awsize;
  output [           1:0] m_axi_awburst;
  output                  m_axi_awlock;
  output [           3:0] m_axi_awcache;
  output [           2:0] m_axi_awprot;
  output [           3:0] m_axi_awqos;
  output                  m_axi_awvalid;
  input                   m_axi_awready;
  output [AXI_DATA_W-1:0] m_axi_wdata;
  output [           7:0] m_axi_wstrb;
  output                  m_axi_wlast;
  output                  m_axi_wvalid;
  input                   m_axi_wready;
  input  [  AXI_ID_W-1:0] m_axi_bid;
  input  [           1:0] m_axi_bresp;
  input                   m_axi_bvalid;
  output                  m_axi_bready;

  output                  trig_valid;
  output [    BEAM_W-1:0] trig_beam;
  output [     RES_W-1:0] trig_res;
  output [      DM_W-1:0] trig_trial;
  output [   WIDTH_W-1:0] trig_width;
  output [      SN_W-1:0] trig_snr;
  output [    TIME_W-1:0] trig_time;
  output                  irq;

  // ==========================================================================
  // Reset release
  // ==========================================================================
  wire rst_n_sync;

  ovf_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // ==========================================================================
  // Configuration, windows, status and events
  // ==========================================================================
  wire [     EPOCH_W-1:0] cfg_epoch;
  wire                    cfg_plan_bank;
  wire                    cfg_mask_bank;
  wire [            31:0] cfg_beam_en;
  wire [            31:0] cfg_res_en;
  wire [            31:0] cfg_norm_ctrl;
  wire [            31:0] cfg_norm_var_min;
  wire [            31:0] cfg_req_ctrl;
  wire [            31:0] cfg_rfi_ctrl;
  wire [            31:0] cfg_rfi_spec;
  wire [            31:0] cfg_rfi_sk;
  wire [            31:0] cfg_mf_ctrl;
  wire [            31:0] cfg_mf_var_min;
  wire [            31:0] cfg_thresh;
  wire [            31:0] cfg_cluster_ctrl;
  wire [            31:0] cfg_spp;
  wire [            63:0] cfg_time_epoch;

  wire                    win_wr_valid;
  wire [             2:0] win_wr_sel;
  wire [            15:0] win_wr_addr;
  wire [            31:0] win_wr_data;
  wire                    win_wr_bank;

  wire [            31:0] reg_dma_ctrl;
  wire [            63:0] reg_dma_base;
  wire [            15:0] reg_dma_rd_idx;
  wire                    reg_dma_err_clear;

  wire [      N_BEAM-1:0] ing_lost;
  wire [            15:0] dma_wr_idx;
  wire                    dma_err;
  wire                    dma_drain;
  wire [     EPOCH_W-1:0] clu_epoch;
  wire [  N_COUNTERS-1:0] evt;
  wire [       N_IRQ-1:0] irq_src;

  // ==========================================================================
  // Unit buses
  // ==========================================================================
  // ingest
  wire                    ing_valid;
  wire                    ing_ready;
  wire                    ing_mark;
  wire                    ing_cfg;
  wire [      BEAM_W-1:0] ing_beam;
  wire [      CHAN_W-1:0] ing_chan;
  wire                    ing_gap;
  wire                    ing_blank;
  wire [     EPOCH_W-1:0] ing_epoch;
  wire [    SAMPLE_W-1:0] ing_x;
  wire                    ing_rt_valid;
  wire                    ing_rt_ready;
  wire [      TIME_W-1:0] ing_rt_time;
  wire                    ing_evt_spectra;
  wire                    ing_evt_round;
  wire                    ing_evt_gap_filled;
  wire                    ing_evt_late;
  wire                    ing_evt_resync;
  wire                    ing_evt_lost;
  wire                    ing_evt_bad_packet;
  wire                    ing_evt_disabled;
  wire                    ing_evt_stall;

  // round time queue
  wire                    rtq_valid;
  wire                    rtq_ready;
  wire [      TIME_W-1:0] rtq_time;
  wire [$clog2(ROUND_QUEUE_DEPTH+1)-1:0] rtq_count;

  // normalizer statistics
  wire                    nst_valid;
  wire                    nst_ready;
  wire                    nst_mark;
  wire                    nst_cfg;
  wire [      BEAM_W-1:0] nst_beam;
  wire [      CHAN_W-1:0] nst_chan;
  wire                    nst_gap;
  wire                    nst_blank;
  wire [     EPOCH_W-1:0] nst_epoch;
  wire [    SAMPLE_W-1:0] nst_x;
  wire [         Z_W-1:0] nst_z;

  // RFI excision
  wire                    rfi_valid;
  wire                    rfi_ready;
  wire                    rfi_mark;
  wire                    rfi_cfg;
  wire [      BEAM_W-1:0] rfi_beam;
  wire [      CHAN_W-1:0] rfi_chan;
  wire                    rfi_gap;
  wire                    rfi_blank;
  wire [     EPOCH_W-1:0] rfi_epoch;
  wire [         Z_W-1:0] rfi_z;
  wire                    rfi_masked;
  wire                    rfi_evt_masked;
  wire                    rfi_evt_spec_clip;

  // requantizer
  wire                    nrq_valid;
  wire                    nrq_ready;
  wire                    nrq_mark;
  wire                    nrq_cfg;
  wire [      BEAM_W-1:0] nrq_beam;
  wire [      CHAN_W-1:0] nrq_chan;
  wire                    nrq_gap;
  wire                    nrq_blank;
  wire [     EPOCH_W-1:0] nrq_epoch;
  wire [         Q_W-1:0] nrq_q;

  // decimator to engine
  wire                    dec_jb_valid;
  wire [      SLOT_W-1:0] dec_jb_slot;
  wire [      BEAM_W-1:0] dec_jb_beam;
  wire [    CHAN_W-5:0]   dec_jb_word;
  wire [            63:0] dec_jb_data;
  wire                    dec_job_valid;
  wire                    dec_job_ready;
  wire [      SLOT_W-1:0] dec_job_slot;
  wire [       RES_W-1:0] dec_job_res;
  wire [       RND_W-1:0] dec_job_rnd;
  wire [       TAG_W-1:0] dec_job_tag;
  wire [     EPOCH_W-1:0] dec_job_epoch;
  wire [      N_BEAM-1:0] dec_job_beams;
  wire [      N_BEAM-1:0] dec_job_blank;
  wire [      N_BEAM-1:0] dec_job_gap;
  wire                    dec_job_cfg;
  wire                    eng_slot_free;
  wire [      TIME_W-1:0] dec_time;

  // engine to state memory
  wire [            ENGINE_LANES-1:0] eng_sm_rd_valid;
  wire [     ENGINE_LANES*BEAM_W-1:0] eng_sm_rd_beam;
  wire [  ENGINE_LANES*SM_ADDR_W-1:0] eng_sm_rd_addr;
  wire                                sm_rd_stall;
  wire [            ENGINE_LANES-1:0] sm_rd_data_valid;
  wire [    ENGINE_LANES*STATE_W-1:0] sm_rd_data;
  wire [            ENGINE_LANES-1:0] eng_sm_wr_valid;
  wire [     ENGINE_LANES*BEAM_W-1:0] eng_sm_wr_beam;
  wire [  ENGINE_LANES*SM_ADDR_W-1:0] eng_sm_wr_addr;
  wire [    ENGINE_LANES*STATE_W-1:0] eng_sm_wr_data;
  wire [            ENGINE_LANES-1:0] sm_wr_ready;
  wire [                  N_BEAM-1:0] eng_sm_sleep;

  // engine to matched filter
  wire                    eng_tr_valid;
  wire                    eng_tr_ready;
  wire                    eng_tr_mark;
  wire [      BEAM_W-1:0] eng_tr_beam;
  wire [        DM_W-1:0] eng_tr_trial;
  wire [     STATE_W-1:0] eng_tr_value;
  wire [       RES_W-1:0] eng_tr_res;
  wire [       RND_W-1:0] eng_tr_rnd;
  wire [       TAG_W-1:0] eng_tr_tag;
  wire [     EPOCH_W-1:0] eng_tr_epoch;
  wire                    eng_tr_warm;
  wire [       GAP_W-1:0] eng_tr_since_gap;
  wire                    eng_evt_job;
  wire                    eng_evt_plan_err;
  wire [             2:0] eng_lanes_issued;

  // matched filter to peak finder
  wire                    mf_valid;
  wire                    mf_ready;
  wire                    mf_mark;
  wire [      BEAM_W-1:0] mf_beam;
  wire [        DM_W-1:0] mf_trial;
  wire [       RES_W-1:0] mf_res;
  wire [       RND_W-1:0] mf_rnd;
  wire [       TAG_W-1:0] mf_tag;
  wire [     EPOCH_W-1:0] mf_epoch;
  wire [        SN_W-1:0] mf_snr;
  wire [       AMP_W-1:0] mf_amp;
  wire [       BOX_W-1:0] mf_box;
  wire                    mf_live;
  wire [       GAP_W-1:0] mf_since_gap;

  // peak finder to clusterer
  wire                    pk_valid;
  wire                    pk_ready;
  wire                    pk_mark;
  wire [      BEAM_W-1:0] pk_beam;
  wire [       RES_W-1:0] pk_res;
  wire [        DM_W-1:0] pk_trial;
  wire [       BOX_W-1:0] pk_box;
  wire [        SN_W-1:0] pk_snr;
  wire [       AMP_W-1:0] pk_amp;
  wire [       RND_W-1:0] pk_rnd;
  wire [       TAG_W-1:0] pk_tag;
  wire [     EPOCH_W-1:0] pk_epoch;
  wire                    pk_gap;
  wire [        DM_W-1:0] pk_run_lo;
  wire [        DM_W-1:0] pk_run_hi;

  // clusterer outputs
  wire [       TAG_W-1:0] clu_time_tag;
  wire                    clu_tag_retire;
  wire                    clu_trg_valid;
  wire [      BEAM_W-1:0] clu_trg_beam;
  wire [       RES_W-1:0] clu_trg_res;
  wire [        DM_W-1:0] clu_trg_trial;
  wire [     WIDTH_W-1:0] clu_trg_width;
  wire [        SN_W-1:0] clu_trg_snr;
  wire [      TIME_W-1:0] clu_trg_time;
  wire                    clu_rec_valid;
  wire [    RECORD_W-1:0] clu_rec_data;
  wire                    clu_evt_point;
  wire                    clu_evt_closed;
  wire                    clu_evt_early;

  // trigger and DMA events
  wire                    trg_evt_trigger;
  wire                    dma_evt_record;
  wire                    dma_evt_drop;
  wire                    dma_evt_axi_err;

  // ==========================================================================
  // Event and interrupt vectors
  // ==========================================================================
  assign evt[CNT_SPECTRA]     = ing_evt_spectra;
  assign evt[CNT_ROUNDS]      = ing_evt_round;
  assign evt[CNT_GAP_FILLED]  = ing_evt_gap_filled;
  assign evt[CNT_LATE]        = ing_evt_late;
  assign evt[CNT_RESYNC]      = ing_evt_resync;
  assign evt[CNT_LOST]        = ing_evt_lost;
  assign evt[CNT_BAD_PACKET]  = ing_evt_bad_packet;
  assign evt[CNT_DISABLED]    = ing_evt_disabled;
  assign evt[CNT_STALL]       = ing_evt_stall;
  assign evt[CNT_MASKED]      = rfi_evt_masked;
  assign evt[CNT_SPEC_CLIP]   = rfi_evt_spec_clip;
  assign evt[CNT_JOBS]        = eng_evt_job;
  assign evt[CNT_POINTS]      = clu_evt_point;
  assign evt[CNT_CLUSTERS]    = clu_evt_closed;
  assign evt[CNT_EARLY_CLOSE] = clu_evt_early;
  assign evt[CNT_TRIGGERS]    = trg_evt_trigger;
  assign evt[CNT_RECORDS]     = dma_evt_record;
  assign evt[CNT_DROPPED]     = dma_evt_drop;
  assign evt[CNT_AXI_ERR]     = dma_evt_axi_err;
  assign evt[CNT_PLAN_ERR]    = eng_evt_plan_err;

  // Commit completion is raised inside the control unit.
  assign irq_src[IRQ_COMMIT_DONE] = 1'b0;
  assign irq_src[IRQ_RECORD]      = dma_evt_record;
  assign irq_src[IRQ_DROP]        = dma_evt_drop;
  assign irq_src[IRQ_AXI_ERR]     = dma_evt_axi_err;
  assign irq_src[IRQ_PLAN_ERR]    = eng_evt_plan_err;
  assign irq_src[IRQ_INGEST]      = ing_evt_resync | ing_evt_lost | ing_evt_bad_packet;
  assign irq_src[IRQ_EARLY_CLOSE] = clu_evt_early;
  assign irq_src[IRQ_TRIGGER]     = trg_evt_trigger;

  // ==========================================================================
  // Control
  // ==========================================================================
  ovf_regs #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .cfg_epoch        (cfg_epoch),
      .cfg_plan_bank    (cfg_plan_bank),
      .cfg_mask_bank    (cfg_mask_bank),
      .cfg_beam_en      (cfg_beam_en),
      .cfg_res_en       (cfg_res_en),
      .cfg_norm_ctrl    (cfg_norm_ctrl),
      .cfg_norm_var_min (cfg_norm_var_min),
      .cfg_req_ctrl     (cfg_req_ctrl),
      .cfg_rfi_ctrl     (cfg_rfi_ctrl),
      .cfg_rfi_spec     (cfg_rfi_spec),
      .cfg_rfi_sk       (cfg_rfi_sk),
      .cfg_mf_ctrl      (cfg_mf_ctrl),
      .cfg_mf_var_min   (cfg_mf_var_min),
      .cfg_thresh       (cfg_thresh),
      .cfg_cluster_ctrl (cfg_cluster_ctrl),
      .cfg_spp          (cfg_spp),
      .cfg_time_epoch   (cfg_time_epoch),
      .win_wr_valid     (win_wr_valid),
      .win_wr_sel       (win_wr_sel),
      .win_wr_addr      (win_wr_addr),
      .win_wr_data      (win_wr_data),
      .win_wr_bank      (win_wr_bank),
      .reg_dma_ctrl     (reg_dma_ctrl),
      .reg_dma_base     (reg_dma_base),
      .reg_dma_rd_idx   (reg_dma_rd_idx),
      .reg_dma_err_clear(reg_dma_err_clear),
      .ing_lost         (ing_lost),
      .dma_wr_idx       (dma_wr_idx),
      .dma_err          (dma_err),
      .dma_drain        (dma_drain),
      .clu_epoch        (clu_epoch),
      .evt              (evt),
      .irq_src          (irq_src),
      .irq              (irq)
  );

  // ==========================================================================
  // Front end
  // ==========================================================================
  ovf_ingest #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_ingest (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tlast      (s_axis_tlast),
      .cfg_epoch         (cfg_epoch),
      .cfg_beam_en       (cfg_beam_en),
      .cfg_spp           (cfg_spp),
      .cfg_time_epoch    (cfg_time_epoch),
      .ing_valid         (ing_valid),
      .ing_ready         (ing_ready),
      .ing_mark          (ing_mark),
      .ing_cfg           (ing_cfg),
      .ing_beam          (ing_beam),
      .ing_chan          (ing_chan),
      .ing_gap           (ing_gap),
      .ing_blank         (ing_blank),
      .ing_epoch         (ing_epoch),
      .ing_x             (ing_x),
      .ing_rt_valid      (ing_rt_valid),
      .ing_rt_ready      (ing_rt_ready),
      .ing_rt_time       (ing_rt_time),
      .ing_lost          (ing_lost),
      .ing_evt_spectra   (ing_evt_spectra),
      .ing_evt_round     (ing_evt_round),
      .ing_evt_gap_filled(ing_evt_gap_filled),
      .ing_evt_late      (ing_evt_late),
      .ing_evt_resync    (ing_evt_resync),
      .ing_evt_lost      (ing_evt_lost),
      .ing_evt_bad_packet(ing_evt_bad_packet),
      .ing_evt_disabled  (ing_evt_disabled),
      .ing_evt_stall     (ing_evt_stall)
  );

  ovf_fifo #(
      .WIDTH(TIME_W),
      .DEPTH(ROUND_QUEUE_DEPTH)
  ) u_round_time_queue (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (ing_rt_valid),
      .in_ready (ing_rt_ready),
      .in_data  (ing_rt_time),
      .out_valid(rtq_valid),
      .out_ready(rtq_ready),
      .out_data (rtq_time),
      .count    (rtq_count)
  );

  ovf_norm_stats #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_norm_stats (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .ing_valid       (ing_valid),
      .ing_ready       (ing_ready),
      .ing_mark        (ing_mark),
      .ing_cfg         (ing_cfg),
      .ing_beam        (ing_beam),
      .ing_chan        (ing_chan),
      .ing_gap         (ing_gap),
      .ing_blank       (ing_blank),
      .ing_epoch       (ing_epoch),
      .ing_x           (ing_x),
      .cfg_norm_ctrl   (cfg_norm_ctrl),
      .cfg_norm_var_min(cfg_norm_var_min),
      .nst_valid       (nst_valid),
      .nst_ready       (nst_ready),
      .nst_mark        (nst_mark),
      .nst_cfg         (nst_cfg),
      .nst_beam        (nst_beam),
      .nst_chan        (nst_chan),
      .nst_gap         (nst_gap),
      .nst_blank       (nst_blank),
      .nst_epoch       (nst_epoch),
      .nst_x           (nst_x),
      .nst_z           (nst_z)
  );

  ovf_rfi #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_rfi (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .nst_valid        (nst_valid),
      .nst_ready        (nst_ready),
      .nst_mark         (nst_mark),
      .nst_cfg          (nst_cfg),
      .nst_beam         (nst_beam),
      .nst_chan         (nst_chan),
      .nst_gap          (nst_gap),
      .nst_blank        (nst_blank),
      .nst_epoch        (nst_epoch),
      .nst_x            (nst_x),
      .nst_z            (nst_z),
      .cfg_rfi_ctrl     (cfg_rfi_ctrl),
      .cfg_rfi_spec     (cfg_rfi_spec),
      .cfg_rfi_sk       (cfg_rfi_sk),
      .cfg_mask_bank    (cfg_mask_bank),
      .win_wr_valid     (win_wr_valid),
      .win_wr_sel       (win_wr_sel),
      .win_wr_addr      (win_wr_addr),
      .win_wr_data      (win_wr_data),
      .win_wr_bank      (win_wr_bank),
      .rfi_valid        (rfi_valid),
      .rfi_ready        (rfi_ready),
      .rfi_mark         (rfi_mark),
      .rfi_cfg          (rfi_cfg),
      .rfi_beam         (rfi_beam),
      .rfi_chan         (rfi_chan),
      .rfi_gap          (rfi_gap),
      .rfi_blank        (rfi_blank),
      .rfi_epoch        (rfi_epoch),
      .rfi_z            (rfi_z),
      .rfi_masked       (rfi_masked),
      .rfi_evt_masked   (rfi_evt_masked),
      .rfi_evt_spec_clip(rfi_evt_spec_clip)
  );

  ovf_norm_requant #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_norm_requant (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .rfi_valid   (rfi_valid),
      .rfi_ready   (rfi_ready),
      .rfi_mark    (rfi_mark),
      .rfi_cfg     (rfi_cfg),
      .rfi_beam    (rfi_beam),
      .rfi_chan    (rfi_chan),
      .rfi_gap     (rfi_gap),
      .rfi_blank   (rfi_blank),
      .rfi_epoch   (rfi_epoch),
      .rfi_z       (rfi_z),
      .rfi_masked  (rfi_masked),
      .cfg_req_ctrl(cfg_req_ctrl),
      .nrq_valid   (nrq_valid),
      .nrq_ready   (nrq_ready),
      .nrq_mark    (nrq_mark),
      .nrq_cfg     (nrq_cfg),
      .nrq_beam    (nrq_beam),
      .nrq_chan    (nrq_chan),
      .nrq_gap     (nrq_gap),
      .nrq_blank   (nrq_blank),
      .nrq_epoch   (nrq_epoch),
      .nrq_q       (nrq_q)
  );

  ovf_decimator #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_decimator (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .test_en       (test_en),
      .nrq_valid     (nrq_valid),
      .nrq_ready     (nrq_ready),
      .nrq_mark      (nrq_mark),
      .nrq_cfg       (nrq_cfg),
      .nrq_beam      (nrq_beam),
      .nrq_chan      (nrq_chan),
      .nrq_gap       (nrq_gap),
      .nrq_blank     (nrq_blank),
      .nrq_epoch     (nrq_epoch),
      .nrq_q         (nrq_q),
      .rtq_valid     (rtq_valid),
      .rtq_ready     (rtq_ready),
      .rtq_time      (rtq_time),
      .cfg_res_en    (cfg_res_en),
      .dec_jb_valid  (dec_jb_valid),
      .dec_jb_slot   (dec_jb_slot),
      .dec_jb_beam   (dec_jb_beam),
      .dec_jb_word   (dec_jb_word),
      .dec_jb_data   (dec_jb_data),
      .dec_job_valid (dec_job_valid),
      .dec_job_ready (dec_job_ready),
      .dec_job_slot  (dec_job_slot),
      .dec_job_res   (dec_job_res),
      .dec_job_rnd   (dec_job_rnd),
      .dec_job_tag   (dec_job_tag),
      .dec_job_epoch (dec_job_epoch),
      .dec_job_beams (dec_job_beams),
      .dec_job_blank (dec_job_blank),
      .dec_job_gap   (dec_job_gap),
      .dec_job_cfg   (dec_job_cfg),
      .eng_slot_free (eng_slot_free),
      .clu_tag_retire(clu_tag_retire),
      .clu_time_tag  (clu_time_tag),
      .dec_time      (dec_time)
  );

  // ==========================================================================
  // Dedispersion
  // ==========================================================================
  ovf_dd_engine #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_dd_engine (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .test_en         (test_en),
      .dec_jb_valid    (dec_jb_valid),
      .dec_jb_slot     (dec_jb_slot),
      .dec_jb_beam     (dec_jb_beam),
      .dec_jb_word     (dec_jb_word),
      .dec_jb_data     (dec_jb_data),
      .dec_job_valid   (dec_job_valid),
      .dec_job_ready   (dec_job_ready),
      .dec_job_slot    (dec_job_slot),
      .dec_job_res     (dec_job_res),
      .dec_job_rnd     (dec_job_rnd),
      .dec_job_tag     (dec_job_tag),
      .dec_job_epoch   (dec_job_epoch),
      .dec_job_beams   (dec_job_beams),
      .dec_job_blank   (dec_job_blank),
      .dec_job_gap     (dec_job_gap),
      .dec_job_cfg     (dec_job_cfg),
      .eng_slot_free   (eng_slot_free),
      .cfg_plan_bank   (cfg_plan_bank),
      .cfg_beam_en     (cfg_beam_en),
      .win_wr_valid    (win_wr_valid),
      .win_wr_sel      (win_wr_sel),
      .win_wr_addr     (win_wr_addr),
      .win_wr_data     (win_wr_data),
      .win_wr_bank     (win_wr_bank),
      .eng_sm_rd_valid (eng_sm_rd_valid),
      .eng_sm_rd_beam  (eng_sm_rd_beam),
      .eng_sm_rd_addr  (eng_sm_rd_addr),
      .sm_rd_stall     (sm_rd_stall),
      .sm_rd_data_valid(sm_rd_data_valid),
      .sm_rd_data      (sm_rd_data),
      .eng_sm_wr_valid (eng_sm_wr_valid),
      .eng_sm_wr_beam  (eng_sm_wr_beam),
      .eng_sm_wr_addr  (eng_sm_wr_addr),
      .eng_sm_wr_data  (eng_sm_wr_data),
      .sm_wr_ready     (sm_wr_ready),
      .eng_sm_sleep    (eng_sm_sleep),
      .eng_tr_valid    (eng_tr_valid),
      .eng_tr_ready    (eng_tr_ready),
      .eng_tr_mark     (eng_tr_mark),
      .eng_tr_beam     (eng_tr_beam),
      .eng_tr_trial    (eng_tr_trial),
      .eng_tr_value    (eng_tr_value),
      .eng_tr_res      (eng_tr_res),
      .eng_tr_rnd      (eng_tr_rnd),
      .eng_tr_tag      (eng_tr_tag),
      .eng_tr_epoch    (eng_tr_epoch),
      .eng_tr_warm     (eng_tr_warm),
      .eng_tr_since_gap(eng_tr_since_gap),
      .eng_evt_job     (eng_evt_job),
      .eng_evt_plan_err(eng_evt_plan_err),
      .eng_lanes_issued(eng_lanes_issued)
  );

  ovf_state_mem #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_state_mem (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .eng_sm_rd_valid (eng_sm_rd_valid),
      .eng_sm_rd_beam  (eng_sm_rd_beam),
      .eng_sm_rd_addr  (eng_sm_rd_addr),
      .sm_rd_stall     (sm_rd_stall),
      .sm_rd_data_valid(sm_rd_data_valid),
      .sm_rd_data      (sm_rd_data),
      .eng_sm_wr_valid (eng_sm_wr_valid),
      .eng_sm_wr_beam  (eng_sm_wr_beam),
      .eng_sm_wr_addr  (eng_sm_wr_addr),
      .eng_sm_wr_data  (eng_sm_wr_data),
      .sm_wr_ready     (sm_wr_ready),
      .eng_sm_sleep    (eng_sm_sleep)
  );

  // ==========================================================================
  // Detection
  // ==========================================================================
  ovf_mf #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_mf (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .test_en         (test_en),
      .eng_tr_valid    (eng_tr_valid),
      .eng_tr_ready    (eng_tr_ready),
      .eng_tr_mark     (eng_tr_mark),
      .eng_tr_beam     (eng_tr_beam),
      .eng_tr_trial    (eng_tr_trial),
      .eng_tr_value    (eng_tr_value),
      .eng_tr_res      (eng_tr_res),
      .eng_tr_rnd      (eng_tr_rnd),
      .eng_tr_tag      (eng_tr_tag),
      .eng_tr_epoch    (eng_tr_epoch),
      .eng_tr_warm     (eng_tr_warm),
      .eng_tr_since_gap(eng_tr_since_gap),
      .cfg_plan_bank   (cfg_plan_bank),
      .cfg_beam_en     (cfg_beam_en),
      .cfg_mf_ctrl     (cfg_mf_ctrl),
      .cfg_mf_var_min  (cfg_mf_var_min),
      .cfg_thresh      (cfg_thresh),
      .win_wr_valid    (win_wr_valid),
      .win_wr_sel      (win_wr_sel),
      .win_wr_addr     (win_wr_addr),
      .win_wr_data     (win_wr_data),
      .win_wr_bank     (win_wr_bank),
      .mf_valid        (mf_valid),
      .mf_ready        (mf_ready),
      .mf_mark         (mf_mark),
      .mf_beam         (mf_beam),
      .mf_trial        (mf_trial),
      .mf_res          (mf_res),
      .mf_rnd          (mf_rnd),
      .mf_tag          (mf_tag),
      .mf_epoch        (mf_epoch),
      .mf_snr          (mf_snr),
      .mf_amp          (mf_amp),
      .mf_box          (mf_box),
      .mf_live         (mf_live),
      .mf_since_gap    (mf_since_gap)
  );

  ovf_peak #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_peak (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .mf_valid    (mf_valid),
      .mf_ready    (mf_ready),
      .mf_mark     (mf_mark),
      .mf_beam     (mf_beam),
      .mf_trial    (mf_trial),
      .mf_res      (mf_res),
      .mf_rnd      (mf_rnd),
      .mf_tag      (mf_tag),
      .mf_epoch    (mf_epoch),
      .mf_snr      (mf_snr),
      .mf_amp      (mf_amp),
      .mf_box      (mf_box),
      .mf_live     (mf_live),
      .mf_since_gap(mf_since_gap),
      .cfg_thresh  (cfg_thresh),
      .pk_valid    (pk_valid),
      .pk_ready    (pk_ready),
      .pk_mark     (pk_mark),
      .pk_beam     (pk_beam),
      .pk_res      (pk_res),
      .pk_trial    (pk_trial),
      .pk_box      (pk_box),
      .pk_snr      (pk_snr),
      .pk_amp      (pk_amp),
      .pk_rnd      (pk_rnd),
      .pk_tag      (pk_tag),
      .pk_epoch    (pk_epoch),
      .pk_gap      (pk_gap),
      .pk_run_lo   (pk_run_lo),
      .pk_run_hi   (pk_run_hi)
  );

  ovf_cluster #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_cluster (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .test_en         (test_en),
      .pk_valid        (pk_valid),
      .pk_ready        (pk_ready),
      .pk_mark         (pk_mark),
      .pk_beam         (pk_beam),
      .pk_res          (pk_res),
      .pk_trial        (pk_trial),
      .pk_box          (pk_box),
      .pk_snr          (pk_snr),
      .pk_amp          (pk_amp),
      .pk_rnd          (pk_rnd),
      .pk_tag          (pk_tag),
      .pk_epoch        (pk_epoch),
      .pk_gap          (pk_gap),
      .pk_run_lo       (pk_run_lo),
      .pk_run_hi       (pk_run_hi),
      .cfg_beam_en     (cfg_beam_en),
      .cfg_thresh      (cfg_thresh),
      .cfg_cluster_ctrl(cfg_cluster_ctrl),
      .clu_time_tag    (clu_time_tag),
      .dec_time        (dec_time),
      .clu_tag_retire  (clu_tag_retire),
      .clu_trg_valid   (clu_trg_valid),
      .clu_trg_beam    (clu_trg_beam),
      .clu_trg_res     (clu_trg_res),
      .clu_trg_trial   (clu_trg_trial),
      .clu_trg_width   (clu_trg_width),
      .clu_trg_snr     (clu_trg_snr),
      .clu_trg_time    (clu_trg_time),
      .clu_rec_valid   (clu_rec_valid),
      .clu_rec_data    (clu_rec_data),
      .clu_epoch       (clu_epoch),
      .clu_evt_point   (clu_evt_point),
      .clu_evt_closed  (clu_evt_closed),
      .clu_evt_early   (clu_evt_early)
  );

  // ==========================================================================
  // Trigger and DMA
  // ==========================================================================
  ovf_trigger #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_trigger (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .clu_trg_valid  (clu_trg_valid),
      .clu_trg_beam   (clu_trg_beam),
      .clu_trg_res    (clu_trg_res),
      .clu_trg_trial  (clu_trg_trial),
      .clu_trg_width  (clu_trg_width),
      .clu_trg_snr    (clu_trg_snr),
      .clu_trg_time   (clu_trg_time),
      .trig_valid     (trig_valid),
      .trig_beam      (trig_beam),
      .trig_res       (trig_res),
      .trig_trial     (trig_trial),
      .trig_width     (trig_width),
      .trig_snr       (trig_snr),
      .trig_time      (trig_time),
      .trg_evt_trigger(trg_evt_trigger)
  );

  ovf_dma #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_dma (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .clu_rec_valid    (clu_rec_valid),
      .clu_rec_data     (clu_rec_data),
      .reg_dma_ctrl     (reg_dma_ctrl),
      .reg_dma_base     (reg_dma_base),
      .reg_dma_rd_idx   (reg_dma_rd_idx),
      .reg_dma_err_clear(reg_dma_err_clear),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .dma_wr_idx       (dma_wr_idx),
      .dma_err          (dma_err),
      .dma_drain        (dma_drain),
      .dma_evt_record   (dma_evt_record),
      .dma_evt_drop     (dma_evt_drop),
      .dma_evt_axi_err  (dma_evt_axi_err)
  );

endmodule
