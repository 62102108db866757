// ----------------------------------------------------------------------------
// ovf_state_bank.v: one state-memory bank with its buffers
// ----------------------------------------------------------------------------
module ovf_state_bank #(
    parameter integer N_BEAM        = 4,
    parameter integer N_CHAN        = 1024,
    parameter integer N_DM          = 1024,
    parameter integer STREAM_WORDS  = 331776,
    parameter integer SM_LANES      = 0,
    parameter integer SM_BANKS      = 0,
    parameter integer SM_READ_DELAY = 0,
    parameter integer SM_WBUF_DEPTH = 0
) (
    clk,
    rst_n,
    sm_rd_valid_s0,
    sm_rd_row_s0,
    sm_rd_beam_s0,
    sm_rd_slot_s0,
    sm_wr_valid_s0,
    sm_wr_row_s0,
    sm_wr_beam_s0,
    sm_wr_data_s0,
    sm_ram_sleep,
    smb_ret_valid_sr,
    smb_ret_lane_sr,
    smb_ret_slot_sr,
    smb_ret_data_sr,
    smb_rd_risk,
    smb_wr_risk
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // A zero override takes the value of ovf_params.vh, formal runs use less
  localparam integer LANES = (SM_LANES > 0) ? SM_LANES : ENGINE_LANES;
  localparam integer BANKS = (SM_BANKS > 0) ? SM_BANKS : STATE_BANKS;
  localparam integer READ_DELAY = (SM_READ_DELAY > 0) ? SM_READ_DELAY : STATE_READ_DELAY;
  localparam integer WB_DEPTH = (SM_WBUF_DEPTH > 0) ? SM_WBUF_DEPTH : STATE_WBUF_DEPTH;
  localparam integer HASH_W = $clog2(BANKS);
  localparam integer ROW_W = SM_ADDR_W - HASH_W;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer TICK_W = $clog2(READ_DELAY);
  localparam integer BANK_ROWS = (N_RES * STREAM_WORDS + BANKS - 1) / BANKS;
  localparam integer RAM_LATENCY = 1 + STATE_IN_STAGES + STATE_OUT_STAGES;

  // A read enters the queue in its acceptance cycle c and must be issued by
  // c + READ_DELAY - 1 - RAM_LATENCY, so it can wait behind at most
  // RQ_LIMIT - 1 reads.
  localparam integer RQ_LIMIT = READ_DELAY - 1 - RAM_LATENCY;
  localparam integer RQ_AW = $clog2(RQ_LIMIT);
  localparam integer RQ_DEPTH = 1 << RQ_AW;
  localparam integer WB_AW = $clog2(WB_DEPTH);
  localparam integer PRED_W = $clog2(RQ_DEPTH + WB_DEPTH + 2 * LANES + 1) + 1;

  localparam integer RD_RISK_LEVEL = RQ_LIMIT - LANES + 1;
  localparam integer WR_RISK_LEVEL = WB_DEPTH - LANES;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] sm_rd_valid_s0;
  input wire [LANES*ROW_W-1:0] sm_rd_row_s0;
  input wire [LANES*BEAM_W-1:0] sm_rd_beam_s0;
  input wire [TICK_W-1:0] sm_rd_slot_s0;
  input wire [LANES-1:0] sm_wr_valid_s0;
  input wire [LANES*ROW_W-1:0] sm_wr_row_s0;
  input wire [LANES*BEAM_W-1:0] sm_wr_beam_s0;
  input wire [LANES*STATE_W-1:0] sm_wr_data_s0;
  input wire [N_BEAM-1:0] sm_ram_sleep;
  output wire smb_ret_valid_sr;
  output wire [LANE_W-1:0] smb_ret_lane_sr;
  output wire [TICK_W-1:0] smb_ret_slot_sr;
  output wire [STATE_W-1:0] smb_ret_data_sr;
  output wire smb_rd_risk;
  output wire smb_wr_risk;

  // ==========================================================================
  // Queues
  // ==========================================================================
  reg  [         ROW_W-1:0] rq_row         [   0:RQ_DEPTH-1];
  reg  [        BEAM_W-1:0] rq_beam        [   0:RQ_DEPTH-1];
  reg  [        LANE_W-1:0] rq_lane        [   0:RQ_DEPTH-1];
  reg  [        TICK_W-1:0] rq_slot        [   0:RQ_DEPTH-1];
  reg  [           WB_AW:0] rq_bound       [   0:RQ_DEPTH-1];
  reg  [           RQ_AW:0] rq_head;
  reg  [           RQ_AW:0] rq_tail;

  reg  [         ROW_W-1:0] wb_row         [   0:WB_DEPTH-1];
  reg  [        BEAM_W-1:0] wb_beam        [   0:WB_DEPTH-1];
  reg  [       STATE_W-1:0] wb_data        [   0:WB_DEPTH-1];
  reg  [           WB_AW:0] wb_head;
  reg  [           WB_AW:0] wb_tail;

  wire [           RQ_AW:0] rq_count;
  wire [           WB_AW:0] wb_count;
  reg  [        PRED_W-1:0] rd_new_s0;
  reg  [        PRED_W-1:0] wr_new_s0;
  reg  [         RQ_AW-1:0] rd_index_s0    [      0:LANES-1];
  reg  [         WB_AW-1:0] wr_index_s0    [      0:LANES-1];

  wire                      rd_issue_s1;
  wire                      wr_drain_s1;
  wire [         ROW_W-1:0] head_row_s1;
  wire [        BEAM_W-1:0] head_beam_s1;
  wire [           WB_AW:0] head_bound_s1;
  wire [         ROW_W-1:0] drain_row_s1;
  wire [        BEAM_W-1:0] drain_beam_s1;
  wire [       STATE_W-1:0] drain_data_s1;
  wire [           WB_AW:0] older_count_s1;
  reg                       fwd_hit_s1;
  reg  [       STATE_W-1:0] fwd_data_s1;
  reg  [      WB_DEPTH-1:0] fwd_match;
  reg  [      WB_DEPTH-1:0] fwd_by_age;
  reg  [         WB_AW-1:0] fwd_age;
  reg  [         WB_AW-1:0] fwd_index;
  reg  [   RAM_LATENCY-1:0] ret_valid;
  reg  [        LANE_W-1:0] ret_lane       [0:RAM_LATENCY-1];
  reg  [        TICK_W-1:0] ret_slot       [0:RAM_LATENCY-1];
  reg  [        BEAM_W-1:0] ret_beam       [0:RAM_LATENCY-1];
  reg  [   RAM_LATENCY-1:0] ret_fwd_hit;
  reg  [       STATE_W-1:0] ret_fwd_data   [0:RAM_LATENCY-1];
  wire [         ROW_W-1:0] ram_addr_s1;
  wire [N_BEAM*STATE_W-1:0] ram_rdata_sr;

  wire [        PRED_W-1:0] rd_now;
  wire [        PRED_W-1:0] rd_next;
  wire [        PRED_W-1:0] wr_now;
  wire [        PRED_W-1:0] wr_next;
  wire [        PRED_W-1:0] wr_kept;
  wire                      drain_next;

  assign rq_count = rq_tail - rq_head;
  assign wb_count = wb_tail - wb_head;

  // ==========================================================================
  // Arrival ranks in lane order
  // ==========================================================================
  always @* begin : b_rank
    integer lane;
    rd_new_s0 = {PRED_W{1'b0}};
    wr_new_s0 = {PRED_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rd_index_s0[lane] = rq_tail[RQ_AW-1:0] + rd_new_s0[RQ_AW-1:0];
      wr_index_s0[lane] = wb_tail[WB_AW-1:0] + wr_new_s0[WB_AW-1:0];
      rd_new_s0         = rd_new_s0 + {{(PRED_W - 1) {1'b0}}, sm_rd_valid_s0[lane]};
      wr_new_s0         = wr_new_s0 + {{(PRED_W - 1) {1'b0}}, sm_wr_valid_s0[lane]};
    end
  end

  // ==========================================================================
  // Enqueue
  // ==========================================================================
  // A read records the write-buffer tail before this cycle's writes, which
  // were accepted in the read's own cycle and must stay invisible to it.
  always @(posedge clk) begin : b_enqueue
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (sm_rd_valid_s0[lane]) begin
        rq_row[rd_index_s0[lane]]   <= sm_rd_row_s0[lane*ROW_W+:ROW_W];
        rq_beam[rd_index_s0[lane]]  <= sm_rd_beam_s0[lane*BEAM_W+:BEAM_W];
        rq_lane[rd_index_s0[lane]]  <= lane[LANE_W-1:0];
        rq_slot[rd_index_s0[lane]]  <= sm_rd_slot_s0;
        rq_bound[rd_index_s0[lane]] <= wb_tail;
      end
      if (sm_wr_valid_s0[lane]) begin
        wb_row[wr_index_s0[lane]]  <= sm_wr_row_s0[lane*ROW_W+:ROW_W];
        wb_beam[wr_index_s0[lane]] <= sm_wr_beam_s0[lane*BEAM_W+:BEAM_W];
        wb_data[wr_index_s0[lane]] <= sm_wr_data_s0[lane*STATE_W+:STATE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_head <= {(RQ_AW + 1) {1'b0}};
      rq_tail <= {(RQ_AW + 1) {1'b0}};
      wb_head <= {(WB_AW + 1) {1'b0}};
      wb_tail <= {(WB_AW + 1) {1'b0}};
    end else begin
      rq_head <= rq_head + {{RQ_AW{1'b0}}, rd_issue_s1};
      rq_tail <= rq_tail + rd_new_s0[RQ_AW:0];
      wb_head <= wb_head + {{WB_AW{1'b0}}, wr_drain_s1};
      wb_tail <= wb_tail + wr_new_s0[WB_AW:0];
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  // Reads take every cycle they need. A write drains only on a cycle with no
  // queued read, so no write can pass a read that is waiting for the RAM.
  assign rd_issue_s1    = (rq_count != {(RQ_AW + 1) {1'b0}});
  assign wr_drain_s1    = !rd_issue_s1 && (wb_count != {(WB_AW + 1) {1'b0}});

  assign head_row_s1    = rq_row[rq_head[RQ_AW-1:0]];
  assign head_beam_s1   = rq_beam[rq_head[RQ_AW-1:0]];
  assign head_bound_s1  = rq_bound[rq_head[RQ_AW-1:0]];
  assign drain_row_s1   = wb_row[wb_head[WB_AW-1:0]];
  assign drain_beam_s1  = wb_beam[wb_head[WB_AW-1:0]];
  assign drain_data_s1  = wb_data[wb_head[WB_AW-1:0]];
  assign ram_addr_s1    = rd_issue_s1 ? head_row_s1 : drain_row_s1;

  assign older_count_s1 = head_bound_s1 - wb_head;

  // Every entry is compared in place, and the youngest older match is found
  // on the match vector in age order. Rotating each entry's index by the
  // offset instead would put a full data mux behind every compare.
  always @* begin : b_forward
    integer entry;
    integer age;
    for (entry = 0; entry < WB_DEPTH; entry = entry + 1) begin
      fwd_match[entry] = ({1'b0, entry[WB_AW-1:0] - wb_head[WB_AW-1:0]} < older_count_s1) &&
          (wb_row[entry] == head_row_s1) && (wb_beam[entry] == head_beam_s1);
    end

    for (age = 0; age < WB_DEPTH; age = age + 1) begin
      fwd_by_age[age] = fwd_match[wb_head[WB_AW-1:0]+age[WB_AW-1:0]];
    end

    fwd_age = {WB_AW{1'b0}};
    for (age = 0; age < WB_DEPTH; age = age + 1) begin
      if (fwd_by_age[age]) begin
        fwd_age = age[WB_AW-1:0];
      end
    end

    fwd_hit_s1  = |fwd_match;
    fwd_index   = wb_head[WB_AW-1:0] + fwd_age;
    fwd_data_s1 = wb_data[fwd_index];
  end

  // ==========================================================================
  // Macros, one per beam
  // ==========================================================================
  genvar beam;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_beam
      localparam [BEAM_W-1:0] BEAM_ID = beam;
      wire ram_ce_s1;

      // An access to a sleeping macro is dropped. A buffered write of a beam
      // put to sleep is discarded this way, which matches the lost contents.
      assign ram_ce_s1 = !sm_ram_sleep[beam] &&
          ((rd_issue_s1 && (head_beam_s1 == BEAM_ID)) ||
           (wr_drain_s1 && (drain_beam_s1 == BEAM_ID)));

      ovf_sram_sp #(
          .WIDTH     (STATE_W),
          .DEPTH     (BANK_ROWS),
          .IN_STAGES (STATE_IN_STAGES),
          .OUT_STAGES(STATE_OUT_STAGES)
      ) u_ram (
          .clk  (clk),
          .sleep(sm_ram_sleep[beam]),
          .ce   (ram_ce_s1),
          .we   (wr_drain_s1),
          .addr (ram_addr_s1),
          .wdata(drain_data_s1),
          .rdata(ram_rdata_sr[beam*STATE_W+:STATE_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Return
  // ==========================================================================
  // The tags of an issued read travel beside the RAM pipeline, so that they
  // meet its data RAM_LATENCY cycles after issue.
  always @(posedge clk or negedge rst_n) begin : b_ret_valid
    integer stage;
    if (!rst_n) begin
      ret_valid <= {RAM_LATENCY{1'b0}};
    end else begin
      ret_valid[0] <= rd_issue_s1;
      for (stage = 1; stage < RAM_LATENCY; stage = stage + 1) begin
        ret_valid[stage] <= ret_valid[stage-1];
      end
    end
  end

  always @(posedge clk) begin : b_ret_tags
    integer stage;
    if (rd_issue_s1) begin
      ret_lane[0]     <= rq_lane[rq_head[RQ_AW-1:0]];
      ret_slot[0]     <= rq_slot[rq_head[RQ_AW-1:0]];
      ret_beam[0]     <= head_beam_s1;
      ret_fwd_hit[0]  <= fwd_hit_s1;
      ret_fwd_data[0] <= fwd_data_s1;
    end
    for (stage = 1; stage < RAM_LATENCY; stage = stage + 1) begin
      if (ret_valid[stage-1]) begin
        ret_lane[stage]     <= ret_lane[stage-1];
        ret_slot[stage]     <= ret_slot[stage-1];
        ret_beam[stage]     <= ret_beam[stage-1];
        ret_fwd_hit[stage]  <= ret_fwd_hit[stage-1];
        ret_fwd_data[stage] <= ret_fwd_data[stage-1];
      end
    end
  end

  assign smb_ret_valid_sr = ret_valid[RAM_LATENCY-1];
  assign smb_ret_lane_sr = ret_lane[RAM_LATENCY-1];
  assign smb_ret_slot_sr = ret_slot[RAM_LATENCY-1];
  assign smb_ret_data_sr  = ret_fwd_hit[RAM_LATENCY-1] ? ret_fwd_data[RAM_LATENCY-1] :
      ram_rdata_sr[ret_beam[RAM_LATENCY-1]*STATE_W+:STATE_W];

  // ==========================================================================
  // Occupancy in the next cycle
  // ==========================================================================
  // rd_next and wr_next count the entries of the next cycle. The risk flags
  // ask whether a full set of LANES requests in that cycle could still be
  // absorbed, so that the stall and ready flops can be registered.
  assign rd_now = {{(PRED_W - RQ_AW - 1) {1'b0}}, rq_count};
  assign rd_next = rd_now - {{(PRED_W - 1) {1'b0}}, rd_issue_s1} + rd_new_s0;

  assign wr_now = {{(PRED_W - WB_AW - 1) {1'b0}}, wb_count};
  assign wr_next = wr_now - {{(PRED_W - 1) {1'b0}}, wr_drain_s1} + wr_new_s0;
  assign drain_next = (rd_next == {PRED_W{1'b0}}) && (wr_next != {PRED_W{1'b0}});
  assign wr_kept = wr_next - {{(PRED_W - 1) {1'b0}}, drain_next};

  assign smb_rd_risk = (rd_next > RD_RISK_LEVEL[PRED_W-1:0]);
  assign smb_wr_risk = (wr_kept > WR_RISK_LEVEL[PRED_W-1:0]);

endmodule
