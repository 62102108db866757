// ----------------------------------------------------------------------------
// ovf_state_bank_stub.sv: state-memory bank reduced to its return contract
// ----------------------------------------------------------------------------
// Stands in for ovf_state_bank in the slots proof. The outputs are left
// undriven and become free inputs (setundef -anyseq). The assumptions keep
// only what the bank proof shows: a bank returns each read it accepted
// exactly once, RAM_LATENCY + 1 to READ_DELAY - 1 cycles after acceptance,
// on its own lane and slot.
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

  localparam integer LANES = (SM_LANES > 0) ? SM_LANES : ENGINE_LANES;
  localparam integer BANKS = (SM_BANKS > 0) ? SM_BANKS : STATE_BANKS;
  localparam integer READ_DELAY = (SM_READ_DELAY > 0) ? SM_READ_DELAY : STATE_READ_DELAY;
  localparam integer HASH_W = $clog2(BANKS);
  localparam integer ROW_W = SM_ADDR_W - HASH_W;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer TICK_W = $clog2(READ_DELAY);
  localparam integer AGE_W = $clog2(READ_DELAY + 1);
  localparam integer RAM_LATENCY = 1 + STATE_IN_STAGES + STATE_OUT_STAGES;
  localparam integer FIRST_AGE = RAM_LATENCY + 1;
  localparam integer LAST_AGE = READ_DELAY - 1;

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
  // Free choices
  // ==========================================================================
  // ret_age names the read that the return belongs to
  wire [AGE_W-1:0] ret_age;

  // ==========================================================================
  // Reads held by the bank
  // ==========================================================================
  // Entry (lane, age) is a read of that lane accepted age cycles ago that has
  // not returned yet, with the slot it was given.
  reg [       LANES*READ_DELAY-1:0] held;
  reg [LANES*READ_DELAY*TICK_W-1:0] held_slot;

  always @(posedge clk or negedge rst_n) begin : b_held
    integer lane;
    integer age;
    if (!rst_n) begin
      held <= {(LANES * READ_DELAY) {1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        held[lane*READ_DELAY] <= 1'b0;
        held[lane*READ_DELAY+1] <= sm_rd_valid_s0[lane];
        for (age = 2; age < READ_DELAY; age = age + 1) begin
          held[lane*READ_DELAY+age] <= held[lane*READ_DELAY+age-1] &&
              !(smb_ret_valid_sr && (smb_ret_lane_sr == lane[LANE_W-1:0]) &&
                (ret_age == age[AGE_W-1:0] - 1'b1));
        end
      end
    end
  end

  always @(posedge clk) begin : b_held_slot
    integer lane;
    integer age;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      held_slot[(lane*READ_DELAY+1)*TICK_W+:TICK_W] <= sm_rd_slot_s0;
      for (age = 2; age < READ_DELAY; age = age + 1) begin
        held_slot[(lane*READ_DELAY+age)*TICK_W+:TICK_W] <=
            held_slot[(lane*READ_DELAY+age-1)*TICK_W+:TICK_W];
      end
    end
  end

  // ==========================================================================
  // Contract
  // ==========================================================================
  // entry named by the return, selected without an index past the end
  reg              ret_held;
  reg [TICK_W-1:0] ret_held_slot;

  always @* begin : b_pick
    integer lane;
    integer age;
    ret_held      = 1'b0;
    ret_held_slot = {TICK_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (age = FIRST_AGE; age <= LAST_AGE; age = age + 1) begin
        if ((smb_ret_lane_sr == lane[LANE_W-1:0]) && (ret_age == age[AGE_W-1:0])) begin
          ret_held      = held[lane*READ_DELAY+age];
          ret_held_slot = held_slot[(lane*READ_DELAY+age)*TICK_W+:TICK_W];
        end
      end
    end
  end

  always @* begin : b_contract
    integer lane;
    if (!rst_n) begin
      assume (!smb_ret_valid_sr);
    end
    if (smb_ret_valid_sr) begin
      assume (smb_ret_lane_sr < LANES);
      assume ((ret_age >= FIRST_AGE) && (ret_age <= LAST_AGE));
      assume (ret_held);
      assume (ret_held_slot == smb_ret_slot_sr);
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (rst_n && held[lane*READ_DELAY+LAST_AGE]) begin
        assume (smb_ret_valid_sr && (smb_ret_lane_sr == lane[LANE_W-1:0]) &&
                (ret_age == LAST_AGE[AGE_W-1:0]));
      end
    end
  end

endmodule
