// ----------------------------------------------------------------------------
// ovf_ingest_parse.v: packet parsing and round state
// ----------------------------------------------------------------------------
module ovf_ingest_parse #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    sk_data,
    sk_valid,
    sk_ready,
    sk_last,
    sk_held,
    sk_idle,
    cfg_epoch,
    act_beam_en,
    rq_count,
    buf_release,
    buf_release_id,
    em_out_held,
    rs_wr_en,
    rs_wr_addr,
    rs_wr_data,
    rq_push,
    rq_seq,
    rq_rounds,
    rq_has_buf,
    rq_buf,
    rq_data,
    rq_resync,
    rq_epoch,
    evt_spectra,
    evt_late,
    evt_resync,
    evt_bad_packet,
    evt_disabled,
    evt_stall
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Local sizes and encodings
  // ==========================================================================
  localparam integer BEATS = N_CHAN / 8;
  localparam integer BEAT_W = CHAN_W - 3;
  localparam integer RS_ADDR_W = 1 + BEAM_W + BEAT_W;
  localparam integer ROUNDS_W = $clog2(GAP_FILL_MAX + 1);
  localparam integer RQ_DEPTH = 4;
  localparam integer RQ_COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam integer CYCLE_W = $clog2(ROUND_CYCLES);
  localparam integer TICKS_LAST = IDLE_ROUNDS + IDLE_FILL_MAX - 1;
  localparam integer TICKS_W = $clog2(TICKS_LAST + 1);
  localparam integer OWED_W = $clog2(IDLE_FILL_MAX + 1);

  localparam [SEQ_W-1:0] SEQ_REORDER = {{(SEQ_W - 32) {1'b0}}, REORDER_WINDOW};
  localparam [SEQ_W-1:0] SEQ_LATE_MIN = ~SEQ_REORDER + 1'b1;
  localparam [SEQ_W-1:0] SEQ_AHEAD_MAX = {{(SEQ_W - 32) {1'b0}}, GAP_FILL_MAX};
  localparam [RQ_COUNT_W-1:0] RQ_ROOM_MAX = RQ_DEPTH[RQ_COUNT_W-1:0] - 2'd2;
  localparam [RQ_COUNT_W-1:0] RQ_FULL = RQ_DEPTH[RQ_COUNT_W-1:0];
  localparam [CYCLE_W-1:0] CYCLE_LAST = ROUND_CYCLES[CYCLE_W-1:0] - 1'b1;
  localparam [TICKS_W-1:0] TICKS_FIRST_CLOSE = IDLE_ROUNDS[TICKS_W-1:0] - 1'b1;
  localparam [TICKS_W-1:0] TICKS_MAX = TICKS_LAST[TICKS_W-1:0];
  localparam [BEAT_W-1:0] BEAT_LAST = BEATS[BEAT_W-1:0] - 1'b1;
  localparam [7:0] BEAM_LIMIT = N_BEAM[7:0];

  // header fields
  localparam integer HDR_SEQ_LSB = 0;
  localparam integer HDR_BEAM_LSB = 48;

  // parser states
  localparam [2:0] P_HDR = 3'd0;
  localparam [2:0] P_CLS1 = 3'd1;
  localparam [2:0] P_CLS2 = 3'd2;
  localparam [2:0] P_WAIT = 3'd3;
  localparam [2:0] P_DATA = 3'd4;
  localparam [2:0] P_DROP = 3'd5;

  // packet classes
  localparam [2:0] K_LATE = 3'd0;
  localparam [2:0] K_FILL = 3'd1;
  localparam [2:0] K_NEW = 3'd2;
  localparam [2:0] K_AHEAD = 3'd3;
  localparam [2:0] K_RESYNC = 3'd4;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input [63:0] sk_data;
  input sk_valid;
  output sk_ready;
  input sk_last;
  input sk_held;
  input sk_idle;
  input [EPOCH_W-1:0] cfg_epoch;
  input [N_BEAM-1:0] act_beam_en;
  input [RQ_COUNT_W-1:0] rq_count;
  input buf_release;
  input buf_release_id;
  input em_out_held;
  output rs_wr_en;
  output [RS_ADDR_W-1:0] rs_wr_addr;
  output [63:0] rs_wr_data;
  output reg rq_push;
  output reg [SEQ_W-1:0] rq_seq;
  output reg [ROUNDS_W-1:0] rq_rounds;
  output reg rq_has_buf;
  output reg rq_buf;
  output reg [N_BEAM-1:0] rq_data;
  output reg rq_resync;
  output reg [EPOCH_W-1:0] rq_epoch;
  output reg evt_spectra;
  output reg evt_late;
  output reg evt_resync;
  output reg evt_bad_packet;
  output reg evt_disabled;
  output reg evt_stall;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [2:0] ps_state_s0;
  reg [SEQ_W-1:0] hdr_seq_s1;
  reg [BEAM_W-1:0] hdr_beam_s1;
  reg [SEQ_W-1:0] cls_diff_s2;
  reg [2:0] cls_kind_s3;
  reg cls_en_s3;
  reg cls_buf_s3;
  reg [BEAT_W-1:0] beat_s0;

  reg rnd_valid;
  reg [SEQ_W-1:0] rnd_seq;
  reg rnd_alloc;
  reg rnd_buf;
  reg [N_BEAM-1:0] rnd_filled;
  reg [N_BEAM-1:0] rnd_data;
  reg rnd_resync;
  reg [1:0] buf_busy;

  reg [CYCLE_W-1:0] idle_cycles;
  reg [TICKS_W-1:0] idle_ticks;
  reg [OWED_W-1:0] idle_owed;
  reg idle_closed;

  // ==========================================================================
  // Beat decode
  // ==========================================================================
  wire beat_take = sk_valid & sk_ready;
  wire [7:0] hdr_beam_field = sk_data[HDR_BEAM_LSB+:8];
  wire hdr_beam_bad = hdr_beam_field >= BEAM_LIMIT;
  wire beat_is_last = beat_s0 == BEAT_LAST;

  wire data_take = beat_take & (ps_state_s0 == P_DATA);
  wire pkt_good = data_take & sk_last & beat_is_last;
  wire pkt_short = data_take & sk_last & ~beat_is_last;
  wire pkt_long = data_take & ~sk_last & beat_is_last;
  wire hdr_take = beat_take & (ps_state_s0 == P_HDR);
  wire hdr_bad = hdr_take & (sk_last | hdr_beam_bad);

  // ==========================================================================
  // Classification
  // ==========================================================================
  wire diff_zero = cls_diff_s2 == {SEQ_W{1'b0}};
  wire diff_late = cls_diff_s2 >= SEQ_LATE_MIN;
  wire diff_ahead = ~diff_zero & (cls_diff_s2 <= SEQ_AHEAD_MAX);
  wire slot_filled = rnd_filled[hdr_beam_s1];

  reg [2:0] cls_kind;
  always @(*) begin
    if (!rnd_valid) cls_kind = K_NEW;
    else if (diff_zero) cls_kind = slot_filled ? K_LATE : (rnd_alloc ? K_FILL : K_NEW);
    else if (diff_late) cls_kind = idle_closed ? K_RESYNC : K_LATE;
    else if (diff_ahead) cls_kind = K_AHEAD;
    else cls_kind = K_RESYNC;
  end

  // A packet that opens a round needs a free buffer. Every class that can
  // close a round needs queue room for the close and a following completion.
  wire cls_needs_buf = (cls_kind == K_NEW) | (cls_kind == K_AHEAD) | (cls_kind == K_RESYNC);
  wire cls_needs_room = cls_kind != K_LATE;
  wire buf_any_free = ~(buf_busy[0] & buf_busy[1]);
  wire buf_pick = buf_busy[0];
  wire rq_room = rq_count <= RQ_ROOM_MAX;
  wire cls_go = (~cls_needs_buf | buf_any_free) & (~cls_needs_room | rq_room);

  wire wait_go = (~((cls_kind_s3 == K_NEW) | (cls_kind_s3 == K_AHEAD) | (cls_kind_s3 == K_RESYNC))
                  | buf_any_free) & ((cls_kind_s3 == K_LATE) | rq_room);

  // ==========================================================================
  // Parser
  // ==========================================================================
  // The input stage refuses the port until the first edge after reset, so
  // this ready needs no out-of-reset flag of its own. A header waits behind
  // an owed idle close, which belongs before it.
  wire idle_owes = idle_owed != {OWED_W{1'b0}};

  assign sk_ready = ((ps_state_s0 == P_HDR) & ~idle_owes) | (ps_state_s0 == P_DATA) |
      (ps_state_s0 == P_DROP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_state_s0 <= P_HDR;
      hdr_seq_s1  <= {SEQ_W{1'b0}};
      hdr_beam_s1 <= {BEAM_W{1'b0}};
      cls_diff_s2 <= {SEQ_W{1'b0}};
      cls_kind_s3 <= K_LATE;
      cls_en_s3   <= 1'b0;
      cls_buf_s3  <= 1'b0;
      beat_s0     <= {BEAT_W{1'b0}};
    end else begin
      case (ps_state_s0)
        P_HDR: begin
          if (hdr_take) begin
            hdr_seq_s1  <= sk_data[HDR_SEQ_LSB+:SEQ_W];
            hdr_beam_s1 <= hdr_beam_field[BEAM_W-1:0];
            beat_s0     <= {BEAT_W{1'b0}};
            if (sk_last) ps_state_s0 <= P_HDR;
            else if (hdr_beam_bad) ps_state_s0 <= P_DROP;
            else ps_state_s0 <= P_CLS1;
          end
        end

        P_CLS1: begin
          cls_diff_s2 <= hdr_seq_s1 - rnd_seq;
          ps_state_s0 <= P_CLS2;
        end

        P_CLS2: begin
          cls_kind_s3 <= cls_kind;
          cls_en_s3   <= act_beam_en[hdr_beam_s1];
          cls_buf_s3  <= (cls_kind == K_FILL) ? rnd_buf : buf_pick;
          ps_state_s0 <= cls_go ? P_DATA : P_WAIT;
        end

        P_WAIT: begin
          cls_buf_s3 <= (cls_kind_s3 == K_FILL) ? rnd_buf : buf_pick;
          if (wait_go) ps_state_s0 <= P_DATA;
        end

        P_DATA: begin
          if (data_take) begin
            beat_s0 <= beat_s0 + 1'b1;
            if (sk_last) ps_state_s0 <= P_HDR;
            else if (beat_is_last) ps_state_s0 <= P_DROP;
          end
        end

        P_DROP: begin
          if (beat_take & sk_last) ps_state_s0 <= P_HDR;
        end

        default: ps_state_s0 <= P_HDR;
      endcase
    end
  end

  // ==========================================================================
  // Round store write
  // ==========================================================================
  wire cls_writes = (cls_kind_s3 != K_LATE) & cls_en_s3;

  assign rs_wr_en   = data_take & cls_writes;
  assign rs_wr_addr = {cls_buf_s3, hdr_beam_s1, beat_s0};
  assign rs_wr_data = sk_data;

  // ==========================================================================
  // Idle input
  // ==========================================================================
  // Idle cycles are counted in round times, and each round time from the
  // IDLE_ROUNDS-th on owes one close, up to IDLE_FILL_MAX in a stretch. The
  // close is owed from the cycle after its tick, the earliest in which the
  // header that ends the stretch can reach the parser, so it waits behind.
  wire idle_tick = sk_idle & (idle_cycles == CYCLE_LAST);
  wire idle_in_window = (idle_ticks >= TICKS_FIRST_CLOSE) & (idle_ticks != TICKS_MAX);
  wire idle_due = idle_tick & idle_in_window & rnd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= {CYCLE_W{1'b0}};
      idle_ticks  <= {TICKS_W{1'b0}};
    end else if (!sk_idle) begin
      idle_cycles <= {CYCLE_W{1'b0}};
      idle_ticks  <= {TICKS_W{1'b0}};
    end else if (idle_tick) begin
      idle_cycles <= {CYCLE_W{1'b0}};
      if (idle_ticks != TICKS_MAX) idle_ticks <= idle_ticks + 1'b1;
    end else begin
      idle_cycles <= idle_cycles + 1'b1;
    end
  end

  // ==========================================================================
  // Round state
  // ==========================================================================
  // Packet outcomes take effect on the last beat. A completed round closes in
  // the following cycle, which is always before the next packet classifies.
  wire [N_BEAM-1:0] beam_onehot = {{(N_BEAM - 1) {1'b0}}, 1'b1} << hdr_beam_s1;
  wire fills_slot = pkt_good & (cls_kind_s3 != K_LATE);
  wire opens_round = pkt_good & ((cls_kind_s3 == K_NEW) | (cls_kind_s3 == K_AHEAD) |
                                 (cls_kind_s3 == K_RESYNC));
  wire closes_ahead = pkt_good & (cls_kind_s3 == K_AHEAD);
  wire closes_resync = pkt_good & (cls_kind_s3 == K_RESYNC);
  wire closes_full = ~pkt_good & rnd_alloc & (&rnd_filled);

  // An idle close takes one queue entry and no buffer. It runs between
  // packets and yields to the close of a completed round.
  wire rq_free = (rq_count != RQ_FULL) & ~rq_push;
  wire idle_go = (ps_state_s0 == P_HDR) & idle_owes & ~closes_full & rq_free;

  wire [1:0] alloc_mask = opens_round ? (cls_buf_s3 ? 2'b10 : 2'b01) : 2'b00;
  wire [1:0] release_mask = buf_release ? (buf_release_id ? 2'b10 : 2'b01) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rnd_valid  <= 1'b0;
      rnd_seq    <= {SEQ_W{1'b0}};
      rnd_alloc  <= 1'b0;
      rnd_buf    <= 1'b0;
      rnd_filled <= {N_BEAM{1'b0}};
      rnd_data   <= {N_BEAM{1'b0}};
      rnd_resync <= 1'b0;
      buf_busy   <= 2'b00;
    end else begin
      buf_busy <= (buf_busy & ~release_mask) | alloc_mask;

      if (opens_round) begin
        rnd_valid  <= 1'b1;
        rnd_seq    <= hdr_seq_s1;
        rnd_alloc  <= 1'b1;
        rnd_buf    <= cls_buf_s3;
        rnd_filled <= beam_onehot;
        rnd_data   <= cls_en_s3 ? beam_onehot : {N_BEAM{1'b0}};
        if (cls_kind_s3 == K_RESYNC) rnd_resync <= 1'b1;
        else if (cls_kind_s3 == K_AHEAD) rnd_resync <= 1'b0;
      end else if (fills_slot) begin
        rnd_filled <= rnd_filled | beam_onehot;
        if (cls_en_s3) rnd_data <= rnd_data | beam_onehot;
      end else if (closes_full | idle_go) begin
        rnd_seq    <= rnd_seq + 1'b1;
        rnd_alloc  <= 1'b0;
        rnd_filled <= {N_BEAM{1'b0}};
        rnd_data   <= {N_BEAM{1'b0}};
        rnd_resync <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Idle close
  // ==========================================================================
  // An owed close outlives its stretch. After a close, a late packet is a
  // resynchronization until a packet of the right length has ended.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_owed   <= {OWED_W{1'b0}};
      idle_closed <= 1'b0;
    end else begin
      if (idle_due & ~idle_go) idle_owed <= idle_owed + 1'b1;
      else if (idle_go & ~idle_due) idle_owed <= idle_owed - 1'b1;
      if (idle_go) idle_closed <= 1'b1;
      else if (pkt_good) idle_closed <= 1'b0;
    end
  end

  // ==========================================================================
  // Round queue push
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_push    <= 1'b0;
      rq_seq     <= {SEQ_W{1'b0}};
      rq_rounds  <= {ROUNDS_W{1'b0}};
      rq_has_buf <= 1'b0;
      rq_buf     <= 1'b0;
      rq_data    <= {N_BEAM{1'b0}};
      rq_resync  <= 1'b0;
      rq_epoch   <= {EPOCH_W{1'b0}};
    end else begin
      rq_push <= closes_ahead | closes_resync | closes_full | idle_go;
      if (closes_ahead | closes_resync | closes_full | idle_go) begin
        rq_seq     <= rnd_seq;
        rq_rounds  <= closes_ahead ? cls_diff_s2[ROUNDS_W-1:0] : {{(ROUNDS_W - 1) {1'b0}}, 1'b1};
        rq_has_buf <= rnd_alloc;
        rq_buf     <= rnd_buf;
        rq_data    <= rnd_data;
        rq_resync  <= rnd_resync;
        rq_epoch   <= cfg_epoch;
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // A held input is a stall only while the emitter's output is held too. The
  // parser otherwise waits for the emitter's own pace, which frees the
  // buffers and queue entries at one channel-sample per cycle.
  wire parse_held = ((ps_state_s0 == P_WAIT) & ~wait_go) |
      ((ps_state_s0 == P_HDR) & idle_owes & ~idle_go);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_spectra    <= 1'b0;
      evt_late       <= 1'b0;
      evt_resync     <= 1'b0;
      evt_bad_packet <= 1'b0;
      evt_disabled   <= 1'b0;
      evt_stall      <= 1'b0;
    end else begin
      evt_spectra    <= fills_slot;
      evt_disabled   <= fills_slot & ~cls_en_s3;
      evt_late       <= pkt_good & (cls_kind_s3 == K_LATE);
      evt_resync     <= pkt_good & (cls_kind_s3 == K_RESYNC);
      evt_bad_packet <= hdr_bad | pkt_short | pkt_long;
      evt_stall      <= sk_held & parse_held & em_out_held;
    end
  end

endmodule
