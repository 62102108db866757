// ----------------------------------------------------------------------------
// ovf_dd_engine.v: plan-driven FDMT dedispersion engine
// ----------------------------------------------------------------------------
module ovf_dd_engine #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    test_en,
    dec_jb_valid,
    dec_jb_slot,
    dec_jb_beam,
    dec_jb_word,
    dec_jb_data,
    dec_job_valid,
    dec_job_ready,
    dec_job_slot,
    dec_job_res,
    dec_job_rnd,
    dec_job_tag,
    dec_job_epoch,
    dec_job_beams,
    dec_job_blank,
    dec_job_gap,
    dec_job_cfg,
    eng_slot_free,
    cfg_plan_bank,
    cfg_beam_en,
    win_wr_valid,
    win_wr_sel,
    win_wr_addr,
    win_wr_data,
    win_wr_bank,
    eng_sm_rd_valid,
    eng_sm_rd_beam,
    eng_sm_rd_addr,
    sm_rd_stall,
    sm_rd_data_valid,
    sm_rd_data,
    eng_sm_wr_valid,
    eng_sm_wr_beam,
    eng_sm_wr_addr,
    eng_sm_wr_data,
    sm_wr_ready,
    eng_sm_sleep,
    eng_tr_valid,
    eng_tr_ready,
    eng_tr_mark,
    eng_tr_beam,
    eng_tr_trial,
    eng_tr_value,
    eng_tr_res,
    eng_tr_rnd,
    eng_tr_tag,
    eng_tr_epoch,
    eng_tr_warm,
    eng_tr_since_gap,
    eng_evt_job,
    eng_evt_plan_err,
    eng_lanes_issued
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer LANES = ENGINE_LANES;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer LCNT_W = LANE_W + 1;
  localparam integer WORD_W = CHAN_W - 4;
  localparam integer WAYS = ENGINE_LANES;
  localparam integer GROUP_W = PLAN_ADDR_W - $clog2(WAYS);
  localparam integer OP_W = 62;
  localparam integer WARMUP_W = 16;
  localparam integer SIDE_W = RES_W + RND_W + TAG_W + EPOCH_W + N_BEAM + N_BEAM * GAP_W;
  localparam integer TE_W = 1 + BEAM_W + DM_W + STATE_W;
  localparam integer LF_DEPTH = 2 * N_BEAM * N_DM;
  localparam integer LF_CNT_W = $clog2(LF_DEPTH + 16 + 1) + 1;
  localparam integer ROW_SLOTS = 16;
  localparam integer RW_LANE_W = 1 + BEAM_W + SM_ADDR_W + STATE_W;
  localparam integer ROW_W = LANES * RW_LANE_W;
  localparam integer SB_DEC_W = $clog2(2 * LANES + 1);
  localparam integer ERR_W = 16;
  localparam integer ERR_IN_W = 4;

  // job descriptor fields
  localparam integer JD_SLOT = 0;
  localparam integer JD_RES = JD_SLOT + SLOT_W;
  localparam integer JD_RND = JD_RES + RES_W;
  localparam integer JD_TAG = JD_RND + RND_W;
  localparam integer JD_EPOCH = JD_TAG + TAG_W;
  localparam integer JD_BEAMS = JD_EPOCH + EPOCH_W;
  localparam integer JD_BLANK = JD_BEAMS + N_BEAM;
  localparam integer JD_GAP = JD_BLANK + N_BEAM;
  localparam integer JD_W = JD_GAP + N_BEAM;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire dec_jb_valid;
  input wire [SLOT_W-1:0] dec_jb_slot;
  input wire [BEAM_W-1:0] dec_jb_beam;
  input wire [WORD_W-1:0] dec_jb_word;
  input wire [63:0] dec_jb_data;
  input wire dec_job_valid;
  output wire dec_job_ready;
  input wire [SLOT_W-1:0] dec_job_slot;
  input wire [RES_W-1:0] dec_job_res;
  input wire [RND_W-1:0] dec_job_rnd;
  input wire [TAG_W-1:0] dec_job_tag;
  input wire [EPOCH_W-1:0] dec_job_epoch;
  input wire [N_BEAM-1:0] dec_job_beams;
  input wire [N_BEAM-1:0] dec_job_blank;
  input wire [N_BEAM-1:0] dec_job_gap;
  output wire eng_slot_free;
  input wire cfg_plan_bank;
  input wire win_wr_valid;
  input wire [2:0] win_wr_sel;
  input wire [15:0] win_wr_addr;
  input wire [31:0] win_wr_data;
  input wire win_wr_bank;
  output wire [LANES-1:0] eng_sm_rd_valid;
  output wire [LANES*BEAM_W-1:0] eng_sm_rd_beam;
  output wire [LANES*SM_ADDR_W-1:0] eng_sm_rd_addr;
  input wire sm_rd_stall;
  input wire [LANES*STATE_W-1:0] sm_rd_data;
  output wire [LANES-1:0] eng_sm_wr_valid;
  output wire [LANES*BEAM_W-1:0] eng_sm_wr_beam;
  output wire [LANES*SM_ADDR_W-1:0] eng_sm_wr_addr;
  output wire [LANES*STATE_W-1:0] eng_sm_wr_data;
  input wire [LANES-1:0] sm_wr_ready;
  output wire [N_BEAM-1:0] eng_sm_sleep;
  output wire eng_tr_valid;
  input wire eng_tr_ready;
  output wire eng_tr_mark;
  output wire [BEAM_W-1:0] eng_tr_beam;
  output wire [DM_W-1:0] eng_tr_trial;
  output wire [STATE_W-1:0] eng_tr_value;
  output wire [RES_W-1:0] eng_tr_res;
  output wire [RND_W-1:0] eng_tr_rnd;
  output wire [TAG_W-1:0] eng_tr_tag;
  output wire [EPOCH_W-1:0] eng_tr_epoch;
  output wire eng_tr_warm;
  output wire [GAP_W-1:0] eng_tr_since_gap;
  output wire eng_evt_job;
  output reg eng_evt_plan_err;
  output wire [2:0] eng_lanes_issued;

  // Scan enable, read-data valid, the configuration-marker flag and the
  // enables of absent beams are not needed: the engine has no clock gate,
  // tracks its own reads and loads configuration by epoch.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire test_en;
  input wire dec_job_cfg;
  input wire [31:0] cfg_beam_en;
  input wire [LANES-1:0] sm_rd_data_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Signals
  // ==========================================================================
  // job queue
  wire                              jq_valid;
  wire                              jq_in_ready;
  wire                              jq_pop;
  wire    [               JD_W-1:0] jq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [$clog2(JOB_SLOTS+1)-1:0] jq_count;
  wire    [$clog2(ROW_SLOTS+1)-1:0] rw_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // configuration and plan
  wire                              sq_act_bank;
  wire    [             N_BEAM-1:0] sq_act_en;
  wire                              sq_level_flush;
  wire                              pl_loaded;
  wire    [           WARMUP_W-1:0] pl_warmup;
  wire    [ LEVELS*PLAN_ADDR_W-1:0] pl_level_end;
  wire                              sq_fetch_valid;
  wire    [            GROUP_W-1:0] sq_fetch_group;
  wire    [  WAYS*PLAN_ENTRY_W-1:0] pl_fetch_data;

  // groups
  wire                              sq_grp_valid;
  wire                              sq_grp_marker;
  wire    [             LANE_W-1:0] sq_grp_lo;
  wire    [             LCNT_W-1:0] sq_grp_cnt;
  wire                              sq_grp_first;
  wire                              sq_grp_release;
  wire    [             BEAM_W-1:0] sq_grp_beam;
  wire    [              RES_W-1:0] sq_grp_res;
  wire    [             SLOT_W-1:0] sq_grp_slot;
  wire    [             STEP_W-1:0] sq_grp_step;
  wire                              sq_side_valid;
  wire                              to_side_ready;
  wire    [             SIDE_W-1:0] sq_side_data;

  // issue
  wire    [                    4:0] iq_q_free;
  wire                              iq_q_empty;
  wire    [      LANES*STATE_W-1:0] lf_head;
  wire    [                    4:0] lf_avail;
  wire    [           LF_CNT_W-1:0] lf_total;
  wire    [             LCNT_W-1:0] iq_lf_pop;
  wire                              to_credit_ret;
  wire    [                    1:0] wb_row_credit;
  reg     [    N_BEAM*SB_DEC_W-1:0] wb_sb_dec;
  wire                              iq_jb_valid;
  wire    [             SLOT_W-1:0] iq_jb_slot;
  wire    [             BEAM_W-1:0] iq_jb_beam;
  wire    [             WORD_W-1:0] iq_jb_word;
  wire    [                   63:0] jb_rd_data;
  wire    [              LANES-1:0] iq_s1_valid;
  wire    [              LANES-1:0] iq_s1_mark;
  wire    [         LANES*OP_W-1:0] iq_s1_plan;
  wire    [       LANES*BEAM_W-1:0] iq_s1_beam;
  wire    [        LANES*RES_W-1:0] iq_s1_res;
  wire    [       LANES*STEP_W-1:0] iq_s1_step;
  wire    [      LANES*STATE_W-1:0] iq_s1_cur;
  wire    [              LANES-1:0] iq_s1_err;

  // lanes
  wire    [              LANES-1:0] ln_wb_valid;
  wire    [              LANES-1:0] ln_wb_mark;
  wire    [            2*LANES-1:0] ln_wb_dst;
  wire    [       LANES*BEAM_W-1:0] ln_wb_beam;
  wire    [      LANES*STATE_W-1:0] ln_wb_value;
  wire    [    LANES*SM_ADDR_W-1:0] ln_wb_addr;
  wire    [              LANES-1:0] ln_wb_wr_ok;
  wire    [              LANES-1:0] ln_wb_writer;
  wire    [            2*LANES-1:0] ln_wb_err;
  wire    [              LANES-1:0] ln_busy;

  // write-back
  reg     [              LANES-1:0] wb_lf_push;
  reg     [              LANES-1:0] wb_tr_push;
  reg     [         LANES*TE_W-1:0] wb_tr_data;
  reg     [              ROW_W-1:0] wb_row;
  reg                               wb_row_any_op;
  reg                               wb_row_any_wr;
  wire    [             LCNT_W-1:0] lf_drop;
  // observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                              rw_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                              rf_out_valid;
  wire    [              ROW_W-1:0] rf_out;
  wire                              rf_pop;
  reg                               rw_out_valid;
  reg     [              ROW_W-1:0] rw_out;
  reg     [              LANES-1:0] rw_done;
  reg     [              LANES-1:0] rw_lane_valid;
  reg     [              LANES-1:0] rw_accept;
  reg                               rw_pop;
  reg     [           ERR_IN_W-1:0] wb_err_new;
  reg     [              ERR_W-1:0] ev_err_pend;
  wire                              en_idle;

  integer                           lane;
  integer                           beam;
  integer                           lane_2;
  integer                           lane_3;

  // ==========================================================================
  // Job queue
  // ==========================================================================
  ovf_fifo #(
      .WIDTH(JD_W),
      .DEPTH(JOB_SLOTS)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dec_job_valid),
      .in_ready(jq_in_ready),
      .in_data({
        dec_job_gap,
        dec_job_blank,
        dec_job_beams,
        dec_job_epoch,
        dec_job_tag,
        dec_job_rnd,
        dec_job_res,
        dec_job_slot
      }),
      .out_valid(jq_valid),
      .out_ready(jq_pop),
      .out_data(jq_data),
      .count(jq_count)
  );

  // Out-of-reset flag
  wire eng_live_q;

  ovf_live_flag u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (eng_live_q)
  );

  assign dec_job_ready = jq_in_ready & eng_live_q;

  // ==========================================================================
  // Job buffer and plan
  // ==========================================================================
  ovf_dd_jobbuf #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_jobbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .dec_jb_valid(dec_jb_valid & eng_live_q),
      .dec_jb_slot (dec_jb_slot),
      .dec_jb_beam (dec_jb_beam),
      .dec_jb_word (dec_jb_word),
      .dec_jb_data (dec_jb_data),
      .rd_valid    (iq_jb_valid),
      .rd_slot     (iq_jb_slot),
      .rd_beam     (iq_jb_beam),
      .rd_word     (iq_jb_word),
      .rd_data     (jb_rd_data)
  );

  ovf_dd_plan #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_plan (
      .clk          (clk),
      .rst_n        (rst_n),
      .win_wr_valid (win_wr_valid),
      .win_wr_sel   (win_wr_sel),
      .win_wr_addr  (win_wr_addr),
      .win_wr_data  (win_wr_data),
      .win_wr_bank  (win_wr_bank),
      .act_bank     (sq_act_bank),
      .fetch_valid  (sq_fetch_valid),
      .fetch_group  (sq_fetch_group),
      .fetch_data   (pl_fetch_data),
      .hdr_loaded   (pl_loaded),
      .hdr_warmup   (pl_warmup),
      .hdr_level_end(pl_level_end)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  ovf_dd_seq #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (jq_valid),
      .job_pop      (jq_pop),
      .job_slot     (jq_data[JD_SLOT+:SLOT_W]),
      .job_res      (jq_data[JD_RES+:RES_W]),
      .job_rnd      (jq_data[JD_RND+:RND_W]),
      .job_tag      (jq_data[JD_TAG+:TAG_W]),
      .job_epoch    (jq_data[JD_EPOCH+:EPOCH_W]),
      .job_beams    (jq_data[JD_BEAMS+:N_BEAM]),
      .job_blank    (jq_data[JD_BLANK+:N_BEAM]),
      .job_gap      (jq_data[JD_GAP+:N_BEAM]),
      .cfg_plan_bank(cfg_plan_bank),
      .cfg_beam_en  (cfg_beam_en[N_BEAM-1:0]),
      .engine_idle  (en_idle),
      .hdr_loaded   (pl_loaded),
      .hdr_warmup   (pl_warmup),
      .hdr_level_end(pl_level_end),
      .act_bank     (sq_act_bank),
      .act_en       (sq_act_en),
      .level_flush  (sq_level_flush),
      .q_free       (iq_q_free),
      .fetch_valid  (sq_fetch_valid),
      .fetch_group  (sq_fetch_group),
      .grp_valid    (sq_grp_valid),
      .grp_marker   (sq_grp_marker),
      .grp_lo       (sq_grp_lo),
      .grp_cnt      (sq_grp_cnt),
      .grp_first    (sq_grp_first),
      .grp_release  (sq_grp_release),
      .grp_beam     (sq_grp_beam),
      .grp_res      (sq_grp_res),
      .grp_slot     (sq_grp_slot),
      .grp_step     (sq_grp_step),
      .side_valid   (sq_side_valid),
      .side_ready   (to_side_ready),
      .side_data    (sq_side_data),
      .evt_job      (eng_evt_job)
  );

  assign eng_sm_sleep = ~sq_act_en;

  // ==========================================================================
  // Issue
  // ==========================================================================
  ovf_dd_issue #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .sm_rd_stall   (sm_rd_stall),
      .grp_valid     (sq_grp_valid),
      .grp_marker    (sq_grp_marker),
      .grp_lo        (sq_grp_lo),
      .grp_cnt       (sq_grp_cnt),
      .grp_first     (sq_grp_first),
      .grp_release   (sq_grp_release),
      .grp_beam      (sq_grp_beam),
      .grp_res       (sq_grp_res),
      .grp_slot      (sq_grp_slot),
      .grp_step      (sq_grp_step),
      .fetch_data    (pl_fetch_data),
      .q_free        (iq_q_free),
      .q_empty       (iq_q_empty),
      .lf_head       (lf_head),
      .lf_avail      (lf_avail),
      .lf_total      (lf_total),
      .lf_pop        (iq_lf_pop),
      .tr_credit_ret (to_credit_ret),
      .row_credit_ret(wb_row_credit),
      .sb_dec        (wb_sb_dec),
      .jb_rd_valid   (iq_jb_valid),
      .jb_rd_slot    (iq_jb_slot),
      .jb_rd_beam    (iq_jb_beam),
      .jb_rd_word    (iq_jb_word),
      .s1_valid      (iq_s1_valid),
      .s1_mark       (iq_s1_mark),
      .s1_plan       (iq_s1_plan),
      .s1_beam       (iq_s1_beam),
      .s1_res        (iq_s1_res),
      .s1_step       (iq_s1_step),
      .s1_cur        (iq_s1_cur),
      .s1_err        (iq_s1_err),
      .slot_free     (eng_slot_free),
      .lanes_issued  (eng_lanes_issued)
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================
  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_lane
      ovf_dd_lane #(
          .N_BEAM      (N_BEAM),
          .N_CHAN      (N_CHAN),
          .N_DM        (N_DM),
          .STREAM_WORDS(STREAM_WORDS)
      ) u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .adv      (~sm_rd_stall),
          .s1_valid (iq_s1_valid[lane_g]),
          .s1_mark  (iq_s1_mark[lane_g]),
          .s1_plan  (iq_s1_plan[lane_g*OP_W+:OP_W]),
          .s1_beam  (iq_s1_beam[lane_g*BEAM_W+:BEAM_W]),
          .s1_res   (iq_s1_res[lane_g*RES_W+:RES_W]),
          .s1_step  (iq_s1_step[lane_g*STEP_W+:STEP_W]),
          .s1_cur   (iq_s1_cur[lane_g*STATE_W+:STATE_W]),
          .s1_err   (iq_s1_err[lane_g]),
          .jb_data  (jb_rd_data),
          .rd_valid (eng_sm_rd_valid[lane_g]),
          .rd_beam  (eng_sm_rd_beam[lane_g*BEAM_W+:BEAM_W]),
          .rd_addr  (eng_sm_rd_addr[lane_g*SM_ADDR_W+:SM_ADDR_W]),
          .rd_data  (sm_rd_data[lane_g*STATE_W+:STATE_W]),
          .wb_valid (ln_wb_valid[lane_g]),
          .wb_mark  (ln_wb_mark[lane_g]),
          .wb_dst   (ln_wb_dst[lane_g*2+:2]),
          .wb_beam  (ln_wb_beam[lane_g*BEAM_W+:BEAM_W]),
          .wb_value (ln_wb_value[lane_g*STATE_W+:STATE_W]),
          .wb_addr  (ln_wb_addr[lane_g*SM_ADDR_W+:SM_ADDR_W]),
          .wb_wr_ok (ln_wb_wr_ok[lane_g]),
          .wb_writer(ln_wb_writer[lane_g]),
          .wb_err   (ln_wb_err[lane_g*2+:2]),
          .busy     (ln_busy[lane_g])
      );
    end
  endgenerate

  // ==========================================================================
  // Write-back
  // ==========================================================================
  always @* begin
    wb_lf_push    = {LANES{1'b0}};
    wb_tr_push    = {LANES{1'b0}};
    wb_tr_data    = {(LANES * TE_W) {1'b0}};
    wb_row        = {ROW_W{1'b0}};
    wb_row_any_op = 1'b0;
    wb_row_any_wr = 1'b0;
    wb_err_new    = {{(ERR_IN_W - LCNT_W) {1'b0}}, lf_drop};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (ln_wb_valid[lane]) begin
        wb_err_new = wb_err_new + {{(ERR_IN_W - 2) {1'b0}}, ln_wb_err[lane*2+:2]};
        if (ln_wb_mark[lane] || (ln_wb_dst[lane*2+:2] == PE_DST_TRIAL)) begin
          wb_tr_push[lane] = 1'b1;
        end else if (ln_wb_dst[lane*2+:2] == PE_DST_FIFO) begin
          wb_lf_push[lane] = 1'b1;
        end else if (ln_wb_dst[lane*2+:2] == PE_DST_RING) begin
          wb_row_any_op = 1'b1;
          if (ln_wb_wr_ok[lane]) begin
            wb_row_any_wr = 1'b1;
          end
        end
      end
      wb_tr_data[lane*TE_W+:TE_W] = {
        ln_wb_mark[lane],
        ln_wb_beam[lane*BEAM_W+:BEAM_W],
        ln_wb_addr[lane*SM_ADDR_W+:DM_W],
        ln_wb_value[lane*STATE_W+:STATE_W]
      };
      wb_row[lane*RW_LANE_W+:RW_LANE_W] = {
        ln_wb_valid[lane] && ln_wb_wr_ok[lane],
        ln_wb_beam[lane*BEAM_W+:BEAM_W],
        ln_wb_addr[lane*SM_ADDR_W+:SM_ADDR_W],
        ln_wb_value[lane*STATE_W+:STATE_W]
      };
    end
  end

  ovf_dd_bank_fifo #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .WIDTH       (STATE_W),
      .DEPTH       (LF_DEPTH)
  ) u_level_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (sq_level_flush),
      .push_valid(wb_lf_push),
      .push_data (ln_wb_value),
      .push_drop (lf_drop),
      .pop_count (iq_lf_pop),
      .head_data (lf_head),
      .avail     (lf_avail),
      .total     (lf_total)
  );

  ovf_dd_trial_out #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_trial_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (wb_tr_push),
      .push_data       (wb_tr_data),
      .side_valid      (sq_side_valid),
      .side_ready      (to_side_ready),
      .side_data       (sq_side_data),
      .credit_ret      (to_credit_ret),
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
      .eng_tr_since_gap(eng_tr_since_gap)
  );

  // ==========================================================================
  // Ring writes
  // ==========================================================================
  // Rows leave in order and a row's lanes wait for each other, so writes of
  // later operations are never accepted ahead of earlier ones.
  ovf_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(ROW_SLOTS)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_row_any_wr),
      .in_ready (rw_in_ready),
      .in_data  (wb_row),
      .out_valid(rf_out_valid),
      .out_ready(rf_pop),
      .out_data (rf_out),
      .count    (rw_count)
  );

  // The row at the head is held in flops, because the state memory hashes the
  // write address and predicts its bank occupancy from it in the same cycle.
  assign rf_pop = rf_out_valid && (!rw_out_valid || rw_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_out_valid <= 1'b0;
    end else if (!rw_out_valid || rw_pop) begin
      rw_out_valid <= rf_out_valid;
    end
  end

  always @(posedge clk) begin
    if (rf_pop) begin
      rw_out <= rf_out;
    end
  end

  always @* begin
    rw_pop = rw_out_valid;
    for (lane_2 = 0; lane_2 < LANES; lane_2 = lane_2 + 1) begin
      rw_lane_valid[lane_2] = rw_out_valid && rw_out[lane_2*RW_LANE_W+RW_LANE_W-1] && !rw_done[lane_2];
      rw_accept[lane_2] = rw_lane_valid[lane_2] && sm_wr_ready[lane_2];
      if (rw_lane_valid[lane_2] && !sm_wr_ready[lane_2]) begin
        rw_pop = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_done <= {LANES{1'b0}};
    end else if (rw_pop) begin
      rw_done <= {LANES{1'b0}};
    end else begin
      rw_done <= rw_done | rw_accept;
    end
  end

  genvar port_g;
  generate
    for (port_g = 0; port_g < LANES; port_g = port_g + 1) begin : g_port
      assign eng_sm_wr_valid[port_g] = rw_lane_valid[port_g];
      assign eng_sm_wr_beam[port_g*BEAM_W+:BEAM_W] =
          rw_out[port_g*RW_LANE_W+SM_ADDR_W+STATE_W+:BEAM_W];
      assign eng_sm_wr_addr[port_g*SM_ADDR_W+:SM_ADDR_W] =
          rw_out[port_g*RW_LANE_W+STATE_W+:SM_ADDR_W];
      assign eng_sm_wr_data[port_g*STATE_W+:STATE_W] = rw_out[port_g*RW_LANE_W+:STATE_W];
    end
  endgenerate

  assign wb_row_credit = {1'b0, rf_pop} + {1'b0, wb_row_any_op && !wb_row_any_wr};

  // ==========================================================================
  // Scoreboard release
  // ==========================================================================
  // A level FIFO push and a suppressed ring write complete at write-back, a
  // ring write when the state memory accepts it.
  always @* begin
    wb_sb_dec = {(N_BEAM * SB_DEC_W) {1'b0}};
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
      for (lane_3 = 0; lane_3 < LANES; lane_3 = lane_3 + 1) begin
        if (ln_wb_valid[lane_3] && ln_wb_writer[lane_3] && !ln_wb_wr_ok[lane_3] &&
            ({{(32 - BEAM_W) {1'b0}}, ln_wb_beam[lane_3*BEAM_W+:BEAM_W]} == beam)) begin
          wb_sb_dec[beam*SB_DEC_W+:SB_DEC_W] = wb_sb_dec[beam*SB_DEC_W+:SB_DEC_W] + 1'b1;
        end
        if (rw_accept[lane_3] &&
            ({{(32 - BEAM_W) {1'b0}}, eng_sm_wr_beam[lane_3*BEAM_W+:BEAM_W]} == beam)) begin
          wb_sb_dec[beam*SB_DEC_W+:SB_DEC_W] = wb_sb_dec[beam*SB_DEC_W+:SB_DEC_W] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Idle and events
  // ==========================================================================
  assign en_idle = !sq_grp_valid && iq_q_empty && !(|iq_s1_valid) && !(|ln_busy) && !rf_out_valid &&
      !rw_out_valid;

  // Several plan errors can occur in one cycle, and each leaves as its own
  // pulse, so the counter sees every one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_err_pend      <= {ERR_W{1'b0}};
      eng_evt_plan_err <= 1'b0;
    end else begin
      eng_evt_plan_err <= (ev_err_pend != {ERR_W{1'b0}});
      if ((ev_err_pend + {{(ERR_W - ERR_IN_W) {1'b0}}, wb_err_new}) >= {ERR_W{1'b1}}) begin
        ev_err_pend <= {ERR_W{1'b1}};
      end else if (ev_err_pend != {ERR_W{1'b0}}) begin
        ev_err_pend <= ev_err_pend + {{(ERR_W - ERR_IN_W) {1'b0}}, wb_err_new} - 1'b1;
      end else begin
        ev_err_pend <= {{(ERR_W - ERR_IN_W) {1'b0}}, wb_err_new};
      end
    end
  end

endmodule
