// ----------------------------------------------------------------------------
// ovf_dd_lane.v: one engine lane, addresses, read wait and add
// ----------------------------------------------------------------------------
module ovf_dd_lane #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    adv,
    s1_valid,
    s1_mark,
    s1_plan,
    s1_beam,
    s1_res,
    s1_step,
    s1_cur,
    s1_err,
    jb_data,
    rd_valid,
    rd_beam,
    rd_addr,
    rd_data,
    wb_valid,
    wb_mark,
    wb_dst,
    wb_beam,
    wb_value,
    wb_addr,
    wb_wr_ok,
    wb_writer,
    wb_err,
    busy
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer OP_W = 62;
  localparam integer SLOT_W_R = STEP_W;
  localparam integer BASE_W = ((SM_ADDR_W > PLAN_BASE_W) ? SM_ADDR_W : PLAN_BASE_W) + 1;
  localparam integer DELAY = STATE_READ_DELAY;
  localparam integer K3_MAX = PLAN_LAG_W - 1;
  localparam integer CHAN_LAST = N_CHAN - 1;
  localparam [3:0] LEN_K_MAX = PLAN_LAG_W[3:0];
  localparam [3:0] LEN_K3_MAX = K3_MAX[3:0];
  localparam [PLAN_BASE_W+1:0] REGION_TOP = STREAM_WORDS[PLAN_BASE_W+1:0];
  localparam [9:0] CHAN_LIMIT = CHAN_LAST[9:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire s1_valid;
  input wire s1_mark;
  input wire [OP_W-1:0] s1_plan;
  input wire [BEAM_W-1:0] s1_beam;
  input wire [RES_W-1:0] s1_res;
  input wire [STEP_W-1:0] s1_step;
  input wire [STATE_W-1:0] s1_cur;
  input wire s1_err;
  input wire [63:0] jb_data;
  output wire rd_valid;
  output wire [BEAM_W-1:0] rd_beam;
  output wire [SM_ADDR_W-1:0] rd_addr;
  input wire [STATE_W-1:0] rd_data;
  output reg wb_valid;
  output reg wb_mark;
  output reg [1:0] wb_dst;
  output reg [BEAM_W-1:0] wb_beam;
  output reg [STATE_W-1:0] wb_value;
  output reg [SM_ADDR_W-1:0] wb_addr;
  output reg wb_wr_ok;
  output reg wb_writer;
  output reg [1:0] wb_err;
  output wire busy;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // q mod 3, from the digits of q in base 4
  function [1:0] mod3;
    input [STEP_W-1:0] q;
    reg [4:0] digits;
    reg [2:0] folded;
    integer pair;
    begin
      digits = 5'd0;
      for (pair = 0; pair < STEP_W / 2; pair = pair + 1) begin
        digits = digits + {3'd0, q[2*pair+:2]};
      end
      folded = {1'b0, digits[1:0]} + {1'b0, digits[3:2]} + {2'd0, digits[4]};
      case (folded)
        3'd0, 3'd3, 3'd6: mod3 = 2'd0;
        3'd1, 3'd4, 3'd7: mod3 = 2'd1;
        default:          mod3 = 2'd2;
      endcase
    end
  endfunction

  // u mod length for a ring length code, u below 3 x 2^10
  function [SLOT_W_R-1:0] ring_slot;
    input [STEP_W-1:0] u;
    input [PLAN_LEN_W-1:0] code;
    reg [STEP_W-1:0] mask;
    reg [STEP_W-1:0] high;
    begin
      mask = ~({STEP_W{1'b1}} << code[3:0]);
      if (code[4]) begin
        high      = {{(STEP_W - 2) {1'b0}}, mod3(u >> code[3:0])} << code[3:0];
        ring_slot = high | (u & mask);
      end else begin
        ring_slot = u & mask;
      end
    end
  endfunction

  // the ring lies in the stream region and its length fits the step counter
  function in_region;
    input [PLAN_BASE_W-1:0] base;
    input [PLAN_LEN_W-1:0] code;
    reg [PLAN_BASE_W+1:0] top;
    reg                   code_ok;
    begin
      code_ok = code[4] ? (code[3:0] <= LEN_K3_MAX) : (code[3:0] <= LEN_K_MAX);
      top = {2'b00, base} + ({{(PLAN_BASE_W) {1'b0}}, code[4], 1'b1} << code[3:0]);
      in_region = code_ok && (top <= REGION_TOP);
    end
  endfunction

  function [BASE_W-1:0] res_base;
    input [RES_W-1:0] res;
    begin
      res_base = {{(BASE_W - RES_W) {1'b0}}, res} * STREAM_WORDS[BASE_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================
  wire                       ln_kind_add;
  wire [                1:0] ln_dst;
  wire [    PLAN_BASE_W-1:0] ln_rd_base;
  wire [     PLAN_LEN_W-1:0] ln_rd_len;
  wire [     PLAN_LAG_W-1:0] ln_lag;
  wire [    PLAN_BASE_W-1:0] ln_wr_base;
  wire [     PLAN_LEN_W-1:0] ln_wr_len;
  wire                       ln_res_ok;
  wire [                9:0] ln_chan;
  wire [                3:0] ln_nibble;
  wire [           STEP_W:0] ln_back;

  // stage 2
  reg                        ln_valid_s2;
  reg                        ln_mark_s2;
  reg  [                1:0] ln_dst_s2;
  reg  [         BEAM_W-1:0] ln_beam_s2;
  reg  [        STATE_W-1:0] ln_cur_s2;
  reg                        ln_rd_ok_s2;
  reg  [         STEP_W-1:0] ln_rd_u_s2;
  reg  [     PLAN_LEN_W-1:0] ln_rd_len_s2;
  reg  [         BASE_W-1:0] ln_rd_base_s2;
  reg                        ln_wr_ok_s2;
  reg                        ln_writer_s2;
  reg  [         STEP_W-1:0] ln_step_s2;
  reg  [     PLAN_LEN_W-1:0] ln_wr_len_s2;
  reg  [         BASE_W-1:0] ln_wr_base_s2;
  reg  [                1:0] ln_err_s2;

  // stage 3
  reg                        ln_valid_s3;
  reg                        ln_mark_s3;
  reg  [                1:0] ln_dst_s3;
  reg  [         BEAM_W-1:0] ln_beam_s3;
  reg  [        STATE_W-1:0] ln_cur_s3;
  reg                        ln_rd_ok_s3;
  reg  [       SLOT_W_R-1:0] ln_rd_slot_s3;
  reg                        ln_wr_ok_s3;
  reg                        ln_writer_s3;
  reg  [       SLOT_W_R-1:0] ln_wr_slot_s3;
  // Bases past the state region are refused by the region check, so only
  // the address bits of a base are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [         BASE_W-1:0] ln_rd_base_s3;
  reg  [         BASE_W-1:0] ln_wr_base_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [                1:0] ln_err_s3;

  // stage 4, the read request
  reg                        ln_valid_s4;
  reg                        ln_mark_s4;
  reg  [                1:0] ln_dst_s4;
  reg  [         BEAM_W-1:0] ln_beam_s4;
  reg  [        STATE_W-1:0] ln_cur_s4;
  reg                        ln_rd_ok_s4;
  reg  [      SM_ADDR_W-1:0] ln_rd_addr_s4;
  reg                        ln_wr_ok_s4;
  reg                        ln_writer_s4;
  reg  [      SM_ADDR_W-1:0] ln_wr_addr_s4;
  reg  [                1:0] ln_err_s4;

  // read wait
  reg  [          DELAY-1:0] ln_valid_d;
  reg  [          DELAY-1:0] ln_mark_d;
  reg  [        2*DELAY-1:0] ln_dst_d;
  reg  [   BEAM_W*DELAY-1:0] ln_beam_d;
  reg  [  STATE_W*DELAY-1:0] ln_cur_d;
  reg  [          DELAY-1:0] ln_rd_ok_d;
  reg  [SM_ADDR_W*DELAY-1:0] ln_addr_d;
  reg  [          DELAY-1:0] ln_wr_ok_d;
  reg  [          DELAY-1:0] ln_writer_d;
  reg  [        2*DELAY-1:0] ln_err_d;

  wire [        STATE_W-1:0] ln_delayed;

  // ==========================================================================
  // Entry fields
  // ==========================================================================
  assign ln_kind_add = (s1_plan[PE_KIND] == PE_KIND_ADD);
  assign ln_dst      = s1_plan[PE_DST_LSB+:2];
  assign ln_rd_base  = s1_plan[PE_RD_BASE_LSB+:PLAN_BASE_W];
  assign ln_rd_len   = s1_plan[PE_RD_LEN_LSB+:PLAN_LEN_W];
  assign ln_lag      = s1_plan[PE_LAG_LSB+:PLAN_LAG_W];
  assign ln_wr_base  = s1_plan[PE_WR_BASE_LSB+:PLAN_BASE_W];
  assign ln_wr_len   = s1_plan[PE_WR_LEN_LSB+:PLAN_LEN_W];
  assign ln_res_ok   = ({{(32 - RES_W) {1'b0}}, s1_res} < N_RES);
  assign ln_chan     = s1_plan[PE_RD_BASE_LSB+:10];
  assign ln_nibble   = jb_data[ln_chan[3:0]*4+:4];
  assign ln_back     = {1'b0, s1_step} - {{(STEP_W + 1 - PLAN_LAG_W) {1'b0}}, ln_lag};

  // ==========================================================================
  // Stage 2: operands, ring checks and step differences
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_valid_s2 <= 1'b0;
    end else if (adv) begin
      ln_valid_s2 <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      ln_mark_s2 <= s1_mark;
      ln_dst_s2  <= ln_dst;
      ln_beam_s2 <= s1_beam;
      if (s1_mark) begin
        ln_cur_s2 <= {STATE_W{1'b0}};
      end else if (!ln_kind_add) begin
        // A channel outside the spectrum moves zero. The test is constant at
        // the chip size, where the field holds exactly the channels.
        /* verilator lint_off CMPCONST */
        if (ln_chan <= CHAN_LIMIT) begin
          /* verilator lint_on CMPCONST */
          ln_cur_s2 <= {{(STATE_W - 4) {ln_nibble[3]}}, ln_nibble};
        end else begin
          ln_cur_s2 <= {STATE_W{1'b0}};
        end
      end else begin
        ln_cur_s2 <= s1_cur;
      end
      ln_rd_ok_s2 <= !s1_mark && ln_kind_add && ln_res_ok && in_region(ln_rd_base, ln_rd_len);
      ln_rd_u_s2    <= ln_back[STEP_W] ? ln_back[STEP_W-1:0] + STEP_WRAP[STEP_W-1:0] :
          ln_back[STEP_W-1:0];
      ln_rd_len_s2 <= ln_rd_len;
      ln_rd_base_s2 <= res_base(s1_res) + {{(BASE_W - PLAN_BASE_W) {1'b0}}, ln_rd_base};
      ln_wr_ok_s2 <= !s1_mark && (ln_dst == PE_DST_RING) && ln_res_ok && in_region(
          ln_wr_base, ln_wr_len
      );
      ln_writer_s2 <= !s1_mark && ((ln_dst == PE_DST_RING) || (ln_dst == PE_DST_FIFO));
      ln_step_s2 <= s1_step;
      ln_wr_len_s2 <= ln_wr_len;
      if (ln_dst == PE_DST_TRIAL) begin
        ln_wr_base_s2 <= {{(BASE_W - PLAN_BASE_W) {1'b0}}, ln_wr_base};
      end else begin
        ln_wr_base_s2 <= res_base(s1_res) + {{(BASE_W - PLAN_BASE_W) {1'b0}}, ln_wr_base};
      end
      ln_err_s2 <= {1'b0, s1_err} + {1'b0, !s1_mark && ln_kind_add && !(ln_res_ok && in_region(
          ln_rd_base, ln_rd_len
      ))} + {1'b0, !s1_mark && (ln_dst == PE_DST_RING) && !(ln_res_ok && in_region(
          ln_wr_base, ln_wr_len
      ))};
    end
  end

  // ==========================================================================
  // Stage 3: ring slots
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_valid_s3 <= 1'b0;
    end else if (adv) begin
      ln_valid_s3 <= ln_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      ln_mark_s3 <= ln_mark_s2;
      ln_dst_s3 <= ln_dst_s2;
      ln_beam_s3 <= ln_beam_s2;
      ln_cur_s3 <= ln_cur_s2;
      ln_rd_ok_s3 <= ln_rd_ok_s2;
      ln_rd_slot_s3 <= ring_slot(ln_rd_u_s2, ln_rd_len_s2);
      ln_rd_base_s3 <= ln_rd_base_s2;
      ln_wr_ok_s3 <= ln_wr_ok_s2;
      ln_writer_s3 <= ln_writer_s2;
      ln_wr_slot_s3 <= (ln_dst_s2 == PE_DST_RING) ? ring_slot(
          ln_step_s2, ln_wr_len_s2
      ) : {SLOT_W_R{1'b0}};
      ln_wr_base_s3 <= ln_wr_base_s2;
      ln_err_s3 <= ln_err_s2;
    end
  end

  // ==========================================================================
  // Stage 4: addresses
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_valid_s4 <= 1'b0;
      ln_rd_ok_s4 <= 1'b0;
    end else if (adv) begin
      ln_valid_s4 <= ln_valid_s3;
      ln_rd_ok_s4 <= ln_valid_s3 && ln_rd_ok_s3;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      ln_mark_s4 <= ln_mark_s3;
      ln_dst_s4 <= ln_dst_s3;
      ln_beam_s4 <= ln_beam_s3;
      ln_cur_s4 <= ln_cur_s3;
      ln_rd_addr_s4 <= ln_rd_base_s3[SM_ADDR_W-1:0] +
          {{(SM_ADDR_W - SLOT_W_R) {1'b0}}, ln_rd_slot_s3};
      ln_wr_ok_s4 <= ln_wr_ok_s3;
      ln_writer_s4 <= ln_writer_s3;
      ln_wr_addr_s4 <= ln_wr_base_s3[SM_ADDR_W-1:0] +
          {{(SM_ADDR_W - SLOT_W_R) {1'b0}}, ln_wr_slot_s3};
      ln_err_s4 <= ln_err_s3;
    end
  end

  assign rd_valid = ln_rd_ok_s4;
  assign rd_beam  = ln_beam_s4;
  assign rd_addr  = ln_rd_addr_s4;

  // ==========================================================================
  // Read wait
  // ==========================================================================
  // The operation leaves stage 4 when its read is accepted and meets the
  // read data exactly STATE_READ_DELAY cycles later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_valid_d <= {DELAY{1'b0}};
      ln_rd_ok_d <= {DELAY{1'b0}};
    end else begin
      ln_valid_d <= {ln_valid_d[DELAY-2:0], adv && ln_valid_s4};
      ln_rd_ok_d <= {ln_rd_ok_d[DELAY-2:0], adv && ln_rd_ok_s4};
    end
  end

  always @(posedge clk) begin
    ln_mark_d   <= {ln_mark_d[DELAY-2:0], ln_mark_s4};
    ln_dst_d    <= {ln_dst_d[2*DELAY-3:0], ln_dst_s4};
    ln_beam_d   <= {ln_beam_d[BEAM_W*(DELAY-1)-1:0], ln_beam_s4};
    ln_cur_d    <= {ln_cur_d[STATE_W*(DELAY-1)-1:0], ln_cur_s4};
    ln_addr_d   <= {ln_addr_d[SM_ADDR_W*(DELAY-1)-1:0], ln_wr_addr_s4};
    ln_wr_ok_d  <= {ln_wr_ok_d[DELAY-2:0], ln_wr_ok_s4};
    ln_writer_d <= {ln_writer_d[DELAY-2:0], ln_writer_s4};
    ln_err_d    <= {ln_err_d[2*DELAY-3:0], ln_err_s4};
  end

  // ==========================================================================
  // Add and write-back register
  // ==========================================================================
  // Values wrap at STATE_W bits, which a well-formed plan never reaches.
  assign ln_delayed = ln_rd_ok_d[DELAY-1] ? rd_data : {STATE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
    end else begin
      wb_valid <= ln_valid_d[DELAY-1];
    end
  end

  always @(posedge clk) begin
    wb_mark   <= ln_mark_d[DELAY-1];
    wb_dst    <= ln_dst_d[2*DELAY-1-:2];
    wb_beam   <= ln_beam_d[BEAM_W*DELAY-1-:BEAM_W];
    wb_value  <= ln_cur_d[STATE_W*DELAY-1-:STATE_W] + ln_delayed;
    wb_addr   <= ln_addr_d[SM_ADDR_W*DELAY-1-:SM_ADDR_W];
    wb_wr_ok  <= ln_wr_ok_d[DELAY-1];
    wb_writer <= ln_writer_d[DELAY-1];
    wb_err    <= ln_err_d[2*DELAY-1-:2];
  end

  assign busy = ln_valid_s2 | ln_valid_s3 | ln_valid_s4 | (|ln_valid_d) | wb_valid;

endmodule
