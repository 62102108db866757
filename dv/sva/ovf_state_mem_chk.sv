// ----------------------------------------------------------------------------
// ovf_state_mem_chk.sv: state-memory ordering and delay assertions
// ----------------------------------------------------------------------------
module ovf_state_mem_chk #(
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

  localparam integer LANES = (SM_LANES > 0) ? SM_LANES : ENGINE_LANES;
  localparam integer BANKS = (SM_BANKS > 0) ? SM_BANKS : STATE_BANKS;
  localparam integer READ_DELAY = (SM_READ_DELAY > 0) ? SM_READ_DELAY : STATE_READ_DELAY;
  localparam integer WB_DEPTH = (SM_WBUF_DEPTH > 0) ? SM_WBUF_DEPTH : STATE_WBUF_DEPTH;
  localparam integer RQ_LIMIT = READ_DELAY - 2 - STATE_IN_STAGES - STATE_OUT_STAGES;
  localparam integer WORDS = N_RES * STREAM_WORDS;
  localparam integer STALL_MAX = RQ_LIMIT + WB_DEPTH + 4;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer TICK_W = $clog2(READ_DELAY);
  localparam integer FIRST_AGE = 2 + STATE_IN_STAGES + STATE_OUT_STAGES;

  input logic clk;
  input logic rst_n;
  input logic [LANES-1:0] eng_sm_rd_valid;
  input logic [LANES*BEAM_W-1:0] eng_sm_rd_beam;
  input logic [LANES*SM_ADDR_W-1:0] eng_sm_rd_addr;
  input logic sm_rd_stall;
  input logic [LANES-1:0] sm_rd_data_valid;
  input logic [LANES*STATE_W-1:0] sm_rd_data;
  input logic [LANES-1:0] eng_sm_wr_valid;
  input logic [LANES*BEAM_W-1:0] eng_sm_wr_beam;
  input logic [LANES*SM_ADDR_W-1:0] eng_sm_wr_addr;
  input logic [LANES*STATE_W-1:0] eng_sm_wr_data;
  input logic [LANES-1:0] sm_wr_ready;
  input logic [N_BEAM-1:0] eng_sm_sleep;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // A shadow of every word, the expected data of every read in flight, and
  // the acceptance history of each lane. A word is defined when its write
  // carries the current generation of its beam, which reset and sleep bump.
  logic        [   STATE_W-1:0] shadow_data [N_BEAM] [     WORDS];
  int unsigned                  shadow_gen  [N_BEAM] [     WORDS];
  int unsigned                  beam_gen    [N_BEAM];
  logic        [   STATE_W-1:0] expect_data [ LANES] [READ_DELAY];
  logic                         expect_def  [ LANES] [READ_DELAY];
  logic        [READ_DELAY-1:0] expect_valid[ LANES];
  logic        [     LANES-1:0] rd_acc;
  logic        [     LANES-1:0] wr_acc;
  integer                       stall_run;

  initial begin
    for (int b = 0; b < N_BEAM; b++) begin
      beam_gen[b] = 1;
      for (int w = 0; w < WORDS; w++) shadow_gen[b][w] = 0;
    end
  end

  assign rd_acc = eng_sm_rd_valid & {LANES{!sm_rd_stall}};
  assign wr_acc = eng_sm_wr_valid & sm_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) expect_valid[l] <= '0;
      for (int b = 0; b < N_BEAM; b++) beam_gen[b] <= beam_gen[b] + 1;
      stall_run <= 0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        int beam;
        int word;
        beam = int'(eng_sm_rd_beam[l*BEAM_W+:BEAM_W]);
        word = int'(eng_sm_rd_addr[l*SM_ADDR_W+:SM_ADDR_W]);
        expect_valid[l] <= {expect_valid[l][READ_DELAY-2:0], rd_acc[l]};
        for (int k = READ_DELAY - 1; k > 0; k--) begin
          expect_data[l][k] <= expect_data[l][k-1];
          expect_def[l][k]  <= expect_def[l][k-1];
        end
        if (rd_acc[l] && word < WORDS) begin
          expect_data[l][0] <= shadow_data[beam][word];
          expect_def[l][0]  <= shadow_gen[beam][word] == beam_gen[beam];
        end else begin
          expect_def[l][0] <= 1'b0;
        end
      end
      // writes in lane order, after the reads of the cycle
      for (int l = 0; l < LANES; l++) begin
        int beam;
        int word;
        beam = int'(eng_sm_wr_beam[l*BEAM_W+:BEAM_W]);
        word = int'(eng_sm_wr_addr[l*SM_ADDR_W+:SM_ADDR_W]);
        if (wr_acc[l] && word < WORDS) begin
          shadow_data[beam][word] <= eng_sm_wr_data[l*STATE_W+:STATE_W];
          shadow_gen[beam][word]  <= beam_gen[beam];
        end
      end
      for (int b = 0; b < N_BEAM; b++) begin
        if (eng_sm_sleep[b]) beam_gen[b] <= beam_gen[b] + 1;
      end
      stall_run <= sm_rd_stall ? stall_run + 1 : 0;
    end
  end

  // ==========================================================================
  // Interface
  // ==========================================================================
  // Armed from the first reset
  logic reset_seen;
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .armed     (armed)
  );

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> sm_rd_stall && (sm_wr_ready == '0));

  a_stall_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({sm_rd_stall, sm_wr_ready}));

  a_stall_bounded :
  assert property (@(posedge clk) disable iff (!armed) stall_run <= STALL_MAX);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      a_return_delay :
      assert property (@(posedge clk) disable iff (!armed)
          sm_rd_data_valid[lane] == expect_valid[lane][READ_DELAY-1]);

      a_return_data :
      assert property (@(posedge clk) disable iff (!armed)
          sm_rd_data_valid[lane] && expect_def[lane][READ_DELAY-1] |->
          sm_rd_data[lane*STATE_W+:STATE_W] == expect_data[lane][READ_DELAY-1]);

      a_rd_addr_range :
      assert property (@(posedge clk) disable iff (!armed)
          eng_sm_rd_valid[lane] |-> int'(eng_sm_rd_addr[lane*SM_ADDR_W+:SM_ADDR_W]) < WORDS);

      a_wr_addr_range :
      assert property (@(posedge clk) disable iff (!armed)
          eng_sm_wr_valid[lane] |-> int'(eng_sm_wr_addr[lane*SM_ADDR_W+:SM_ADDR_W]) < WORDS);

      a_rd_awake :
      assert property (@(posedge clk) disable iff (!armed)
          eng_sm_rd_valid[lane] |-> !eng_sm_sleep[eng_sm_rd_beam[lane*BEAM_W+:BEAM_W]]);

      a_wr_awake :
      assert property (@(posedge clk) disable iff (!armed)
          eng_sm_wr_valid[lane] |-> !eng_sm_sleep[eng_sm_wr_beam[lane*BEAM_W+:BEAM_W]]);
    end
  endgenerate

  // ==========================================================================
  // Bank invariants
  // ==========================================================================
  genvar bank;
  genvar other;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_bank_chk
      a_read_backlog :
      assert property (@(posedge clk) disable iff (!armed)
          int'(g_bank[bank].u_bank.rq_count) <= RQ_LIMIT);

      a_write_buffer :
      assert property (@(posedge clk) disable iff (!armed)
          int'(g_bank[bank].u_bank.wb_count) <= WB_DEPTH);

      a_forward_window :
      assert property (@(posedge clk) disable iff (!armed)
          g_bank[bank].u_bank.rd_issue_s1 |->
          g_bank[bank].u_bank.older_count_s1 <= g_bank[bank].u_bank.wb_count);
    end
  endgenerate

  // ==========================================================================
  // Bank returns
  // ==========================================================================
  // Bit age of held[bank][lane] is a read of that lane that the bank
  // accepted age cycles ago and has not returned. The age of a return is
  // found from its slot and the checker's own tick.
  logic [    TICK_W-1:0] tick;
  logic [READ_DELAY-1:0] held    [BANKS][LANES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick <= '0;
    else tick <= tick + 1'b1;
  end

  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_held
      logic [TICK_W-1:0] ret_age;
      logic [LANE_W-1:0] ret_lane;
      logic              ret_valid;

      assign ret_valid = g_bank[bank].u_bank.smb_ret_valid_sr;
      assign ret_lane  = g_bank[bank].u_bank.smb_ret_lane_sr;
      assign ret_age   = tick - g_bank[bank].u_bank.smb_ret_slot_sr;

      always @(posedge clk or negedge rst_n) begin
        for (int l = 0; l < LANES; l++) begin
          if (!rst_n) begin
            held[bank][l] <= '0;
          end else begin
            for (int a = 2; a < READ_DELAY; a++) begin
              held[bank][l][a] <= held[bank][l][a-1] &&
                  !(ret_valid && int'(ret_lane) == l && int'(ret_age) == a - 1);
            end
            held[bank][l][1] <= g_bank[bank].u_bank.sm_rd_valid_s0[l];
            held[bank][l][0] <= 1'b0;
          end
        end
      end

      a_return_owner :
      assert property (@(posedge clk) disable iff (!armed)
          ret_valid |-> int'(ret_age) >= FIRST_AGE && int'(ret_age) < READ_DELAY &&
          held[bank][ret_lane][ret_age]);

      for (lane = 0; lane < LANES; lane++) begin : g_deadline
        a_return_deadline :
        assert property (@(posedge clk) disable iff (!armed)
            held[bank][lane][READ_DELAY-1] |->
            ret_valid && int'(ret_lane) == lane && int'(ret_age) == READ_DELAY - 1);
      end
    end
  endgenerate

  // ==========================================================================
  // Address map
  // ==========================================================================
  // Two read lanes with different words never meet on one bank and row
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_hash_chk
      for (other = lane + 1; other < LANES; other++) begin : g_other
        a_hash_distinct :
        assert property (@(posedge clk) disable iff (!armed)
            eng_sm_rd_addr[lane*SM_ADDR_W+:SM_ADDR_W] !=
            eng_sm_rd_addr[other*SM_ADDR_W+:SM_ADDR_W] |->
            {g_hash[lane].u_rd_hash.bank, g_hash[lane].u_rd_hash.row} !=
            {g_hash[other].u_rd_hash.bank, g_hash[other].u_rd_hash.row});
      end
    end
  endgenerate

  // ==========================================================================
  // Return slots
  // ==========================================================================
  // A lane and slot pair names one read in flight, so no two banks return
  // to the same slot in one cycle.
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_slot_chk
      for (other = bank + 1; other < BANKS; other++) begin : g_other
        a_return_slot_once :
        assert property (@(posedge clk) disable iff (!armed)
            g_bank[bank].u_bank.smb_ret_valid_sr && g_bank[other].u_bank.smb_ret_valid_sr |->
            {g_bank[bank].u_bank.smb_ret_lane_sr, g_bank[bank].u_bank.smb_ret_slot_sr} !=
            {g_bank[other].u_bank.smb_ret_lane_sr, g_bank[other].u_bank.smb_ret_slot_sr});
      end
    end
  endgenerate

endmodule

bind ovf_state_mem ovf_state_mem_chk #(
    .N_BEAM       (N_BEAM),
    .N_CHAN       (N_CHAN),
    .N_DM         (N_DM),
    .STREAM_WORDS (STREAM_WORDS),
    .SM_LANES     (SM_LANES),
    .SM_BANKS     (SM_BANKS),
    .SM_READ_DELAY(SM_READ_DELAY),
    .SM_WBUF_DEPTH(SM_WBUF_DEPTH)
) u_state_mem_chk (
    .clk             (clk),
    .rst_n           (rst_n),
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
