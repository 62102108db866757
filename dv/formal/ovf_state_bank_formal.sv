// ----------------------------------------------------------------------------
// ovf_state_bank_formal.sv: one bank with proof properties
// ----------------------------------------------------------------------------
// The stall and ready flops of ovf_state_mem are rebuilt around the bank, so
// requests arrive as the top level admits them. The other banks can only add
// stall and ready-low cycles, which other_stall and other_block stand for.
// One word and one read of it are tracked as in ovf_state_mem_formal.
module ovf_state_bank_formal #(
    parameter integer N_BEAM       = 2,
    parameter integer STREAM_WORDS = 1,
    parameter integer LANES        = 2,
    parameter integer BANKS        = 2,
    parameter integer READ_DELAY   = 10,
    parameter integer WBUF_DEPTH   = 8
) (
    clk,
    rst_n,
    rd_valid,
    rd_beam,
    rd_row,
    wr_valid,
    wr_beam,
    wr_row,
    wr_data,
    sleep,
    pick,
    other_stall,
    other_block,
    track_beam,
    track_row,
    track_lane
);

  localparam integer N_CHAN = 2;
  localparam integer N_DM = 2;

  `include "ovf_params.vh"

  localparam integer HASH_W = $clog2(BANKS);
  localparam integer ROW_W = SM_ADDR_W - HASH_W;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer TICK_W = $clog2(READ_DELAY);
  localparam integer ROWS = (N_RES * STREAM_WORDS + BANKS - 1) / BANKS;
  localparam integer AGE_W = $clog2(READ_DELAY + 1);
  localparam integer SLEEP_W = $clog2(READ_DELAY + 1);
  localparam integer LATENCY = 1 + STATE_IN_STAGES + STATE_OUT_STAGES;
  localparam integer FLIGHT_W = $clog2(LATENCY + 1);
  localparam integer RQ_LIMIT = READ_DELAY - 1 - LATENCY;
  localparam integer RAM_AW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer REQ_W = 3 + RAM_AW + STATE_W;
  localparam integer IN_N = STATE_IN_STAGES;
  localparam integer OUT_N = STATE_OUT_STAGES;
  localparam integer RQ_AW = $clog2(RQ_LIMIT);
  localparam integer RQ_DEPTH = 1 << RQ_AW;
  localparam integer WB_AW = $clog2(WBUF_DEPTH);
  localparam integer RD_LEVEL = RQ_LIMIT - LANES + 1;
  localparam integer WR_LEVEL = WBUF_DEPTH - LANES;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] rd_valid;
  input wire [LANES*BEAM_W-1:0] rd_beam;
  input wire [LANES*ROW_W-1:0] rd_row;
  input wire [LANES-1:0] wr_valid;
  input wire [LANES*BEAM_W-1:0] wr_beam;
  input wire [LANES*ROW_W-1:0] wr_row;
  input wire [LANES*STATE_W-1:0] wr_data;
  input wire [N_BEAM-1:0] sleep;
  input wire pick;
  input wire other_stall;
  input wire other_block;
  input wire [BEAM_W-1:0] track_beam;
  input wire [ROW_W-1:0] track_row;
  input wire [LANE_W-1:0] track_lane;

  // ==========================================================================
  // Admission as in ovf_state_mem
  // ==========================================================================
  reg                       stall;
  reg                       ready;
  reg  [        TICK_W-1:0] tick;
  reg  [N_BEAM*SLEEP_W-1:0] sleep_age;
  reg  [        N_BEAM-1:0] ram_sleep;
  wire                      rd_risk;
  wire                      wr_risk;
  wire [         LANES-1:0] rd_acc = rd_valid & {LANES{!stall}};
  wire [         LANES-1:0] wr_acc = wr_valid & {LANES{ready}};
  wire                      ret_valid;
  wire [        LANE_W-1:0] ret_lane;
  wire [        TICK_W-1:0] ret_slot;
  wire [       STATE_W-1:0] ret_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= 1'b1;
      ready <= 1'b0;
      tick  <= {TICK_W{1'b0}};
    end else begin
      stall <= rd_risk || wr_risk || other_stall;
      ready <= !wr_risk && !other_block;
      tick  <= tick + {{(TICK_W - 1) {1'b0}}, 1'b1};
    end
  end

  // macro sleep delayed as in ovf_state_mem
  integer beam;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sleep_age <= {(N_BEAM * SLEEP_W) {1'b0}};
    end else begin
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        if (!sleep[beam]) begin
          sleep_age[beam*SLEEP_W+:SLEEP_W] <= {SLEEP_W{1'b0}};
        end else if (sleep_age[beam*SLEEP_W+:SLEEP_W] != READ_DELAY[SLEEP_W-1:0]) begin
          sleep_age[beam*SLEEP_W+:SLEEP_W] <= sleep_age[beam*SLEEP_W+:SLEEP_W] + 1'b1;
        end
      end
    end
  end

  always @* begin
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
      ram_sleep[beam] = sleep[beam] &&
          (sleep_age[beam*SLEEP_W+:SLEEP_W] == READ_DELAY[SLEEP_W-1:0]);
    end
  end

  ovf_state_bank #(
      .N_BEAM       (N_BEAM),
      .N_CHAN       (N_CHAN),
      .N_DM         (N_DM),
      .STREAM_WORDS (STREAM_WORDS),
      .SM_LANES     (LANES),
      .SM_BANKS     (BANKS),
      .SM_READ_DELAY(READ_DELAY),
      .SM_WBUF_DEPTH(WBUF_DEPTH)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .sm_rd_valid_s0  (rd_acc),
      .sm_rd_row_s0    (rd_row),
      .sm_rd_beam_s0   (rd_beam),
      .sm_rd_slot_s0   (tick),
      .sm_wr_valid_s0  (wr_acc),
      .sm_wr_row_s0    (wr_row),
      .sm_wr_beam_s0   (wr_beam),
      .sm_wr_data_s0   (wr_data),
      .sm_ram_sleep    (ram_sleep),
      .smb_ret_valid_sr(ret_valid),
      .smb_ret_lane_sr (ret_lane),
      .smb_ret_slot_sr (ret_slot),
      .smb_ret_data_sr (ret_data),
      .smb_rd_risk     (rd_risk),
      .smb_wr_risk     (wr_risk)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg                  init = 1'b1;
  reg     [BEAM_W-1:0] held_beam;
  reg     [ ROW_W-1:0] held_row;
  reg     [LANE_W-1:0] held_lane;
  integer              lane;

  always @(posedge clk) begin
    init      <= 1'b0;
    held_beam <= track_beam;
    held_row  <= track_row;
    held_lane <= track_lane;
  end

  // no request to a beam whose sleep is requested
  always @* begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (track_beam == held_beam);
      assume (track_row == held_row);
      assume (track_lane == held_lane);
    end
    assume (track_lane < LANES);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (rd_valid[lane]) begin
        assume (rd_row[lane*ROW_W+:ROW_W] < ROWS);
        assume (!sleep[rd_beam[lane*BEAM_W+:BEAM_W]]);
      end
      if (wr_valid[lane]) begin
        assume (wr_row[lane*ROW_W+:ROW_W] < ROWS);
        assume (!sleep[wr_beam[lane*BEAM_W+:BEAM_W]]);
      end
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  reg shadow_def;
  reg [STATE_W-1:0] shadow_data;
  reg track_busy;
  reg [AGE_W-1:0] track_age;
  reg track_def;
  reg [STATE_W-1:0] track_data;
  reg [TICK_W-1:0] track_slot;
  reg track_seen;
  reg track_queued;
  reg [FLIGHT_W-1:0] track_flight;
  reg [RQ_AW-1:0] track_index;
  reg [WB_AW:0] track_bound;
  wire track_issued_now;

  // reads accepted on each lane, bit lane * READ_DELAY + age
  reg [LANES*READ_DELAY-1:0] acc_hist;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_hist <= {(LANES * READ_DELAY) {1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        acc_hist[lane*READ_DELAY+:READ_DELAY] <= {
          acc_hist[lane*READ_DELAY+1+:(READ_DELAY-2)], rd_acc[lane], 1'b0
        };
      end
    end
  end

  wire track_hit = rd_acc[track_lane] && (rd_beam[track_lane*BEAM_W+:BEAM_W] == track_beam) &&
      (rd_row[track_lane*ROW_W+:ROW_W] == track_row);
  wire track_ret = ret_valid && (ret_lane == track_lane) && (ret_slot == track_slot);

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_def   <= 1'b0;
      track_busy   <= 1'b0;
      track_age    <= {AGE_W{1'b0}};
      track_seen   <= 1'b0;
      track_queued <= 1'b0;
      track_flight <= {FLIGHT_W{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (wr_acc[lane] && (wr_beam[lane*BEAM_W+:BEAM_W] == track_beam) &&
            (wr_row[lane*ROW_W+:ROW_W] == track_row)) begin
          shadow_def  <= 1'b1;
          shadow_data <= wr_data[lane*STATE_W+:STATE_W];
        end
      end
      if (sleep[track_beam]) begin
        shadow_def <= 1'b0;
      end

      if (!track_busy && pick && track_hit) begin
        track_busy   <= 1'b1;
        track_age    <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        track_def    <= shadow_def;
        track_data   <= shadow_data;
        track_slot   <= tick;
        track_seen   <= 1'b0;
        track_queued <= 1'b1;
        track_flight <= {FLIGHT_W{1'b0}};
        track_index  <= u_bank.rd_index_s0[track_lane];
        track_bound  <= u_bank.wb_tail;
      end else if (track_busy) begin
        track_age <= track_age + {{(AGE_W - 1) {1'b0}}, 1'b1};
        if (track_issued_now) begin
          track_queued <= 1'b0;
          track_flight <= {{(FLIGHT_W - 1) {1'b0}}, 1'b1};
        end else if (track_flight == LATENCY[FLIGHT_W-1:0]) begin
          track_flight <= {FLIGHT_W{1'b0}};
        end else if (track_flight != {FLIGHT_W{1'b0}}) begin
          track_flight <= track_flight + {{(FLIGHT_W - 1) {1'b0}}, 1'b1};
        end
        if (track_ret) begin
          track_seen <= 1'b1;
        end
        if (track_age == READ_DELAY[AGE_W-1:0] - 1'b1) begin
          track_busy   <= 1'b0;
          track_queued <= 1'b0;
          track_flight <= {FLIGHT_W{1'b0}};
        end
      end
    end
  end

  // ==========================================================================
  // Bank state seen by the proof
  // ==========================================================================
  wire [  RQ_AW:0] rq_count = u_bank.rq_count;
  wire [  WB_AW:0] wb_count = u_bank.wb_count;
  wire [  RQ_AW:0] rq_head = u_bank.rq_head;
  wire [  WB_AW:0] wb_head = u_bank.wb_head;
  wire [RQ_AW-1:0] track_offset = track_index - rq_head[RQ_AW-1:0];

  assign track_issued_now = track_queued && u_bank.rd_issue_s1 &&
      (rq_head[RQ_AW-1:0] == track_index);

  // RAM wrapper state of each beam: the word, the read register, the
  // request stages and the read data stages
  wire [      N_BEAM*STATE_W-1:0] peek_word;
  wire [      N_BEAM*STATE_W-1:0] peek_rdata;
  wire [   N_BEAM*IN_N*REQ_W-1:0] peek_req;
  wire [        N_BEAM*OUT_N-1:0] peek_out_valid;
  wire [N_BEAM*OUT_N*STATE_W-1:0] peek_out_data;

  genvar peek;
  genvar peek_stage;
  generate
    for (peek = 0; peek < N_BEAM; peek = peek + 1) begin : g_peek
      assign peek_word[peek*STATE_W+:STATE_W]  = u_bank.g_beam[peek].u_ram.g_array.mem[track_row];
      assign peek_rdata[peek*STATE_W+:STATE_W] = u_bank.g_beam[peek].u_ram.g_array.rdata_reg;
      for (peek_stage = 0; peek_stage < IN_N; peek_stage = peek_stage + 1) begin : g_in
        assign peek_req[(peek*IN_N+peek_stage)*REQ_W+:REQ_W] =
            u_bank.g_beam[peek].u_ram.g_array.g_in.stage_request[peek_stage];
      end
      for (peek_stage = 0; peek_stage < OUT_N; peek_stage = peek_stage + 1) begin : g_out
        assign peek_out_valid[peek*OUT_N+peek_stage] =
            u_bank.g_beam[peek].u_ram.g_array.g_out.stage_valid[peek_stage];
        assign peek_out_data[(peek*OUT_N+peek_stage)*STATE_W+:STATE_W] =
            u_bank.g_beam[peek].u_ram.g_array.g_out.stage_data[peek_stage];
      end
    end
    if (IN_N < 1 || OUT_N < 1) begin : g_stage_check
      $error("the bank proof expects request and read data stages");
    end
  endgenerate

  // Request stages of the tracked beam, youngest first
  reg     [   IN_N-1:0] stage_write;
  reg     [   IN_N-1:0] stage_read;
  reg     [STATE_W-1:0] stage_wdata [IN_N];
  reg     [  REQ_W-1:0] stage_req;
  integer               stage;

  always @* begin
    for (stage = 0; stage < IN_N; stage = stage + 1) begin
      stage_req = peek_req[(track_beam*IN_N+stage)*REQ_W+:REQ_W];
      stage_wdata[stage] = stage_req[STATE_W-1:0];
      stage_write[stage] = stage_req[STATE_W+RAM_AW+1] && !stage_req[STATE_W+RAM_AW+2] &&
          stage_req[STATE_W+RAM_AW] && (stage_req[STATE_W+:RAM_AW] == track_row);
      stage_read[stage] = stage_req[STATE_W+RAM_AW+1] && !stage_req[STATE_W+RAM_AW+2] &&
          !stage_req[STATE_W+RAM_AW] && (stage_req[STATE_W+:RAM_AW] == track_row);
    end
  end

  // Value of the tracked word once the request stages have drained, over
  // every buffered write, and over the writes older than the tracked read's
  // bound. value_flight is what the tracked read finds at the RAM while it
  // sits in a request stage, with only the older stages ahead of it.
  reg     [STATE_W-1:0] value_pipe;
  reg     [STATE_W-1:0] value_flight;
  reg     [STATE_W-1:0] value_all;
  reg     [STATE_W-1:0] value_old;
  reg     [  WB_AW-1:0] peek_index;
  wire    [    WB_AW:0] old_count = track_bound - wb_head;
  integer               offset;

  always @* begin
    value_pipe   = peek_word[track_beam*STATE_W+:STATE_W];
    value_flight = peek_word[track_beam*STATE_W+:STATE_W];
    for (stage = IN_N - 1; stage >= 0; stage = stage - 1) begin
      if (stage_write[stage]) begin
        value_pipe = stage_wdata[stage];
        if (stage >= track_flight) begin
          value_flight = stage_wdata[stage];
        end
      end
    end
    value_all = value_pipe;
    value_old = value_pipe;
    for (offset = 0; offset < WBUF_DEPTH; offset = offset + 1) begin
      peek_index = wb_head[WB_AW-1:0] + offset[WB_AW-1:0];
      if ((u_bank.wb_row[peek_index] == track_row) && (u_bank.wb_beam[peek_index] == track_beam)) begin
        if (offset[WB_AW:0] < wb_count) begin
          value_all = u_bank.wb_data[peek_index];
        end
        if (offset[WB_AW:0] < old_count) begin
          value_old = u_bank.wb_data[peek_index];
        end
      end
    end
  end

  // Reads in flight, by age. Queued reads keep acceptance order, so those
  // ahead of the tracked read are older and those behind it younger, and a
  // read of the tracked lane never shares its age. Issued reads travel the
  // return stages in issue order, older ones further on.
  reg              order_bad;
  reg [ RQ_AW-1:0] order_index;
  reg [TICK_W-1:0] order_age;
  reg [ AGE_W-1:0] order_age_ext;
  reg              order_ahead;
  reg              order_same_lane;
  reg [TICK_W-1:0] ret_age;
  reg [ AGE_W-1:0] ret_age_ext;
  reg              ret_same_lane;
  reg              ret_older;
  reg              ret_younger;

  always @* begin
    order_bad = 1'b0;
    for (offset = 0; offset < RQ_DEPTH; offset = offset + 1) begin
      order_index     = rq_head[RQ_AW-1:0] + offset[RQ_AW-1:0];
      order_age       = tick - u_bank.rq_slot[order_index];
      order_age_ext   = {{(AGE_W - TICK_W) {1'b0}}, order_age};
      order_ahead     = track_queued && (offset[RQ_AW-1:0] < track_offset);
      order_same_lane = (u_bank.rq_lane[order_index] == track_lane);
      if (offset[RQ_AW:0] < rq_count) begin
        if ((order_age == {TICK_W{1'b0}}) || (order_age_ext + offset[AGE_W-1:0] > RQ_LIMIT)) begin
          order_bad = 1'b1;
        end
        if (!acc_hist[u_bank.rq_lane[order_index]*READ_DELAY+order_age_ext]) begin
          order_bad = 1'b1;
        end
        if (track_busy && !(track_queued && (order_index == track_index))) begin
          if (order_ahead) begin
            if ((order_age_ext < track_age) ||
                (order_same_lane && (order_age_ext == track_age))) begin
              order_bad = 1'b1;
            end
          end else if ((order_age_ext > track_age) ||
                       (order_same_lane && (order_age_ext == track_age))) begin
            order_bad = 1'b1;
          end
        end
      end
    end
    for (stage = 0; stage < LATENCY; stage = stage + 1) begin
      ret_age       = tick - u_bank.ret_slot[stage];
      ret_age_ext   = {{(AGE_W - TICK_W) {1'b0}}, ret_age};
      ret_same_lane = (u_bank.ret_lane[stage] == track_lane);
      ret_older     = track_queued || ((track_flight != 0) && (track_flight < stage + 1));
      ret_younger   = track_seen || (track_flight > stage + 1);
      if (u_bank.ret_valid[stage]) begin
        if ((ret_age_ext < stage + 2) || (ret_age_ext > READ_DELAY - LATENCY + stage)) begin
          order_bad = 1'b1;
        end
        if (!acc_hist[u_bank.ret_lane[stage]*READ_DELAY+ret_age_ext]) begin
          order_bad = 1'b1;
        end
        if (track_busy && ret_older) begin
          if ((ret_age_ext < track_age) || (ret_same_lane && (ret_age_ext == track_age))) begin
            order_bad = 1'b1;
          end
        end
        if (track_busy && ret_younger) begin
          if ((ret_age_ext > track_age) || (ret_same_lane && (ret_age_ext == track_age))) begin
            order_bad = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Every return belongs to a read that this bank accepted on its lane,
  // LATENCY + 1 to READ_DELAY - 1 cycles before.
  wire [TICK_W-1:0] out_age = tick - ret_slot;

  always @(posedge clk) begin
    if (!init && !rst_n) begin
      assert (!ret_valid);
    end
    if (!init && rst_n && ret_valid) begin
      assert ((out_age >= LATENCY + 1) && (out_age <= READ_DELAY - 1));
      if (out_age <= READ_DELAY - 1) begin
        assert (acc_hist[ret_lane*READ_DELAY+out_age]);
      end
    end
  end

  // The data of a read accepted in cycle c must reach the return slots by
  // cycle c + READ_DELAY - 1, exactly once, holding the latest older write.
  always @(posedge clk) begin
    if (!init && rst_n && track_busy) begin
      if (track_ret) begin
        assert (!track_seen);
        if (track_def) begin
          assert (ret_data == track_data);
        end
      end
      if (track_age == READ_DELAY[AGE_W-1:0] - 1'b1) begin
        assert (track_seen || track_ret);
      end
    end
  end

  // Helper invariants. They hold in every reachable state and make the
  // properties above inductive.
  wire [FLIGHT_W-1:0] flight_stage = track_flight - 1'b1;

  always @(posedge clk) begin
    if (!init && rst_n) begin
      assert (rq_count <= RQ_LIMIT);
      assert (!order_bad);
      assert (wb_count <= WBUF_DEPTH);
      if (!stall) begin
        assert (rq_count <= RD_LEVEL);
      end
      if (ready) begin
        assert (wb_count - {{WB_AW{1'b0}}, u_bank.wr_drain_s1} <= WR_LEVEL);
      end
      if (shadow_def) begin
        assert (value_all == shadow_data);
        assert (sleep_age[track_beam*SLEEP_W+:SLEEP_W] == {SLEEP_W{1'b0}});
      end
      if (track_busy && !track_seen && sleep[track_beam]) begin
        assert (sleep_age[track_beam*SLEEP_W+:SLEEP_W] < track_age);
      end
      if (track_busy) begin
        assert ((track_age != {AGE_W{1'b0}}) && (track_age <= READ_DELAY - 1));
        assert (track_slot + track_age[TICK_W-1:0] == tick);
        assert (track_queued || (track_flight != 0) || track_seen);
        assert (track_flight <= LATENCY);
        assert (track_ret == (track_flight == LATENCY));
      end else begin
        assert (track_flight == 0);
      end
      if (track_busy && track_queued) begin
        assert ((track_flight == 0) && !track_seen);
        assert ({1'b0, track_offset} < rq_count);
        assert ({{(AGE_W - RQ_AW) {1'b0}}, track_offset} + track_age <= RQ_LIMIT);
        assert (u_bank.rq_row[track_index] == track_row);
        assert (u_bank.rq_beam[track_index] == track_beam);
        assert (u_bank.rq_lane[track_index] == track_lane);
        assert (u_bank.rq_slot[track_index] == track_slot);
        assert (u_bank.rq_bound[track_index] == track_bound);
        assert (old_count <= wb_count);
        if (track_def) begin
          assert (value_old == track_data);
        end
      end
      if (track_busy && (track_flight != 0)) begin
        assert (!track_seen);
        assert (track_age >= track_flight + 1);
        assert (u_bank.ret_valid[flight_stage]);
        assert (u_bank.ret_lane[flight_stage] == track_lane);
        assert (u_bank.ret_slot[flight_stage] == track_slot);
        assert (u_bank.ret_beam[flight_stage] == track_beam);
        if (track_def && u_bank.ret_fwd_hit[flight_stage]) begin
          assert (u_bank.ret_fwd_data[flight_stage] == track_data);
        end
        if (!u_bank.ret_fwd_hit[flight_stage]) begin
          // request stages, then the read register, then the read data stages
          if (track_flight <= IN_N) begin
            assert (stage_read[flight_stage]);
            if (track_def) begin
              assert (value_flight == track_data);
            end
          end else if (track_flight == IN_N + 1) begin
            if (track_def) begin
              assert (peek_rdata[track_beam*STATE_W+:STATE_W] == track_data);
            end
          end else if (track_def) begin
            assert (peek_out_data[(track_beam*OUT_N+track_flight-IN_N-2)*STATE_W+:STATE_W] ==
                    track_data);
          end
          if ((track_flight > IN_N) && (track_flight <= IN_N + OUT_N)) begin
            assert (peek_out_valid[track_beam*OUT_N+track_flight-IN_N-1]);
          end
        end
      end
    end
  end

endmodule
