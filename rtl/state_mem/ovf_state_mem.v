// ----------------------------------------------------------------------------
// ovf_state_mem.v: banked state memory with fixed-delay reads
// ----------------------------------------------------------------------------
// Follows the banked-memory pattern of the paper on a two-port PCM virtually
// pipelined memory (section IV): an XOR address matrix, per-bank write
// buffers that forward to reads, and completion at a fixed delay.
module ovf_state_mem #(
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
    eng_sm_sleep
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // A zero override takes the value of ovf_params.vh, formal runs use less
  localparam integer LANES = (SM_LANES > 0) ? SM_LANES : ENGINE_LANES;
  localparam integer BANKS = (SM_BANKS > 0) ? SM_BANKS : STATE_BANKS;
  localparam integer READ_DELAY = (SM_READ_DELAY > 0) ? SM_READ_DELAY : STATE_READ_DELAY;
  localparam integer HASH_W = $clog2(BANKS);
  localparam integer ROW_W = SM_ADDR_W - HASH_W;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer TICK_W = $clog2(READ_DELAY);
  localparam integer TICKS = 1 << TICK_W;

  // The return slot of a read is the tick of its acceptance cycle. It is
  // read back READ_DELAY - 1 ticks later, one cycle before the data is due.
  localparam integer RET_OFFSET = READ_DELAY - 1;
  localparam integer PEND = READ_DELAY;
  localparam integer SLEEP_W = $clog2(READ_DELAY + 1);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] eng_sm_rd_valid;
  input wire [LANES*BEAM_W-1:0] eng_sm_rd_beam;
  input wire [LANES*SM_ADDR_W-1:0] eng_sm_rd_addr;
  output reg sm_rd_stall;
  output wire [LANES-1:0] sm_rd_data_valid;
  output reg [LANES*STATE_W-1:0] sm_rd_data;
  input wire [LANES-1:0] eng_sm_wr_valid;
  input wire [LANES*BEAM_W-1:0] eng_sm_wr_beam;
  input wire [LANES*SM_ADDR_W-1:0] eng_sm_wr_addr;
  input wire [LANES*STATE_W-1:0] eng_sm_wr_data;
  output wire [LANES-1:0] sm_wr_ready;
  input wire [N_BEAM-1:0] eng_sm_sleep;

  // ==========================================================================
  // Signals
  // ==========================================================================
  wire [              LANES-1:0] sm_rd_acc_s0;
  wire [              LANES-1:0] sm_wr_acc_s0;
  wire [       LANES*HASH_W-1:0] sm_rd_bank_s0;
  wire [        LANES*ROW_W-1:0] sm_rd_row_s0;
  wire [       LANES*HASH_W-1:0] sm_wr_bank_s0;
  wire [        LANES*ROW_W-1:0] sm_wr_row_s0;

  reg                            sm_wr_ready_q;
  reg  [     N_BEAM*SLEEP_W-1:0] sm_sleep_age;
  reg  [             N_BEAM-1:0] sm_ram_sleep;
  reg  [             TICK_W-1:0] sm_tick;

  wire [              BANKS-1:0] smb_ret_valid_sr;
  wire [       BANKS*LANE_W-1:0] smb_ret_lane_sr;
  wire [       BANKS*TICK_W-1:0] smb_ret_slot_sr;
  wire [      BANKS*STATE_W-1:0] smb_ret_data_sr;
  wire [              BANKS-1:0] smb_rd_risk;
  wire [              BANKS-1:0] smb_wr_risk;

  reg  [LANES*TICKS*STATE_W-1:0] sm_ret_slots;
  reg  [         LANES*PEND-1:0] sm_rd_pend;
  reg  [      LANES*STATE_W-1:0] sm_ret_pick;
  wire [             TICK_W-1:0] sm_ret_slot;

  // ==========================================================================
  // Acceptance and address hash
  // ==========================================================================
  assign sm_rd_acc_s0 = eng_sm_rd_valid & {LANES{!sm_rd_stall}};
  assign sm_wr_acc_s0 = eng_sm_wr_valid & sm_wr_ready;
  assign sm_wr_ready  = {LANES{sm_wr_ready_q}};

  genvar hash_lane;
  generate
    for (hash_lane = 0; hash_lane < LANES; hash_lane = hash_lane + 1) begin : g_hash
      ovf_xor_hash #(
          .N_BEAM      (N_BEAM),
          .N_CHAN      (N_CHAN),
          .N_DM        (N_DM),
          .STREAM_WORDS(STREAM_WORDS),
          .SM_BANKS    (BANKS)
      ) u_rd_hash (
          .addr(eng_sm_rd_addr[hash_lane*SM_ADDR_W+:SM_ADDR_W]),
          .bank(sm_rd_bank_s0[hash_lane*HASH_W+:HASH_W]),
          .row (sm_rd_row_s0[hash_lane*ROW_W+:ROW_W])
      );

      ovf_xor_hash #(
          .N_BEAM      (N_BEAM),
          .N_CHAN      (N_CHAN),
          .N_DM        (N_DM),
          .STREAM_WORDS(STREAM_WORDS),
          .SM_BANKS    (BANKS)
      ) u_wr_hash (
          .addr(eng_sm_wr_addr[hash_lane*SM_ADDR_W+:SM_ADDR_W]),
          .bank(sm_wr_bank_s0[hash_lane*HASH_W+:HASH_W]),
          .row (sm_wr_row_s0[hash_lane*ROW_W+:ROW_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_tick <= {TICK_W{1'b0}};
    end else begin
      sm_tick <= sm_tick + {{(TICK_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ==========================================================================
  // Macro sleep
  // ==========================================================================
  // The macros of a beam go to sleep READ_DELAY cycles after the request, so
  // reads accepted before it still return their data. Wake is immediate.
  always @(posedge clk or negedge rst_n) begin : b_sleep_age
    integer beam;
    if (!rst_n) begin
      sm_sleep_age <= {(N_BEAM * SLEEP_W) {1'b0}};
    end else begin
      for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
        if (!eng_sm_sleep[beam]) begin
          sm_sleep_age[beam*SLEEP_W+:SLEEP_W] <= {SLEEP_W{1'b0}};
        end else if (sm_sleep_age[beam*SLEEP_W+:SLEEP_W] != READ_DELAY[SLEEP_W-1:0]) begin
          sm_sleep_age[beam*SLEEP_W+:SLEEP_W] <=
              sm_sleep_age[beam*SLEEP_W+:SLEEP_W] + {{(SLEEP_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  always @* begin : b_sleep
    integer beam;
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin
      sm_ram_sleep[beam] = eng_sm_sleep[beam] &&
          (sm_sleep_age[beam*SLEEP_W+:SLEEP_W] == READ_DELAY[SLEEP_W-1:0]);
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      localparam [HASH_W-1:0] BANK_ID = bank_index;
      reg     [LANES-1:0] bank_rd_valid_s0;
      reg     [LANES-1:0] bank_wr_valid_s0;
      integer             bank_lane;

      always @* begin
        for (bank_lane = 0; bank_lane < LANES; bank_lane = bank_lane + 1) begin
          bank_rd_valid_s0[bank_lane] = sm_rd_acc_s0[bank_lane] &&
              (sm_rd_bank_s0[bank_lane*HASH_W+:HASH_W] == BANK_ID);
          bank_wr_valid_s0[bank_lane] = sm_wr_acc_s0[bank_lane] &&
              (sm_wr_bank_s0[bank_lane*HASH_W+:HASH_W] == BANK_ID);
        end
      end

      ovf_state_bank #(
          .N_BEAM       (N_BEAM),
          .N_CHAN       (N_CHAN),
          .N_DM         (N_DM),
          .STREAM_WORDS (STREAM_WORDS),
          .SM_LANES     (SM_LANES),
          .SM_BANKS     (SM_BANKS),
          .SM_READ_DELAY(SM_READ_DELAY),
          .SM_WBUF_DEPTH(SM_WBUF_DEPTH)
      ) u_bank (
          .clk             (clk),
          .rst_n           (rst_n),
          .sm_rd_valid_s0  (bank_rd_valid_s0),
          .sm_rd_row_s0    (sm_rd_row_s0),
          .sm_rd_beam_s0   (eng_sm_rd_beam),
          .sm_rd_slot_s0   (sm_tick),
          .sm_wr_valid_s0  (bank_wr_valid_s0),
          .sm_wr_row_s0    (sm_wr_row_s0),
          .sm_wr_beam_s0   (eng_sm_wr_beam),
          .sm_wr_data_s0   (eng_sm_wr_data),
          .sm_ram_sleep    (sm_ram_sleep),
          .smb_ret_valid_sr(smb_ret_valid_sr[bank_index]),
          .smb_ret_lane_sr (smb_ret_lane_sr[bank_index*LANE_W+:LANE_W]),
          .smb_ret_slot_sr (smb_ret_slot_sr[bank_index*TICK_W+:TICK_W]),
          .smb_ret_data_sr (smb_ret_data_sr[bank_index*STATE_W+:STATE_W]),
          .smb_rd_risk     (smb_rd_risk[bank_index]),
          .smb_wr_risk     (smb_wr_risk[bank_index])
      );
    end
  endgenerate

  // ==========================================================================
  // Stall and write ready
  // ==========================================================================
  // Reads also stall while a write buffer is close to full. Reads have
  // priority in a bank, so this is what lets a busy bank drain its writes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_rd_stall   <= 1'b1;
      sm_wr_ready_q <= 1'b0;
    end else begin
      sm_rd_stall   <= |smb_rd_risk || |smb_wr_risk;
      sm_wr_ready_q <= !(|smb_wr_risk);
    end
  end

  // ==========================================================================
  // Return slots
  // ==========================================================================
  // Each lane has one slot per tick. A bank writes the slot of its read when
  // the data arrives, and the slot is read out on the cycle before the data
  // is due. A lane and slot pair names one read in flight, so no two banks
  // write the same slot in one cycle.
  // The slots are a flat register rather than an array, so that synthesis
  // decodes each slot's write directly instead of building a memory with
  // one write port per bank.
  always @(posedge clk) begin : b_ret_slots
    integer bank;
    integer slot;
    for (slot = 0; slot < LANES * TICKS; slot = slot + 1) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (smb_ret_valid_sr[bank] &&
            ({smb_ret_lane_sr[bank*LANE_W+:LANE_W], smb_ret_slot_sr[bank*TICK_W+:TICK_W]} ==
             slot[LANE_W+TICK_W-1:0])) begin
          sm_ret_slots[slot*STATE_W+:STATE_W] <= smb_ret_data_sr[bank*STATE_W+:STATE_W];
        end
      end
    end
  end

  // ==========================================================================
  // Read data out
  // ==========================================================================
  assign sm_ret_slot = sm_tick - RET_OFFSET[TICK_W-1:0];

  always @(posedge clk or negedge rst_n) begin : b_pend
    integer lane;
    if (!rst_n) begin
      sm_rd_pend <= {(LANES * PEND) {1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        sm_rd_pend[lane*PEND+:PEND] <= {sm_rd_pend[lane*PEND+:(PEND-1)], sm_rd_acc_s0[lane]};
      end
    end
  end

  // Data due next cycle may arrive from its bank in this very cycle, so the
  // slot write is bypassed.
  always @* begin : b_ret_pick
    integer lane;
    integer slot;
    integer bank;
    sm_ret_pick = {(LANES * STATE_W) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (slot = 0; slot < TICKS; slot = slot + 1) begin
        if (sm_ret_slot == slot[TICK_W-1:0]) begin
          sm_ret_pick[lane*STATE_W+:STATE_W] = sm_ret_slots[(lane*TICKS+slot)*STATE_W+:STATE_W];
        end
      end
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (smb_ret_valid_sr[bank] &&
            (smb_ret_lane_sr[bank*LANE_W+:LANE_W] == lane[LANE_W-1:0]) &&
            (smb_ret_slot_sr[bank*TICK_W+:TICK_W] == sm_ret_slot)) begin
          sm_ret_pick[lane*STATE_W+:STATE_W] = smb_ret_data_sr[bank*STATE_W+:STATE_W];
        end
      end
    end
  end

  always @(posedge clk) begin : b_rd_data
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (sm_rd_pend[lane*PEND+PEND-2]) begin
        sm_rd_data[lane*STATE_W+:STATE_W] <= sm_ret_pick[lane*STATE_W+:STATE_W];
      end
    end
  end

  generate
    for (hash_lane = 0; hash_lane < LANES; hash_lane = hash_lane + 1) begin : g_valid
      assign sm_rd_data_valid[hash_lane] = sm_rd_pend[hash_lane*PEND+PEND-1];
    end
  endgenerate

endmodule
