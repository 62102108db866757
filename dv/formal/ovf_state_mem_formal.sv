// ----------------------------------------------------------------------------
// ovf_state_mem_formal.sv: small state memory with proof properties
// ----------------------------------------------------------------------------
// One word is tracked by symbolic beam and address with a shadow of its
// latest accepted write, and one read of it by symbolic lane and start.
module ovf_state_mem_formal #(
    parameter integer N_BEAM       = 2,
    parameter integer STREAM_WORDS = 1,
    parameter integer LANES        = 2,
    parameter integer BANKS        = 4,
    parameter integer READ_DELAY   = 10,
    parameter integer WBUF_DEPTH   = 8,
    parameter integer CHECK_FLOW   = 1,
    parameter integer CHECK_SLOTS  = 1
) (
    clk,
    rst_n,
    rd_valid,
    rd_beam,
    rd_addr,
    wr_valid,
    wr_beam,
    wr_addr,
    wr_data,
    sleep,
    pick,
    track_beam,
    track_addr,
    track_lane,
    hash_addr_a,
    hash_addr_b
);

  // ==========================================================================
  // Size
  // ==========================================================================
  localparam integer N_CHAN = 2;
  localparam integer N_DM = 2;

  `include "ovf_params.vh"

  localparam integer WORDS = N_RES * STREAM_WORDS;
  localparam integer HASH_W = $clog2(BANKS);
  localparam integer ROW_W = SM_ADDR_W - HASH_W;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer TICK_W = $clog2(READ_DELAY);
  localparam integer TICKS = 1 << TICK_W;
  localparam integer RQ_LIMIT = READ_DELAY - 2 - STATE_IN_STAGES - STATE_OUT_STAGES;
  localparam integer STALL_MAX = RQ_LIMIT + WBUF_DEPTH + 4;
  localparam integer AGE_W = $clog2(READ_DELAY + 1);
  localparam integer RUN_W = $clog2(STALL_MAX + 2);

  // every input is free in each cycle, the tracked word and lane are held
  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] rd_valid;
  input wire [LANES*BEAM_W-1:0] rd_beam;
  input wire [LANES*SM_ADDR_W-1:0] rd_addr;
  input wire [LANES-1:0] wr_valid;
  input wire [LANES*BEAM_W-1:0] wr_beam;
  input wire [LANES*SM_ADDR_W-1:0] wr_addr;
  input wire [LANES*STATE_W-1:0] wr_data;
  input wire [N_BEAM-1:0] sleep;
  input wire pick;
  input wire [BEAM_W-1:0] track_beam;
  input wire [SM_ADDR_W-1:0] track_addr;
  input wire [LANE_W-1:0] track_lane;
  input wire [SM_ADDR_W-1:0] hash_addr_a;
  input wire [SM_ADDR_W-1:0] hash_addr_b;

  wire                     rd_stall;
  wire [        LANES-1:0] rd_data_valid;
  wire [LANES*STATE_W-1:0] rd_data;
  wire [        LANES-1:0] wr_ready;

  ovf_state_mem #(
      .N_BEAM       (N_BEAM),
      .N_CHAN       (N_CHAN),
      .N_DM         (N_DM),
      .STREAM_WORDS (STREAM_WORDS),
      .SM_LANES     (LANES),
      .SM_BANKS     (BANKS),
      .SM_READ_DELAY(READ_DELAY),
      .SM_WBUF_DEPTH(WBUF_DEPTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_sm_rd_valid (rd_valid),
      .eng_sm_rd_beam  (rd_beam),
      .eng_sm_rd_addr  (rd_addr),
      .sm_rd_stall     (rd_stall),
      .sm_rd_data_valid(rd_data_valid),
      .sm_rd_data      (rd_data),
      .eng_sm_wr_valid (wr_valid),
      .eng_sm_wr_beam  (wr_beam),
      .eng_sm_wr_addr  (wr_addr),
      .eng_sm_wr_data  (wr_data),
      .sm_wr_ready     (wr_ready),
      .eng_sm_sleep    (sleep)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg                 init = 1'b1;
  reg [   BEAM_W-1:0] held_beam;
  reg [SM_ADDR_W-1:0] held_addr;
  reg [   LANE_W-1:0] held_lane;

  always @(posedge clk) begin
    init      <= 1'b0;
    held_beam <= track_beam;
    held_addr <= track_addr;
    held_lane <= track_lane;
  end

  integer lane;
  integer bank;
  integer other;
  integer age;

  always @* begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (track_beam == held_beam);
      assume (track_addr == held_addr);
      assume (track_lane == held_lane);
    end
    assume (track_lane < LANES);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (rd_valid[lane]) begin
        assume (rd_addr[lane*SM_ADDR_W+:SM_ADDR_W] < WORDS);
        assume (!sleep[rd_beam[lane*BEAM_W+:BEAM_W]]);
      end
      if (wr_valid[lane]) begin
        assume (wr_addr[lane*SM_ADDR_W+:SM_ADDR_W] < WORDS);
        assume (!sleep[wr_beam[lane*BEAM_W+:BEAM_W]]);
      end
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  wire [LANES-1:0] rd_acc = rd_valid & {LANES{!rd_stall}};
  wire [LANES-1:0] wr_acc = wr_valid & wr_ready;

  reg [LANES*READ_DELAY-1:0] acc_hist;
  reg shadow_def;
  reg [STATE_W-1:0] shadow_data;
  reg track_busy;
  reg [AGE_W-1:0] track_age;
  reg track_def;
  reg [STATE_W-1:0] track_data;
  reg [TICK_W-1:0] track_slot;
  reg track_seen;
  reg [RUN_W-1:0] stall_run;

  // The tracked lane's fields are picked by loops rather than by variable
  // part-selects, which would put undefined bits into the AIG model.
  reg               track_hit;
  reg [STATE_W-1:0] track_rd_data;
  reg               track_accepted;

  always @* begin
    track_hit      = 1'b0;
    track_rd_data  = {STATE_W{1'b0}};
    track_accepted = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (track_lane == lane[LANE_W-1:0]) begin
        track_hit = rd_acc[lane] && (rd_beam[lane*BEAM_W+:BEAM_W] == track_beam) &&
            (rd_addr[lane*SM_ADDR_W+:SM_ADDR_W] == track_addr);
        track_rd_data = rd_data[lane*STATE_W+:STATE_W];
        for (age = 1; age <= READ_DELAY; age = age + 1) begin
          if (track_age == age[AGE_W-1:0]) begin
            track_accepted = acc_hist[lane*READ_DELAY+age-1];
          end
        end
      end
    end
  end

  // returns of the banks, and those that carry the tracked read's lane and slot
  reg [BANKS-1:0] ret_valid;
  reg [BANKS*LANE_W-1:0] ret_lane;
  reg [BANKS*TICK_W-1:0] ret_slot;
  reg [BANKS*STATE_W-1:0] ret_data;
  reg [BANKS-1:0] track_ret;

  always @* begin
    ret_valid = u_dut.smb_ret_valid_sr;
    ret_lane  = u_dut.smb_ret_lane_sr;
    ret_slot  = u_dut.smb_ret_slot_sr;
    ret_data  = u_dut.smb_ret_data_sr;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      track_ret[bank] = track_busy && ret_valid[bank] &&
          (ret_lane[bank*LANE_W+:LANE_W] == track_lane) &&
          (ret_slot[bank*TICK_W+:TICK_W] == track_slot);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_hist   <= {(LANES * READ_DELAY) {1'b0}};
      shadow_def <= 1'b0;
      track_busy <= 1'b0;
      track_age  <= {AGE_W{1'b0}};
      track_seen <= 1'b0;
      stall_run  <= {RUN_W{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        acc_hist[lane*READ_DELAY+:READ_DELAY] <= {
          acc_hist[lane*READ_DELAY+:(READ_DELAY-1)], rd_acc[lane]
        };
      end

      // latest write of the word, lane order within a cycle
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (wr_acc[lane] && (wr_beam[lane*BEAM_W+:BEAM_W] == track_beam) &&
            (wr_addr[lane*SM_ADDR_W+:SM_ADDR_W] == track_addr)) begin
          shadow_def  <= 1'b1;
          shadow_data <= wr_data[lane*STATE_W+:STATE_W];
        end
      end
      if (sleep[track_beam]) begin
        shadow_def <= 1'b0;
      end

      // tracked read, seeing the shadow before this cycle's writes
      if (!track_busy && pick && track_hit) begin
        track_busy <= 1'b1;
        track_age  <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        track_def  <= shadow_def;
        track_data <= shadow_data;
        track_slot <= u_dut.sm_tick;
        track_seen <= 1'b0;
      end else if (track_busy) begin
        track_age <= track_age + {{(AGE_W - 1) {1'b0}}, 1'b1};
        if (|track_ret) begin
          track_seen <= 1'b1;
        end
        if (track_age == READ_DELAY[AGE_W-1:0]) begin
          track_busy <= 1'b0;
          track_seen <= 1'b0;
        end
      end

      if (rd_stall && (stall_run != STALL_MAX[RUN_W-1:0] + 1'b1)) begin
        stall_run <= stall_run + {{(RUN_W - 1) {1'b0}}, 1'b1};
      end else if (!rd_stall) begin
        stall_run <= {RUN_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Flow properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init && rst_n) begin
      // every accepted read returns once, exactly READ_DELAY cycles later
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        assert (rd_data_valid[lane] == acc_hist[lane*READ_DELAY+READ_DELAY-1]);
      end

      // the stall always clears
      if (CHECK_FLOW != 0) begin
        assert (stall_run <= STALL_MAX[RUN_W-1:0]);
      end
    end
  end

  // ==========================================================================
  // Slot properties
  // ==========================================================================
  // The banks are ovf_state_bank_stub here. The return data of the tracked
  // read is the latest older write, as the bank proof shows for a real bank.
  wire [HASH_W-1:0] hash_bank_a;
  wire [HASH_W-1:0] hash_bank_b;
  wire [ ROW_W-1:0] hash_row_a;
  wire [ ROW_W-1:0] hash_row_b;

  ovf_xor_hash #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .SM_BANKS    (BANKS)
  ) u_hash_a (
      .addr(hash_addr_a),
      .bank(hash_bank_a),
      .row (hash_row_a)
  );

  ovf_xor_hash #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS),
      .SM_BANKS    (BANKS)
  ) u_hash_b (
      .addr(hash_addr_b),
      .bank(hash_bank_b),
      .row (hash_row_b)
  );

  generate
    if (CHECK_SLOTS != 0) begin : g_slots
      always @* begin
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
          if (track_ret[bank] && track_def && (track_age < READ_DELAY)) begin
            assume (ret_data[bank*STATE_W+:STATE_W] == track_data);
          end
        end
      end

      // slot of the tracked read, and the reads held by each bank
      localparam integer ENTRIES = LANES * READ_DELAY;
      reg  [              STATE_W-1:0] slot_data;
      wire [        BANKS*ENTRIES-1:0] peek_held;
      wire [ BANKS*ENTRIES*TICK_W-1:0] peek_slot;
      reg  [                BANKS-1:0] track_held;
      reg                              held_bad;


      genvar peek;
      for (peek = 0; peek < BANKS; peek = peek + 1) begin : g_peek
        assign peek_held[peek*ENTRIES+:ENTRIES] = u_dut.g_bank[peek].u_bank.held;
        assign peek_slot[peek*ENTRIES*TICK_W+:ENTRIES*TICK_W] = u_dut.g_bank[peek].u_bank.held_slot;
      end

      always @* begin
        held_bad = 1'b0;
        slot_data  = {STATE_W{1'b0}};
        track_held = {BANKS{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          for (age = 0; age < TICKS; age = age + 1) begin
            if ((track_lane == lane[LANE_W-1:0]) && (track_slot == age[TICK_W-1:0])) begin
              slot_data = u_dut.sm_ret_slots[(lane*TICKS+age)*STATE_W+:STATE_W];
            end
          end
          for (age = 1; age < READ_DELAY; age = age + 1) begin
            for (bank = 0; bank < BANKS; bank = bank + 1) begin
              if (track_busy && (track_lane == lane[LANE_W-1:0]) &&
                  (track_age == age[AGE_W-1:0]) && peek_held[bank*ENTRIES+lane*READ_DELAY+age]) begin
                track_held[bank] = 1'b1;
              end
            end
          end
        end
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          for (age = 1; age < READ_DELAY; age = age + 1) begin
            for (bank = 0; bank < BANKS; bank = bank + 1) begin
              if (peek_held[bank*ENTRIES+lane*READ_DELAY+age]) begin
                if (!acc_hist[lane*READ_DELAY+age-1] ||
                    (peek_slot[(bank*ENTRIES+lane*READ_DELAY+age)*TICK_W+:TICK_W] !=
                     u_dut.sm_tick - age[TICK_W-1:0])) begin
                  held_bad = 1'b1;
                end
                for (other = bank + 1; other < BANKS; other = other + 1) begin
                  if (peek_held[other*ENTRIES+lane*READ_DELAY+age]) begin
                    held_bad = 1'b1;
                  end
                end
              end
            end
          end
        end
      end

      always @(posedge clk) begin
        if (!init && rst_n) begin
          // the address map is invertible
          assert ((hash_addr_a == hash_addr_b) ||
                  ({hash_bank_a, hash_row_a} != {hash_bank_b, hash_row_b}));

          // no two banks return to one lane and slot in a cycle
          for (bank = 0; bank < BANKS; bank = bank + 1) begin
            for (other = bank + 1; other < BANKS; other = other + 1) begin
              if (ret_valid[bank] && ret_valid[other]) begin
                assert ({ret_lane[bank*LANE_W+:LANE_W], ret_slot[bank*TICK_W+:TICK_W]} !=
                        {ret_lane[other*LANE_W+:LANE_W], ret_slot[other*TICK_W+:TICK_W]});
              end
            end
          end

          // the tracked read returns the latest write accepted before it
          if (track_busy && (track_age == READ_DELAY[AGE_W-1:0]) && track_def) begin
            assert (track_rd_data == track_data);
          end

          // helper invariants
          assert (u_dut.sm_rd_pend == acc_hist);
          assert (!held_bad);
          if (track_busy) begin
            assert ((track_age != {AGE_W{1'b0}}) && (track_age <= READ_DELAY));
            assert (track_slot + track_age[TICK_W-1:0] == u_dut.sm_tick);
            assert (track_accepted);
            if (track_age < READ_DELAY) begin
              assert (track_seen != (|track_held));
            end
            if (track_age == READ_DELAY - 1) begin
              assert (track_seen || (|track_ret));
            end
            if (track_seen && track_def && (track_age < READ_DELAY)) begin
              assert (slot_data == track_data);
            end
          end else begin
            assert (!track_seen);
          end
        end
      end
    end
  endgenerate

endmodule
