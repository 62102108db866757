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
  // An asynchronous reset that starts low gives the unit no reset edge in
  // simulation, so its flops clear only at the first clock edge. That edge
  // is skipped by the reset checks.
  logic armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) armed && !rst_n |-> sm_rd_stall && (sm_wr_ready == '0));

  a_stall_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sm_rd_stall, sm_wr_ready}));

  a_stall_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) stall_run <= STALL_MAX);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      a_return_delay :
      assert property (@(posedge clk) disable iff (!rst_n)
          sm_rd_data_valid[lane] == expect_valid[lane][READ_DELAY-1]);

      a_return_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          sm_rd_data_valid[lane] && expect_def[lane][READ_DELAY-1] |->
          sm_rd_data[lane*STATE_W+:STATE_W] == expect_data[lane][READ_DELAY-1]);

      a_rd_addr_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_sm_rd_valid[lane] |-> int'(eng_sm_rd_addr[lane*SM_ADDR_W+:SM_ADDR_W]) < WORDS);

      a_wr_addr_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_sm_wr_valid[lane] |-> int'(eng_sm_wr_addr[lane*SM_ADDR_W+:SM_ADDR_W]) < WORDS);

      a_rd_awake :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_sm_rd_valid[lane] |-> !eng_sm_sleep[eng_sm_rd_beam[lane*BEAM_W+:BEAM_W]]);

      a_wr_awake :
      assert property (@(posedge clk) disable iff (!rst_n)
          eng_sm_wr_valid[lane] |-> !eng_sm_sleep[eng_sm_wr_beam[lane*BEAM_W+:BEAM_W]]);
    end
  endgenerate

  // ==========================================================================
  // Bank invariants
  // ==========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_bank_chk
      a_read_backlog :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(g_bank[bank].u_bank.rq_count) <= RQ_LIMIT);

      a_write_buffer :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(g_bank[bank].u_bank.wb_count) <= WB_DEPTH);

      a_forward_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_bank[bank].u_bank.rd_issue_s1 |->
          g_bank[bank].u_bank.older_count_s1 <= g_bank[bank].u_bank.wb_count);
    end
  endgenerate

  // ==========================================================================
  // Return slots
  // ==========================================================================
  // A lane and slot pair names one read in flight, so no two banks return
  // to the same slot in one cycle.
  genvar other;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_slot_chk
      for (other = bank + 1; other < BANKS; other++) begin : g_other
        a_return_slot_once :
        assert property (@(posedge clk) disable iff (!rst_n)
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
