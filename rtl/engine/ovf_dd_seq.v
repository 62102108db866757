// ----------------------------------------------------------------------------
// ovf_dd_seq.v: job sequencer and plan fetch
// ----------------------------------------------------------------------------
module ovf_dd_seq #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    job_valid,
    job_pop,
    job_slot,
    job_res,
    job_rnd,
    job_tag,
    job_epoch,
    job_beams,
    job_blank,
    job_gap,
    cfg_plan_bank,
    cfg_beam_en,
    engine_idle,
    hdr_loaded,
    hdr_warmup,
    hdr_level_end,
    act_bank,
    act_en,
    level_flush,
    q_free,
    fetch_valid,
    fetch_group,
    grp_valid,
    grp_marker,
    grp_lo,
    grp_cnt,
    grp_first,
    grp_release,
    grp_beam,
    grp_res,
    grp_slot,
    grp_step,
    side_valid,
    side_ready,
    side_data,
    evt_job
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam integer WAYS = ENGINE_LANES;
  localparam integer WAY_W = $clog2(WAYS);
  localparam integer GROUP_W = PLAN_ADDR_W - WAY_W;
  localparam integer CNT_W = WAY_W + 1;
  localparam integer QFREE_W = 5;
  localparam integer WARMUP_W = 16;
  localparam integer SIDE_W = RES_W + RND_W + TAG_W + EPOCH_W + N_BEAM + N_BEAM * GAP_W;

  localparam [LEVEL_W-1:0] LEVEL_LAST = LEVELS[LEVEL_W-1:0];

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_LOAD = 3'd1;
  localparam [2:0] S_START = 3'd2;
  localparam [2:0] S_LEVEL = 3'd3;
  localparam [2:0] S_WALK = 3'd4;
  localparam [2:0] S_MARK = 3'd5;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire job_valid;
  output reg job_pop;
  input wire [SLOT_W-1:0] job_slot;
  input wire [RES_W-1:0] job_res;
  input wire [RND_W-1:0] job_rnd;
  input wire [TAG_W-1:0] job_tag;
  input wire [EPOCH_W-1:0] job_epoch;
  input wire [N_BEAM-1:0] job_beams;
  input wire [N_BEAM-1:0] job_blank;
  input wire [N_BEAM-1:0] job_gap;
  input wire cfg_plan_bank;
  input wire [N_BEAM-1:0] cfg_beam_en;
  input wire engine_idle;
  input wire hdr_loaded;
  input wire [WARMUP_W-1:0] hdr_warmup;
  input wire [LEVELS*PLAN_ADDR_W-1:0] hdr_level_end;
  output reg act_bank;
  output reg [N_BEAM-1:0] act_en;
  output reg level_flush;
  input wire [QFREE_W-1:0] q_free;
  output reg fetch_valid;
  output wire [GROUP_W-1:0] fetch_group;
  output reg grp_valid;
  output reg grp_marker;
  output reg [WAY_W-1:0] grp_lo;
  output reg [CNT_W-1:0] grp_cnt;
  output reg grp_first;
  output reg grp_release;
  output reg [BEAM_W-1:0] grp_beam;
  output reg [RES_W-1:0] grp_res;
  output reg [SLOT_W-1:0] grp_slot;
  output reg [STEP_W-1:0] grp_step;
  output reg side_valid;
  input wire side_ready;
  output wire [SIDE_W-1:0] side_data;
  output reg evt_job;

  // ==========================================================================
  // Signals
  // ==========================================================================
  reg     [              2:0] sq_state;
  reg     [      EPOCH_W-1:0] sq_epoch;
  reg     [       SLOT_W-1:0] sq_slot;
  reg     [        RES_W-1:0] sq_res;
  reg     [       N_BEAM-1:0] sq_run;
  reg                         sq_has_slot;
  reg                         sq_released;
  reg     [N_BEAM*STEP_W-1:0] sq_steps;
  reg     [      LEVEL_W-1:0] sq_level;
  reg     [       BEAM_W-1:0] sq_beam;
  reg     [  PLAN_ADDR_W-1:0] sq_ptr;
  reg     [  PLAN_ADDR_W-1:0] sq_start;
  reg     [  PLAN_ADDR_W-1:0] sq_end;
  reg                         sq_at_start;

  wire    [N_BEAM*STEP_W-1:0] ss_step;
  wire    [       N_BEAM-1:0] ss_warm;
  wire    [ N_BEAM*GAP_W-1:0] ss_since_gap;
  reg                         ss_blank_all;
  reg     [       N_BEAM-1:0] ss_blank_beams;
  reg                         ss_upd;
  wire    [       N_BEAM-1:0] sq_run_now;

  reg     [    PLAN_ADDR_W:0] lv_start;
  reg     [    PLAN_ADDR_W:0] lv_end;
  reg                         lv_first_ok;
  reg     [       BEAM_W-1:0] lv_first_beam;
  reg                         nb_ok;
  reg     [       BEAM_W-1:0] nb_beam;

  wire    [      GROUP_W-1:0] wk_group;
  wire    [        WAY_W-1:0] wk_lo;
  wire                        wk_last;
  wire    [        WAY_W-1:0] wk_hi;
  wire    [        CNT_W-1:0] wk_cnt;
  wire                        wk_room;
  wire    [      QFREE_W-1:0] wk_need;

  integer                     beam;
  integer                     level;

  // ==========================================================================
  // Stream counters
  // ==========================================================================
  assign sq_run_now = job_beams & act_en;

  ovf_dd_stream_state #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_stream_state (
      .clk          (clk),
      .rst_n        (rst_n),
      .blank_all    (ss_blank_all),
      .blank_beams  (ss_blank_beams),
      .upd_valid    (ss_upd),
      .upd_res      (job_res),
      .upd_beams    (sq_run_now),
      .upd_blank    (job_blank),
      .upd_gap      (job_gap),
      .warmup       (hdr_warmup),
      .cur_step     (ss_step),
      .cur_warm     (ss_warm),
      .cur_since_gap(ss_since_gap)
  );

  assign side_data = {ss_since_gap, ss_warm & sq_run_now, job_epoch, job_tag, job_rnd, job_res};

  // ==========================================================================
  // Level bounds and beam order
  // ==========================================================================
  always @* begin
    lv_start = {(PLAN_ADDR_W + 1) {1'b0}};
    lv_end   = {(PLAN_ADDR_W + 1) {1'b0}};
    for (level = 0; level < LEVELS; level = level + 1) begin
      if ({{(32 - LEVEL_W) {1'b0}}, sq_level} == level) begin
        lv_end = {1'b0, hdr_level_end[level*PLAN_ADDR_W+:PLAN_ADDR_W]};
      end
      if ({{(32 - LEVEL_W) {1'b0}}, sq_level} == level + 1) begin
        lv_start = {1'b0, hdr_level_end[level*PLAN_ADDR_W+:PLAN_ADDR_W]} + 1'b1;
      end
    end
  end

  always @* begin
    lv_first_ok   = 1'b0;
    lv_first_beam = {BEAM_W{1'b0}};
    for (beam = N_BEAM - 1; beam >= 0; beam = beam - 1) begin
      if (sq_run[beam]) begin
        lv_first_ok   = 1'b1;
        lv_first_beam = beam[BEAM_W-1:0];
      end
    end
    nb_ok   = 1'b0;
    nb_beam = {BEAM_W{1'b0}};
    for (beam = N_BEAM - 1; beam >= 0; beam = beam - 1) begin
      if (sq_run[beam] && (beam > sq_beam)) begin
        nb_ok   = 1'b1;
        nb_beam = beam[BEAM_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Group fetch
  // ==========================================================================
  assign wk_group = sq_ptr[PLAN_ADDR_W-1:WAY_W];
  assign wk_lo = sq_ptr[WAY_W-1:0];
  assign wk_last = (sq_end[PLAN_ADDR_W-1:WAY_W] == wk_group);
  assign wk_hi = wk_last ? sq_end[WAY_W-1:0] : {WAY_W{1'b1}};
  assign wk_cnt = {1'b0, wk_hi} - {1'b0, wk_lo} + 1'b1;
  assign wk_need     = WAYS[QFREE_W-1:0] + (grp_valid ? {{(QFREE_W - CNT_W) {1'b0}}, grp_cnt} :
      {QFREE_W{1'b0}});
  assign wk_room = (q_free >= wk_need);
  assign fetch_group = wk_group;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // A job of a new epoch waits until the engine has drained, so the plan
  // copy, the beam enables and the macro sleep change with nothing in flight.
  always @* begin
    job_pop        = 1'b0;
    ss_blank_all   = 1'b0;
    ss_blank_beams = {N_BEAM{1'b0}};
    ss_upd         = 1'b0;
    side_valid     = 1'b0;
    fetch_valid    = 1'b0;
    level_flush    = 1'b0;
    case (sq_state)
      S_LOAD: begin
        if (engine_idle && !grp_valid) begin
          ss_blank_all   = (cfg_plan_bank != act_bank);
          ss_blank_beams = cfg_beam_en & ~act_en;
          level_flush    = (cfg_plan_bank != act_bank);
        end
      end
      S_START: begin
        side_valid = 1'b1;
        if (side_ready) begin
          job_pop = 1'b1;
          ss_upd  = 1'b1;
        end
      end
      S_WALK: begin
        fetch_valid = wk_room;
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state    <= S_IDLE;
      sq_epoch    <= {EPOCH_W{1'b0}};
      act_bank    <= 1'b0;
      act_en      <= {N_BEAM{1'b0}};
      sq_slot     <= {SLOT_W{1'b0}};
      sq_res      <= {RES_W{1'b0}};
      sq_run      <= {N_BEAM{1'b0}};
      sq_has_slot <= 1'b0;
      sq_released <= 1'b0;
      sq_steps    <= {(N_BEAM * STEP_W) {1'b0}};
      sq_level    <= {LEVEL_W{1'b0}};
      sq_beam     <= {BEAM_W{1'b0}};
      sq_ptr      <= {PLAN_ADDR_W{1'b0}};
      sq_start    <= {PLAN_ADDR_W{1'b0}};
      sq_end      <= {PLAN_ADDR_W{1'b0}};
      sq_at_start <= 1'b0;
      evt_job     <= 1'b0;
    end else begin
      evt_job <= 1'b0;
      case (sq_state)
        S_IDLE: begin
          if (job_valid) begin
            sq_state <= (job_epoch != sq_epoch) ? S_LOAD : S_START;
          end
        end

        S_LOAD: begin
          if (engine_idle && !grp_valid) begin
            sq_epoch <= job_epoch;
            act_bank <= cfg_plan_bank;
            act_en   <= cfg_beam_en;
            sq_state <= S_START;
          end
        end

        S_START: begin
          if (side_ready) begin
            sq_slot     <= job_slot;
            sq_res      <= job_res;
            sq_run      <= sq_run_now;
            sq_has_slot <= (job_beams != {N_BEAM{1'b0}});
            sq_released <= 1'b0;
            sq_steps    <= ss_step;
            sq_level    <= {LEVEL_W{1'b0}};
            evt_job     <= (sq_run_now != {N_BEAM{1'b0}});
            if (hdr_loaded && (sq_run_now != {N_BEAM{1'b0}})) begin
              sq_state <= S_LEVEL;
            end else begin
              sq_state <= S_MARK;
            end
          end
        end

        S_LEVEL: begin
          if (sq_level == LEVEL_LAST) begin
            sq_state <= S_MARK;
          end else if (lv_end < lv_start) begin
            sq_level <= sq_level + 1'b1;
          end else begin
            sq_beam     <= lv_first_beam;
            sq_ptr      <= lv_start[PLAN_ADDR_W-1:0];
            sq_start    <= lv_start[PLAN_ADDR_W-1:0];
            sq_end      <= lv_end[PLAN_ADDR_W-1:0];
            sq_at_start <= 1'b1;
            sq_state    <= lv_first_ok ? S_WALK : S_MARK;
          end
        end

        S_WALK: begin
          if (wk_room) begin
            sq_at_start <= 1'b0;
            if (!wk_last) begin
              sq_ptr <= {wk_group + 1'b1, {WAY_W{1'b0}}};
            end else if (nb_ok) begin
              sq_beam     <= nb_beam;
              sq_ptr      <= sq_start;
              sq_at_start <= 1'b1;
            end else begin
              sq_level <= sq_level + 1'b1;
              sq_state <= S_LEVEL;
            end
            if ((sq_level == 0) && wk_last && !nb_ok) begin
              sq_released <= 1'b1;
            end
          end
        end

        S_MARK: begin
          if (wk_room) begin
            sq_state <= S_IDLE;
          end
        end

        default: begin
          sq_state <= S_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Group register
  // ==========================================================================
  // Aligned with the plan RAM data, one cycle after the fetch.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_valid   <= 1'b0;
      grp_marker  <= 1'b0;
      grp_lo      <= {WAY_W{1'b0}};
      grp_cnt     <= {CNT_W{1'b0}};
      grp_first   <= 1'b0;
      grp_release <= 1'b0;
      grp_beam    <= {BEAM_W{1'b0}};
      grp_res     <= {RES_W{1'b0}};
      grp_slot    <= {SLOT_W{1'b0}};
      grp_step    <= {STEP_W{1'b0}};
    end else begin
      grp_valid <= 1'b0;
      if ((sq_state == S_WALK) && wk_room) begin
        grp_valid   <= 1'b1;
        grp_marker  <= 1'b0;
        grp_lo      <= wk_lo;
        grp_cnt     <= wk_cnt;
        grp_first   <= sq_at_start && (sq_level != 0);
        grp_release <= (sq_level == 0) && wk_last && !nb_ok && sq_has_slot && !sq_released;
        grp_beam    <= sq_beam;
        grp_res     <= sq_res;
        grp_slot    <= sq_slot;
        grp_step    <= sq_steps[sq_beam*STEP_W+:STEP_W];
      end else if ((sq_state == S_MARK) && wk_room) begin
        grp_valid   <= 1'b1;
        grp_marker  <= 1'b1;
        grp_lo      <= {WAY_W{1'b0}};
        grp_cnt     <= 1;
        grp_first   <= 1'b0;
        grp_release <= sq_has_slot && !sq_released;
        grp_beam    <= {BEAM_W{1'b0}};
        grp_res     <= sq_res;
        grp_slot    <= sq_slot;
        grp_step    <= {STEP_W{1'b0}};
      end
    end
  end

endmodule
