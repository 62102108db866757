// ----------------------------------------------------------------------------
// ovf_state_mem_formal.sv: small state memory with proof properties
// ----------------------------------------------------------------------------
// One word is tracked by symbolic beam and address with a shadow of its
// latest accepted write, and one read of it by symbolic lane and start.
module ovf_state_mem_formal #(
    parameter integer N_BEAM       = 2,
    parameter integer STREAM_WORDS = 2,
    parameter integer LANES        = 2,
    parameter integer BANKS        = 4,
    parameter integer READ_DELAY   = 8,
    parameter integer WBUF_DEPTH   = 8,
    parameter integer CHECK_FLOW   = 1,
    parameter integer CHECK_DATA   = 1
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
    track_lane
);

  // ==========================================================================
  // Size
  // ==========================================================================
  localparam integer N_CHAN = 2;
  localparam integer N_DM = 2;

  `include "ovf_params.vh"

  localparam integer WORDS = N_RES * STREAM_WORDS;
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
  input wire track_lane;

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
  reg                 held_lane;

  always @(posedge clk) begin
    init      <= 1'b0;
    held_beam <= track_beam;
    held_addr <= track_addr;
    held_lane <= track_lane;
  end

  integer lane;

  always @* begin
    if (init) begin
      assume (!rst_n);
    end else begin
      assume (track_beam == held_beam);
      assume (track_addr == held_addr);
      assume (track_lane == held_lane);
    end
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
  reg [RUN_W-1:0] stall_run;

  wire track_hit = rd_acc[track_lane] &&
      (rd_beam[track_lane*BEAM_W+:BEAM_W] == track_beam) &&
      (rd_addr[track_lane*SM_ADDR_W+:SM_ADDR_W] == track_addr);

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_hist   <= {(LANES * READ_DELAY) {1'b0}};
      shadow_def <= 1'b0;
      track_busy <= 1'b0;
      track_age  <= {AGE_W{1'b0}};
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
      end else if (track_busy) begin
        track_age <= track_age + {{(AGE_W - 1) {1'b0}}, 1'b1};
        if (track_age == READ_DELAY[AGE_W-1:0]) begin
          track_busy <= 1'b0;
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
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init && rst_n) begin
      if (CHECK_FLOW != 0) begin
        // every accepted read returns once, exactly READ_DELAY cycles later
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          assert (rd_data_valid[lane] == acc_hist[lane*READ_DELAY+READ_DELAY-1]);
        end

        // the stall always clears
        assert (stall_run <= STALL_MAX[RUN_W-1:0]);
      end

      // the tracked read returns the latest write accepted before it
      if (CHECK_DATA != 0) begin
        if (track_busy && (track_age == READ_DELAY[AGE_W-1:0]) && track_def) begin
          assert (rd_data[track_lane*STATE_W+:STATE_W] == track_data);
        end
      end
    end
  end

endmodule
