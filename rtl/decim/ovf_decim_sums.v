// ----------------------------------------------------------------------------
// ovf_decim_sums.v: running sums, requantization and job-buffer words
// ----------------------------------------------------------------------------
module ovf_decim_sums #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    test_en,
    res_en_act,
    beat_take,
    beat_sample,
    beat_mark,
    beat_beam,
    beat_chan,
    beat_q,
    beat_fresh,
    beat_wmask,
    beat_slots,
    valid_d3,
    mark_d3,
    hold_busy,
    dec_jb_valid,
    dec_jb_slot,
    dec_jb_beam,
    dec_jb_word,
    dec_jb_data
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer WORD_CHANS = 16;
  localparam integer JB_W = Q_W * WORD_CHANS;
  localparam integer JB_WORD_W = CHAN_W - 4;
  localparam integer ACC_W = 4 * Q_W + 10;
  localparam integer RAM_DEPTH = N_BEAM * N_CHAN / 2;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam integer SLOTS_W = N_RES * SLOT_W;

  localparam signed [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam signed [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input test_en;
  input [N_RES-1:0] res_en_act;
  input beat_take;
  input beat_sample;
  input beat_mark;
  input [BEAM_W-1:0] beat_beam;
  input [CHAN_W-1:0] beat_chan;
  input [Q_W-1:0] beat_q;
  // x1 keeps no running sum, so its fresh bit is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input [N_RES-1:0] beat_fresh;
  /* verilator lint_on UNUSEDSIGNAL */
  input [N_RES-1:0] beat_wmask;
  input [SLOTS_W-1:0] beat_slots;
  output reg valid_d3;
  output reg mark_d3;
  output hold_busy;
  output reg dec_jb_valid;
  output reg [SLOT_W-1:0] dec_jb_slot;
  output reg [BEAM_W-1:0] dec_jb_beam;
  output reg [CHAN_W-5:0] dec_jb_word;
  output reg [63:0] dec_jb_data;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // width and position of the r-th running sum in a RAM word (r = 1 to 4)
  function integer acc_width;
    input integer res;
    begin
      acc_width = Q_W + res;
    end
  endfunction

  function integer acc_lsb;
    input integer res;
    begin
      acc_lsb = (res - 1) * Q_W + ((res - 1) * res) / 2;
    end
  endfunction

  genvar res_gen;

  // ==========================================================================
  // Running sums RAM, two banks by channel parity
  // ==========================================================================
  // Consecutive samples alternate banks. A write that meets a read on its
  // bank waits one cycle in the bank's hold register, and a beam and channel
  // return only once per round, long after their write-back.
  wire                  rd_bank_d0 = beat_chan[0];
  wire [RAM_ADDR_W-1:0] rd_addr_d0 = {beat_beam, beat_chan[CHAN_W-1:1]};

  reg                   wr_en_d2;
  reg                   wr_bank_d2;
  reg  [RAM_ADDR_W-1:0] wr_addr_d2;
  wire [     ACC_W-1:0] wr_data_d2;

  reg  [           1:0] hold_wr_valid;
  reg  [RAM_ADDR_W-1:0] hold_wr_addr                                    [0:1];
  reg  [     ACC_W-1:0] hold_wr_data                                    [0:1];
  wire [     ACC_W-1:0] ram_rdata                                       [0:1];
  wire [           1:0] ram_rd;
  wire [           1:0] ram_wr;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      assign ram_rd[bank] = beat_sample & (rd_bank_d0 == bank);
      assign ram_wr[bank] = wr_en_d2 & (wr_bank_d2 == bank);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) hold_wr_valid[bank] <= 1'b0;
        else hold_wr_valid[bank] <= ram_rd[bank] & ram_wr[bank];
      end

      always @(posedge clk) begin
        if (ram_rd[bank] && ram_wr[bank]) begin
          hold_wr_addr[bank] <= wr_addr_d2;
          hold_wr_data[bank] <= wr_data_d2;
        end
      end

      ovf_sram_sp #(
          .WIDTH(ACC_W),
          .DEPTH(RAM_DEPTH)
      ) u_sum_ram (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (ram_rd[bank] | ram_wr[bank] | hold_wr_valid[bank]),
          .we   (~ram_rd[bank] & (ram_wr[bank] | hold_wr_valid[bank])),
          .addr (ram_rd[bank] ? rd_addr_d0 : hold_wr_valid[bank] ? hold_wr_addr[bank] : wr_addr_d2),
          .wdata(hold_wr_valid[bank] ? hold_wr_data[bank] : wr_data_d2),
          .rdata(ram_rdata[bank])
      );
    end
  endgenerate

  // ==========================================================================
  // Stage d1: running sums
  // ==========================================================================
  reg               valid_d1;
  reg               mark_d1;
  reg [ BEAM_W-1:0] beam_d1;
  reg [ CHAN_W-1:0] chan_d1;
  reg [    Q_W-1:0] q_d1;
  // x1 keeps no running sum, so its fresh bit is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [  N_RES-1:0] fresh_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [  N_RES-1:0] wmask_d1;
  reg [SLOTS_W-1:0] slots_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      wmask_d1 <= {N_RES{1'b0}};
    end else begin
      valid_d1 <= beat_take;
      wmask_d1 <= beat_sample ? beat_wmask : {N_RES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      mark_d1  <= beat_mark;
      beam_d1  <= beat_beam;
      chan_d1  <= beat_chan;
      q_d1     <= beat_q;
      fresh_d1 <= beat_fresh;
      slots_d1 <= beat_slots;
    end
  end

  wire [ACC_W-1:0] word_d1 = ram_rdata[chan_d1[0]];
  wire [ACC_W-1:0] sums_d1;

  generate
    for (res_gen = 1; res_gen < N_RES; res_gen = res_gen + 1) begin : g_sum
      localparam integer WIDTH = acc_width(res_gen);
      localparam integer LSB = acc_lsb(res_gen);
      wire [WIDTH-1:0] previous = fresh_d1[res_gen] ? {WIDTH{1'b0}} : word_d1[LSB+:WIDTH];
      wire [WIDTH-1:0] sample_ext = {{res_gen{q_d1[Q_W-1]}}, q_d1};
      assign sums_d1[LSB+:WIDTH] = previous + sample_ext;
    end
  endgenerate

  // ==========================================================================
  // Stage d2: write-back and requantization
  // ==========================================================================
  reg               valid_d2;
  reg               mark_d2;
  reg [ BEAM_W-1:0] beam_d2;
  reg [ CHAN_W-1:0] chan_d2;
  reg [    Q_W-1:0] q_d2;
  reg [  ACC_W-1:0] sums_d2;
  reg [  N_RES-1:0] wmask_d2;
  reg [SLOTS_W-1:0] slots_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2 <= 1'b0;
      wr_en_d2 <= 1'b0;
      wmask_d2 <= {N_RES{1'b0}};
    end else begin
      valid_d2 <= valid_d1;
      wr_en_d2 <= valid_d1 & ~mark_d1;
      wmask_d2 <= wmask_d1;
    end
  end

  always @(posedge clk) begin
    if (valid_d1) begin
      mark_d2    <= mark_d1;
      beam_d2    <= beam_d1;
      chan_d2    <= chan_d1;
      q_d2       <= q_d1;
      sums_d2    <= sums_d1;
      slots_d2   <= slots_d1;
      wr_bank_d2 <= chan_d1[0];
      wr_addr_d2 <= {beam_d1, chan_d1[CHAN_W-1:1]};
    end
  end

  assign wr_data_d2 = sums_d2;

  wire [N_RES*Q_W-1:0] qres_d2;
  assign qres_d2[Q_W-1:0] = q_d2;

  generate
    for (res_gen = 1; res_gen < N_RES; res_gen = res_gen + 1) begin : g_requant
      localparam integer WIDTH = acc_width(res_gen);
      localparam integer LSB = acc_lsb(res_gen);
      localparam integer GAIN = (res_gen % 2 == 1) ? 181 : 128;
      localparam integer FRAC = 8 + (res_gen - 1) / 2;
      localparam integer PROD_W = WIDTH + 9;
      localparam integer ROUND = 1 << (FRAC - 1);
      localparam signed [PROD_W-1:0] GAIN_TERM = GAIN[PROD_W-1:0];
      localparam signed [PROD_W-1:0] ROUND_TERM = ROUND[PROD_W-1:0];
      wire [WIDTH-1:0] sum_field = sums_d2[LSB+:WIDTH];
      wire signed [PROD_W-1:0] sum_ext = {{(PROD_W - WIDTH) {sum_field[WIDTH-1]}}, sum_field};
      // Halves round away from zero. The gain is positive, so the sum's sign
      // is the product's.
      wire signed [PROD_W-1:0] half = ROUND_TERM - {{(PROD_W - 1) {1'b0}}, sum_field[WIDTH-1]};
      wire signed [PROD_W-1:0] scaled = (sum_ext * GAIN_TERM + half) >>> FRAC;
      assign qres_d2[res_gen*Q_W+:Q_W] = (scaled > $signed(
          {{(PROD_W - Q_W) {1'b0}}, Q_MAX}
      )) ? Q_MAX : (scaled < $signed(
          {{(PROD_W - Q_W) {1'b1}}, Q_MIN}
      )) ? Q_MIN : scaled[Q_W-1:0];
    end
  endgenerate

  // ==========================================================================
  // Stage d3: staging of job-buffer words per resolution
  // ==========================================================================
  reg [   BEAM_W-1:0] beam_d3;
  reg [   CHAN_W-1:0] chan_d3;
  reg [N_RES*Q_W-1:0] qres_d3;
  reg [    N_RES-1:0] wmask_d3;
  reg [  SLOTS_W-1:0] slots_d3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3 <= 1'b0;
      wmask_d3 <= {N_RES{1'b0}};
    end else begin
      valid_d3 <= valid_d2;
      wmask_d3 <= wmask_d2;
    end
  end

  always @(posedge clk) begin
    if (valid_d2) begin
      mark_d3  <= mark_d2;
      beam_d3  <= beam_d2;
      chan_d3  <= chan_d2;
      qres_d3  <= qres_d2;
      slots_d3 <= slots_d2;
    end
  end

  wire [          N_RES-1:0] hold_valid;
  wire [          N_RES-1:0] hold_pick;
  wire [     N_RES*JB_W-1:0] hold_data;
  wire [        SLOTS_W-1:0] hold_slot;
  wire [   N_RES*BEAM_W-1:0] hold_beam;
  wire [N_RES*JB_WORD_W-1:0] hold_word;
  wire [          N_RES-1:0] gate_en = res_en_act | wmask_d1 | wmask_d2 | wmask_d3 | hold_valid;

  wire [                3:0] lane_d3 = chan_d3[3:0];
  wire                       word_end_d3 = lane_d3 == 4'd15;

  generate
    for (res_gen = 0; res_gen < N_RES; res_gen = res_gen + 1) begin : g_stage
      wire                 gclk;
      // The last lane goes straight to the hold word.
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [     JB_W-1:0] stage_word;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [     JB_W-1:0] hold_word_data;
      reg                  hold_flag;
      reg  [   SLOT_W-1:0] hold_slot_reg;
      reg  [   BEAM_W-1:0] hold_beam_reg;
      reg  [JB_WORD_W-1:0] hold_word_reg;
      wire                 stage_write = valid_d3 & wmask_d3[res_gen];
      wire [      Q_W-1:0] q_in = qres_d3[res_gen*Q_W+:Q_W];

      ovf_clock_gate u_gate (
          .clk    (clk),
          .en     (gate_en[res_gen]),
          .test_en(test_en),
          .gclk   (gclk)
      );

      always @(posedge gclk) begin
        if (stage_write) stage_word[lane_d3*Q_W+:Q_W] <= q_in;
        if (stage_write && word_end_d3) begin
          hold_word_data <= {q_in, stage_word[JB_W-Q_W-1:0]};
          hold_slot_reg  <= slots_d3[res_gen*SLOT_W+:SLOT_W];
          hold_beam_reg  <= beam_d3;
          hold_word_reg  <= chan_d3[CHAN_W-1:4];
        end
      end

      always @(posedge gclk or negedge rst_n) begin
        if (!rst_n) hold_flag <= 1'b0;
        else if (stage_write && word_end_d3) hold_flag <= 1'b1;
        else if (hold_pick[res_gen]) hold_flag <= 1'b0;
      end

      assign hold_valid[res_gen] = hold_flag;
      assign hold_data[res_gen*JB_W+:JB_W] = hold_word_data;
      assign hold_slot[res_gen*SLOT_W+:SLOT_W] = hold_slot_reg;
      assign hold_beam[res_gen*BEAM_W+:BEAM_W] = hold_beam_reg;
      assign hold_word[res_gen*JB_WORD_W+:JB_WORD_W] = hold_word_reg;

      if (res_gen == 0) begin : g_first
        assign hold_pick[res_gen] = hold_flag;
      end else begin : g_next
        assign hold_pick[res_gen] = hold_flag & ~|hold_valid[res_gen-1:0];
      end
    end
  endgenerate

  assign hold_busy = |hold_valid;

  // ==========================================================================
  // Job-buffer write port
  // ==========================================================================
  reg [JB_W-1:0] pick_data;
  reg [SLOT_W-1:0] pick_slot;
  reg [BEAM_W-1:0] pick_beam;
  reg [JB_WORD_W-1:0] pick_word;

  always @(*) begin : b_pick
    integer res_index;
    pick_data = {JB_W{1'b0}};
    pick_slot = {SLOT_W{1'b0}};
    pick_beam = {BEAM_W{1'b0}};
    pick_word = {JB_WORD_W{1'b0}};
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1) begin
      if (hold_pick[res_index]) begin
        pick_data = hold_data[res_index*JB_W+:JB_W];
        pick_slot = hold_slot[res_index*SLOT_W+:SLOT_W];
        pick_beam = hold_beam[res_index*BEAM_W+:BEAM_W];
        pick_word = hold_word[res_index*JB_WORD_W+:JB_WORD_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_jb_valid <= 1'b0;
    else dec_jb_valid <= hold_busy;
  end

  always @(posedge clk) begin
    if (hold_busy) begin
      dec_jb_slot <= pick_slot;
      dec_jb_beam <= pick_beam;
      dec_jb_word <= pick_word;
      dec_jb_data <= pick_data;
    end
  end

endmodule
