// ----------------------------------------------------------------------------
// ovf_ingest_emit.v: round emission, flags and timestamps
// ----------------------------------------------------------------------------
module ovf_ingest_emit #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    cfg_epoch,
    cfg_beam_en,
    cfg_spp,
    cfg_time_epoch,
    rq_valid,
    rq_ready,
    rq_seq,
    rq_rounds,
    rq_has_buf,
    rq_buf,
    rq_data,
    rq_resync,
    rq_epoch,
    rs_rd_req,
    rs_rd_addr,
    rs_rd_grant,
    rs_rd_data,
    buf_release,
    buf_release_id,
    act_beam_en,
    ing_valid,
    ing_ready,
    ing_mark,
    ing_cfg,
    ing_beam,
    ing_chan,
    ing_gap,
    ing_blank,
    ing_epoch,
    ing_x,
    ing_rt_valid,
    ing_rt_ready,
    ing_rt_time,
    ing_lost,
    em_out_held,
    evt_round,
    evt_gap_filled,
    evt_lost
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Local sizes and encodings
  // ==========================================================================
  localparam integer BEATS = N_CHAN / 8;
  localparam integer BEAT_W = CHAN_W - 3;
  localparam integer RS_ADDR_W = 1 + BEAM_W + BEAT_W;
  localparam integer ROUNDS_W = $clog2(GAP_FILL_MAX + 1);
  localparam integer EMPTY_W = $clog2(GAP_FILL_MAX + 1);
  localparam integer WQ_DEPTH = 2;
  localparam integer WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer HALF_W = TIME_W / 2;

  localparam [EMPTY_W-1:0] EMPTY_MAX = GAP_FILL_MAX[EMPTY_W-1:0];
  localparam [CHAN_W-1:0] CHAN_LAST = N_CHAN[CHAN_W-1:0] - 1'b1;
  localparam [BEAT_W:0] BEATS_ALL = BEATS[BEAT_W:0];
  localparam [WQ_COUNT_W:0] WQ_FULL = WQ_DEPTH[WQ_COUNT_W:0];

  // emitter states
  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_MUL = 3'd1;
  localparam [2:0] E_BEAM = 3'd2;
  localparam [2:0] E_SPEC = 3'd3;
  localparam [2:0] E_MARK = 3'd4;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input [EPOCH_W-1:0] cfg_epoch;
  input [31:0] cfg_beam_en;
  input [31:0] cfg_spp;
  input [TIME_W-1:0] cfg_time_epoch;
  input rq_valid;
  output rq_ready;
  input [SEQ_W-1:0] rq_seq;
  input [ROUNDS_W-1:0] rq_rounds;
  input rq_has_buf;
  input rq_buf;
  input [N_BEAM-1:0] rq_data;
  input rq_resync;
  input [EPOCH_W-1:0] rq_epoch;
  output rs_rd_req;
  output [RS_ADDR_W-1:0] rs_rd_addr;
  input rs_rd_grant;
  input [63:0] rs_rd_data;
  output reg buf_release;
  output reg buf_release_id;
  output reg [N_BEAM-1:0] act_beam_en;
  output reg ing_valid;
  input ing_ready;
  output reg ing_mark;
  output reg ing_cfg;
  output reg [BEAM_W-1:0] ing_beam;
  output reg [CHAN_W-1:0] ing_chan;
  output reg ing_gap;
  output reg ing_blank;
  output reg [EPOCH_W-1:0] ing_epoch;
  output reg [SAMPLE_W-1:0] ing_x;
  output ing_rt_valid;
  input ing_rt_ready;
  output reg [TIME_W-1:0] ing_rt_time;
  output reg [N_BEAM-1:0] ing_lost;
  output em_out_held;
  output reg evt_round;
  output reg evt_gap_filled;
  output reg evt_lost;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [2:0] em_state;
  reg [EPOCH_W-1:0] act_epoch;
  reg [31:0] act_spp;
  reg [TIME_W-1:0] act_time_epoch;

  // current queue entry
  reg [ROUNDS_W-1:0] em_left;
  reg [SEQ_W-1:0] em_seq;
  reg em_first;
  reg em_has_buf;
  reg em_buf;
  reg [N_BEAM-1:0] em_data;
  reg em_resync;
  reg [EPOCH_W-1:0] em_epoch;

  // current round and spectrum
  reg [TIME_W-1:0] em_time;
  reg [N_BEAM-1:0] em_todo;
  reg [BEAM_W-1:0] em_beam;
  reg [CHAN_W-1:0] em_chan;
  reg em_gap;
  reg em_blank;

  // incremental time
  reg [SEQ_W-1:0] nx_seq;
  reg [TIME_W-1:0] nx_time;
  reg nx_ok;

  // shift-add multiplier
  reg [TIME_W-1:0] mul_a;
  reg [31:0] mul_b;
  reg mul_carry;

  // beam flags
  reg [N_BEAM-1:0] blank_pending;
  reg [N_BEAM*EMPTY_W-1:0] empty_count;

  // word prefetch
  reg [BEAT_W:0] rd_left;
  reg [BEAT_W-1:0] rd_word;
  reg [BEAM_W-1:0] rd_beam;
  reg rd_buf;
  reg rd_inflight;

  // ==========================================================================
  // Word queue
  // ==========================================================================
  // Prefetch credits keep the queue from overflowing; in_ready is checked by
  // the bound assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wq_valid;
  wire [63:0] wq_word;
  wire [WQ_COUNT_W-1:0] wq_count;
  wire wq_pop;

  ovf_fifo #(
      .WIDTH(64),
      .DEPTH(WQ_DEPTH)
  ) u_word_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_inflight),
      .in_ready (wq_in_ready),
      .in_data  (rs_rd_data),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_word),
      .count    (wq_count)
  );

  wire [WQ_COUNT_W:0] wq_used = {1'b0, wq_count} + {{WQ_COUNT_W{1'b0}}, rd_inflight};

  assign rs_rd_req  = (rd_left != {(BEAT_W + 1) {1'b0}}) & (wq_used < WQ_FULL);
  assign rs_rd_addr = {rd_buf, rd_beam, rd_word};

  // ==========================================================================
  // Decisions
  // ==========================================================================
  wire out_load = ~ing_valid | ing_ready;
  wire round_mark_held = ing_valid & ing_mark & ~ing_cfg;
  wire mark_ok = ing_rt_ready & ~round_mark_held;

  // Rounds closed before a commit keep the old epoch, so the configuration
  // marker waits behind an entry whose tag is still the active epoch.
  wire cfg_change = cfg_epoch != act_epoch;
  wire entry_here = em_left != {ROUNDS_W{1'b0}};
  wire cfg_go = cfg_change & (entry_here ? (em_epoch != act_epoch) : ~rq_valid);

  assign rq_ready = (em_state == E_IDLE) & ~entry_here;

  wire time_hit = nx_ok & (em_seq == nx_seq);

  // The round after SEQ 2^48 - 1 is SEQ 0, whose time is not this one's plus
  // SPP, so it takes the multiplier.
  wire seq_wraps = &em_seq;

  // A held output is the only way a full job queue reaches the ingest.
  assign em_out_held = (ing_valid & ~ing_ready) | ((em_state == E_MARK) & ~ing_rt_ready);

  // lowest beam still to emit
  reg [BEAM_W-1:0] next_beam;
  integer nb;
  always @(*) begin
    next_beam = {BEAM_W{1'b0}};
    for (nb = N_BEAM - 1; nb >= 0; nb = nb - 1) if (em_todo[nb]) next_beam = nb[BEAM_W-1:0];
  end

  wire [N_BEAM-1:0] next_onehot = {{(N_BEAM - 1) {1'b0}}, 1'b1} << next_beam;
  wire next_has = em_first & em_has_buf & em_data[next_beam];
  wire [EMPTY_W-1:0] next_empty = empty_count[next_beam*EMPTY_W+:EMPTY_W];
  wire [EMPTY_W-1:0] next_empty_inc = (next_empty == EMPTY_MAX) ? EMPTY_MAX : next_empty + 1'b1;
  wire next_lost = ~next_has & (ing_lost[next_beam] | (next_empty_inc == EMPTY_MAX));

  wire sample_ok = em_gap | wq_valid;
  wire sample_take = (em_state == E_SPEC) & out_load & sample_ok;
  assign wq_pop = sample_take & ~em_gap & (em_chan[2:0] == 3'd7);

  wire [SAMPLE_W-1:0] word_byte = wq_word[em_chan[2:0]*SAMPLE_W+:SAMPLE_W];

  assign ing_rt_valid = ing_valid & ing_ready & ing_mark & ~ing_cfg;

  // ==========================================================================
  // Time arithmetic in 32-bit halves
  // ==========================================================================
  // The accumulator adds the low half and carries into the high half one
  // cycle later, so no 64-bit carry chain lies in one stage. The last step
  // has a zero addend and folds the pending carry.
  wire [TIME_W-1:0] mul_addend = mul_b[0] ? mul_a : {TIME_W{1'b0}};
  wire [HALF_W:0] mul_sum_lo = {1'b0, em_time[HALF_W-1:0]} + {1'b0, mul_addend[HALF_W-1:0]};
  // The carry enters as the low bit of both operands, so that the high half
  // is one adder with a carry input rather than an adder and an increment.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALF_W:0] mul_sum_hi_wide = {em_time[TIME_W-1:HALF_W], mul_carry} +
      {mul_addend[TIME_W-1:HALF_W], mul_carry};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HALF_W-1:0] mul_sum_hi = mul_sum_hi_wide[HALF_W:1];

  // The next round's time selects the high half by the low half's carry.
  wire [HALF_W:0] step_sum_lo = {1'b0, em_time[HALF_W-1:0]} + {{(HALF_W - 31) {1'b0}}, act_spp};
  wire [HALF_W-1:0] step_hi_inc = em_time[TIME_W-1:HALF_W] + 1'b1;
  wire [HALF_W-1:0] step_sum_hi = step_sum_lo[HALF_W] ? step_hi_inc : em_time[TIME_W-1:HALF_W];

  // ==========================================================================
  // Emitter
  // ==========================================================================
  integer cb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_state       <= E_IDLE;
      act_epoch      <= {EPOCH_W{1'b0}};
      act_beam_en    <= RST_BEAM_EN[N_BEAM-1:0];
      act_spp        <= RST_SPP;
      act_time_epoch <= {TIME_W{1'b0}};
      em_left        <= {ROUNDS_W{1'b0}};
      em_seq         <= {SEQ_W{1'b0}};
      em_first       <= 1'b0;
      em_has_buf     <= 1'b0;
      em_buf         <= 1'b0;
      em_data        <= {N_BEAM{1'b0}};
      em_resync      <= 1'b0;
      em_epoch       <= {EPOCH_W{1'b0}};
      em_time        <= {TIME_W{1'b0}};
      em_todo        <= {N_BEAM{1'b0}};
      em_beam        <= {BEAM_W{1'b0}};
      em_chan        <= {CHAN_W{1'b0}};
      em_gap         <= 1'b0;
      em_blank       <= 1'b0;
      nx_seq         <= {SEQ_W{1'b0}};
      nx_time        <= {TIME_W{1'b0}};
      nx_ok          <= 1'b0;
      mul_a          <= {TIME_W{1'b0}};
      mul_b          <= 32'd0;
      mul_carry      <= 1'b0;
      blank_pending  <= {N_BEAM{1'b1}};
      empty_count    <= {(N_BEAM * EMPTY_W) {1'b0}};
      ing_lost       <= {N_BEAM{1'b0}};
      rd_left        <= {(BEAT_W + 1) {1'b0}};
      rd_word        <= {BEAT_W{1'b0}};
      rd_beam        <= {BEAM_W{1'b0}};
      rd_buf         <= 1'b0;
      rd_inflight    <= 1'b0;
      buf_release    <= 1'b0;
      buf_release_id <= 1'b0;
      evt_gap_filled <= 1'b0;
      evt_lost       <= 1'b0;
      ing_valid      <= 1'b0;
      ing_mark       <= 1'b0;
      ing_cfg        <= 1'b0;
      ing_beam       <= {BEAM_W{1'b0}};
      ing_chan       <= {CHAN_W{1'b0}};
      ing_gap        <= 1'b0;
      ing_blank      <= 1'b0;
      ing_epoch      <= {EPOCH_W{1'b0}};
      ing_x          <= {SAMPLE_W{1'b0}};
      ing_rt_time    <= {TIME_W{1'b0}};
    end else begin
      buf_release    <= 1'b0;
      evt_gap_filled <= 1'b0;
      evt_lost       <= 1'b0;
      if (ing_ready) ing_valid <= 1'b0;

      // prefetch
      rd_inflight <= rs_rd_req & rs_rd_grant;
      if (rs_rd_req & rs_rd_grant) begin
        rd_left <= rd_left - 1'b1;
        rd_word <= rd_word + 1'b1;
      end

      case (em_state)
        E_IDLE: begin
          if (!entry_here && rq_valid) begin
            em_left    <= rq_rounds;
            em_seq     <= rq_seq;
            em_first   <= 1'b1;
            em_has_buf <= rq_has_buf;
            em_buf     <= rq_buf;
            em_data    <= rq_data;
            em_resync  <= rq_resync;
            em_epoch   <= rq_epoch;
          end else if (cfg_go) begin
            if (out_load) begin
              ing_valid      <= 1'b1;
              ing_mark       <= 1'b1;
              ing_cfg        <= 1'b1;
              ing_beam       <= {BEAM_W{1'b0}};
              ing_chan       <= {CHAN_W{1'b0}};
              ing_gap        <= 1'b0;
              ing_blank      <= 1'b0;
              ing_epoch      <= cfg_epoch;
              ing_x          <= {SAMPLE_W{1'b0}};
              act_epoch      <= cfg_epoch;
              act_beam_en    <= cfg_beam_en[N_BEAM-1:0];
              act_spp        <= cfg_spp;
              act_time_epoch <= cfg_time_epoch;
              nx_ok          <= 1'b0;
              blank_pending  <= blank_pending | (cfg_beam_en[N_BEAM-1:0] & ~act_beam_en);
              ing_lost       <= ing_lost & cfg_beam_en[N_BEAM-1:0];
              for (cb = 0; cb < N_BEAM; cb = cb + 1)
              if (!cfg_beam_en[cb]) empty_count[cb*EMPTY_W+:EMPTY_W] <= {EMPTY_W{1'b0}};
            end
          end else if (entry_here) begin
            if (em_first && em_resync) blank_pending <= {N_BEAM{1'b1}};
            em_todo <= act_beam_en;
            if (time_hit) begin
              em_time  <= nx_time;
              em_state <= E_BEAM;
            end else begin
              em_time   <= act_time_epoch;
              mul_a     <= {{(TIME_W - SEQ_W) {1'b0}}, em_seq};
              mul_b     <= act_spp;
              mul_carry <= 1'b0;
              em_state  <= E_MUL;
            end
          end
        end

        // One multiplier bit per cycle, only after a resynchronization or a
        // configuration change.
        E_MUL: begin
          em_time   <= {mul_sum_hi, mul_sum_lo[HALF_W-1:0]};
          mul_carry <= mul_sum_lo[HALF_W];
          if (mul_b == 32'd0) begin
            em_state <= E_BEAM;
          end else begin
            mul_a <= mul_a << 1;
            mul_b <= mul_b >> 1;
          end
        end

        E_BEAM: begin
          if (em_todo == {N_BEAM{1'b0}}) begin
            em_state <= E_MARK;
          end else begin
            em_todo <= em_todo & ~next_onehot;
            em_beam <= next_beam;
            em_chan <= {CHAN_W{1'b0}};
            em_gap <= ~next_has;
            em_blank <= blank_pending[next_beam] | ing_lost[next_beam] | next_lost;
            blank_pending[next_beam] <= 1'b0;
            empty_count[next_beam*EMPTY_W+:EMPTY_W] <= next_has ? {EMPTY_W{1'b0}} : next_empty_inc;
            ing_lost[next_beam] <= next_lost;
            evt_gap_filled <= ~next_has;
            evt_lost <= next_lost & ~ing_lost[next_beam];
            if (next_has) begin
              rd_left <= BEATS_ALL;
              rd_word <= {BEAT_W{1'b0}};
              rd_beam <= next_beam;
              rd_buf  <= em_buf;
            end
            em_state <= E_SPEC;
          end
        end

        E_SPEC: begin
          if (sample_take) begin
            ing_valid <= 1'b1;
            ing_mark  <= 1'b0;
            ing_cfg   <= 1'b0;
            ing_beam  <= em_beam;
            ing_chan  <= em_chan;
            ing_gap   <= em_gap;
            ing_blank <= em_blank;
            ing_epoch <= act_epoch;
            ing_x     <= em_gap ? {SAMPLE_W{1'b0}} : word_byte;
            em_chan   <= em_chan + 1'b1;
            if (em_chan == CHAN_LAST) em_state <= E_BEAM;
          end
        end

        E_MARK: begin
          if (out_load && mark_ok) begin
            ing_valid      <= 1'b1;
            ing_mark       <= 1'b1;
            ing_cfg        <= 1'b0;
            ing_beam       <= {BEAM_W{1'b0}};
            ing_chan       <= {CHAN_W{1'b0}};
            ing_gap        <= 1'b0;
            ing_blank      <= 1'b0;
            ing_epoch      <= act_epoch;
            ing_x          <= {SAMPLE_W{1'b0}};
            ing_rt_time    <= em_time;
            nx_seq         <= em_seq + 1'b1;
            nx_time        <= {step_sum_hi, step_sum_lo[HALF_W-1:0]};
            nx_ok          <= ~seq_wraps;
            em_seq         <= em_seq + 1'b1;
            em_left        <= em_left - 1'b1;
            em_first       <= 1'b0;
            buf_release    <= em_first & em_has_buf;
            buf_release_id <= em_buf;
            em_state       <= E_IDLE;
          end
        end

        default: em_state <= E_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Round event
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_round <= 1'b0;
    else evt_round <= ing_rt_valid;
  end

endmodule
