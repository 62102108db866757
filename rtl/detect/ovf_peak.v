// ----------------------------------------------------------------------------
// ovf_peak.v: local maxima over DM and their runs
// ----------------------------------------------------------------------------
module ovf_peak #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    mf_valid,
    mf_ready,
    mf_mark,
    mf_beam,
    mf_trial,
    mf_res,
    mf_rnd,
    mf_tag,
    mf_epoch,
    mf_snr,
    mf_amp,
    mf_box,
    mf_live,
    mf_since_gap,
    cfg_thresh,
    pk_valid,
    pk_ready,
    pk_mark,
    pk_beam,
    pk_res,
    pk_trial,
    pk_box,
    pk_snr,
    pk_amp,
    pk_rnd,
    pk_tag,
    pk_epoch,
    pk_gap,
    pk_run_lo,
    pk_run_hi
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"
  `include "ovf_box_width.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SPAN_W = GAP_W + 1;
  localparam integer REACH = RUN_REACH;
  localparam integer WIN = 2 * REACH + 1;
  localparam integer REACH_W = $clog2(REACH + 1);
  localparam integer STREAMS = N_BEAM * N_RES;
  localparam integer STREAM_W = $clog2(STREAMS);
  localparam integer PREV_DEPTH = STREAMS * N_DM / 2;
  localparam integer PREV_ADDR_W = STREAM_W + DM_W - 1;
  localparam integer AMP_PAD_W = AMP_W - SN_W;

  localparam [SN_W-1:0] BRIGHT_SNR = AMP_GATE[SN_W-1:0];

  input clk;
  input rst_n;
  input mf_valid;
  output mf_ready;
  input mf_mark;
  input [BEAM_W-1:0] mf_beam;
  input [DM_W-1:0] mf_trial;
  input [RES_W-1:0] mf_res;
  input [RND_W-1:0] mf_rnd;
  input [TAG_W-1:0] mf_tag;
  input [EPOCH_W-1:0] mf_epoch;
  input [SN_W-1:0] mf_snr;
  input [AMP_W-1:0] mf_amp;
  input [BOX_W-1:0] mf_box;
  input mf_live;
  input [GAP_W-1:0] mf_since_gap;
  // Only the candidate field of the threshold register is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_thresh;
  /* verilator lint_on UNUSEDSIGNAL */
  output pk_valid;
  input pk_ready;
  output pk_mark;
  output [BEAM_W-1:0] pk_beam;
  output [RES_W-1:0] pk_res;
  output [DM_W-1:0] pk_trial;
  output [BOX_W-1:0] pk_box;
  output [SN_W-1:0] pk_snr;
  output [AMP_W-1:0] pk_amp;
  output [RND_W-1:0] pk_rnd;
  output [TAG_W-1:0] pk_tag;
  output [EPOCH_W-1:0] pk_epoch;
  output pk_gap;
  output [DM_W-1:0] pk_run_lo;
  output [DM_W-1:0] pk_run_hi;

  // leading ones of a run test, nearest trial first
  function [REACH_W-1:0] run_length;
    input [REACH-1:0] ok;
    integer j;
    reg going;
    begin
      run_length = {REACH_W{1'b0}};
      going = 1'b1;
      for (j = 0; j < REACH; j = j + 1) begin
        going = going & ok[j];
        run_length = run_length + {{(REACH_W - 1) {1'b0}}, going};
      end
    end
  endfunction

  // run compare value, the amplitude around a bright centre
  function [AMP_W-1:0] run_value;
    input bright;
    input [SN_W-1:0] snr;
    input [AMP_W-1:0] amp;
    begin
      run_value = bright ? amp : {{AMP_PAD_W{1'b0}}, snr};
    end
  endfunction

  // ==========================================================================
  // Active threshold
  // ==========================================================================
  reg  [EPOCH_W-1:0] pk_epoch_act;
  reg  [   SN_W-1:0] pk_cand_act;
  wire               pk_take;
  wire               pk_switch;
  wire [   SN_W-1:0] pk_cand_now;

  assign pk_switch   = (mf_epoch != pk_epoch_act);
  assign pk_cand_now = pk_switch ? cfg_thresh[THR_CAND_LSB+:SN_W] : pk_cand_act;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_epoch_act <= {EPOCH_W{1'b0}};
      pk_cand_act  <= RST_THRESH[THR_CAND_LSB+:SN_W];
    end else if (pk_take && pk_switch) begin
      pk_epoch_act <= mf_epoch;
      pk_cand_act  <= cfg_thresh[THR_CAND_LSB+:SN_W];
    end
  end

  // ==========================================================================
  // Incoming trial
  // ==========================================================================
  wire [  SN_W-1:0] pk_in_snr;
  wire              pk_in_above;
  wire [SPAN_W-1:0] pk_in_span;
  wire              pk_in_gap;
  wire              pk_in_cont;
  reg               pk_prev_valid;
  reg  [BEAM_W-1:0] pk_prev_beam;
  reg  [  DM_W-1:0] pk_prev_trial;

  assign pk_in_snr = mf_live ? mf_snr : {SN_W{1'b0}};
  assign pk_in_above = mf_live & (mf_snr >= pk_cand_now);
  assign pk_in_span = {{(SPAN_W - DM_W) {1'b0}}, mf_trial} + {{(SPAN_W - WIDTH_W) {1'b0}}, box_width_less_one(
      mf_box
  )};
  assign pk_in_gap = ({1'b0, mf_since_gap} <= pk_in_span);

  // the incoming trial is the right neighbour of the one taken before it
  assign pk_in_cont = pk_prev_valid & (mf_beam == pk_prev_beam) &
      ({1'b0, mf_trial} == {1'b0, pk_prev_trial} + 1'b1);

  // ==========================================================================
  // Trial window
  // ==========================================================================
  // The window holds REACH trials on each side of its centre, newest at
  // index 0. A trial is decided as it leaves the centre, when every trial of
  // its run is in view. An end marker waits while the centre or a trial to
  // its right is held and shifts bubbles in instead, so that the window
  // holds one job at a time and the marker follows the job's points.
  reg     [      WIN-1:0] win_valid;
  reg     [      WIN-1:0] win_cont;
  reg     [ WIN*SN_W-1:0] win_snr;
  reg     [WIN*AMP_W-1:0] win_amp;
  reg     [      REACH:0] win_above;
  reg     [      REACH:0] win_gap;
  reg     [      REACH:0] win_rising;
  reg     [   BEAM_W-1:0] win_beam           [0:REACH];
  reg     [     DM_W-1:0] win_trial          [0:REACH];
  reg     [    BOX_W-1:0] win_box            [0:REACH];
  reg     [    RES_W-1:0] job_res;
  reg     [    RND_W-1:0] job_rnd;
  reg     [    TAG_W-1:0] job_tag;
  reg     [  EPOCH_W-1:0] job_epoch;
  reg                     win_bright;
  reg     [    AMP_W-1:0] win_floor;
  wire                    pk_adv;
  wire                    pk_win_busy;
  wire                    pk_flush;
  wire                    pk_shift;
  wire                    pk_mark_take;
  wire    [     SN_W-1:0] win_next_snr;
  wire    [    AMP_W-1:0] win_next_amp;
  wire                    win_next_bright;
  wire    [     SN_W-1:0] win_next_snr_floor;
  wire    [    AMP_W-1:0] win_next_amp_floor;
  wire                    pv_stall;
  integer                 index;

  assign pk_adv = ~pk_valid | pk_ready;
  assign pk_win_busy = |win_valid[REACH:0];
  assign mf_ready = pk_adv & ~(mf_mark & pk_win_busy) & ~(~mf_mark & pv_stall);
  assign pk_take = mf_valid & mf_ready;
  assign pk_mark_take = pk_take & mf_mark;
  assign pk_flush = mf_valid & mf_mark & pk_win_busy & pk_adv;
  assign pk_shift = (pk_take & ~mf_mark) | pk_flush;

  // The run floor of the trial about to enter the centre, and whether its
  // run follows the amplitudes, are registered with the shift, which keeps
  // the subtraction and the gate compare off the run compares.
  assign win_next_snr = win_snr[(REACH-1)*SN_W+:SN_W];
  assign win_next_amp = win_amp[(REACH-1)*AMP_W+:AMP_W];
  assign win_next_bright = (win_next_snr >= BRIGHT_SNR);
  assign win_next_snr_floor = win_next_snr - (win_next_snr >> RUN_SHIFT);
  assign win_next_amp_floor = win_next_amp - (win_next_amp >> RUN_SHIFT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid     <= {WIN{1'b0}};
      win_cont      <= {WIN{1'b0}};
      pk_prev_valid <= 1'b0;
    end else if (pk_mark_take) begin
      win_valid     <= {WIN{1'b0}};
      win_cont      <= {WIN{1'b0}};
      pk_prev_valid <= 1'b0;
    end else if (pk_shift) begin
      win_valid     <= {win_valid[WIN-2:0], ~mf_mark};
      win_cont      <= {win_cont[WIN-2:0], ~mf_mark & pk_in_cont};
      pk_prev_valid <= ~mf_mark;
    end
  end

  always @(posedge clk) begin
    if (pk_shift) begin
      win_snr    <= {win_snr[(WIN-1)*SN_W-1:0], pk_in_snr};
      win_amp    <= {win_amp[(WIN-1)*AMP_W-1:0], mf_amp};
      win_above  <= {win_above[REACH-1:0], pk_in_above};
      win_gap    <= {win_gap[REACH-1:0], pk_in_gap};
      win_bright <= win_next_bright;
      win_floor  <= win_next_bright ? win_next_amp_floor : {{AMP_PAD_W{1'b0}}, win_next_snr_floor};
      for (index = REACH; index > 0; index = index - 1) begin
        win_beam[index]  <= win_beam[index-1];
        win_trial[index] <= win_trial[index-1];
        win_box[index]   <= win_box[index-1];
      end
      win_beam[0]  <= mf_beam;
      win_trial[0] <= mf_trial;
      win_box[0]   <= mf_box;
    end
    if (pk_take && !mf_mark) begin
      pk_prev_beam  <= mf_beam;
      pk_prev_trial <= mf_trial;
      job_res       <= mf_res;
      job_rnd       <= mf_rnd;
      job_tag       <= mf_tag;
      job_epoch     <= mf_epoch;
    end
  end

  // ==========================================================================
  // Previous step's S/N
  // ==========================================================================
  // Each trial's S/N is kept per stream in two banks, even and odd trials, so
  // that the read of one trial and the write of the trial before it use
  // different banks. A write waits in its bank's buffer for the next cycle
  // without a read of that bank. A not-live step stores zero, and every
  // stream runs not-live steps after reset, enable and blanking, so a live
  // step never reads a word that was not written.
  wire [   STREAM_W-1:0] pv_in_stream;
  wire [PREV_ADDR_W-1:0] pv_in_addr;
  wire                   pv_take;
  reg  [            1:0] pv_wr_valid;
  reg  [PREV_ADDR_W-1:0] pv_wr_addr   [0:1];
  reg  [       SN_W-1:0] pv_wr_data   [0:1];
  wire [       SN_W-1:0] pv_rdata     [0:1];
  reg                    pv_c1_valid;
  reg                    pv_c1_bank;
  reg                    pv_c2_valid;
  reg                    pv_c2_bank;
  reg                    pv_c2_pos;
  wire [       SN_W-1:0] pv_c2_snr;
  wire                   pv_c2_rising;

  assign pv_in_stream = mf_beam * N_RES[STREAM_W-1:0] + {{(STREAM_W - RES_W) {1'b0}}, mf_res};
  assign pv_in_addr = {pv_in_stream, mf_trial[DM_W-1:1]};
  assign pv_take = pk_take & ~mf_mark;
  assign pv_stall = pv_wr_valid[mf_trial[0]];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire pv_read;

      assign pv_read = pv_take & (mf_trial[0] == bank);

      ovf_sram_sp #(
          .WIDTH     (SN_W),
          .DEPTH     (PREV_DEPTH),
          .IN_STAGES (1),
          .OUT_STAGES(0)
      ) u_prev (
          .clk  (clk),
          .sleep(1'b0),
          .ce   (pv_read | pv_wr_valid[bank]),
          .we   (~pv_read),
          .addr (pv_read ? pv_in_addr : pv_wr_addr[bank]),
          .wdata(pv_wr_data[bank]),
          .rdata(pv_rdata[bank])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pv_wr_valid[bank] <= 1'b0;
        end else if (pv_read) begin
          pv_wr_valid[bank] <= 1'b1;
        end else begin
          pv_wr_valid[bank] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (pv_read) begin
          pv_wr_addr[bank] <= pv_in_addr;
          pv_wr_data[bank] <= pk_in_snr;
        end
      end
    end
  endgenerate

  // The read data arrives two cycles after the take, when the trial sits at
  // window index 0 or 1, and the result moves with the next shift.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_c1_valid <= 1'b0;
      pv_c2_valid <= 1'b0;
    end else begin
      pv_c1_valid <= pv_take;
      pv_c2_valid <= pv_c1_valid;
    end
  end

  always @(posedge clk) begin
    pv_c1_bank <= mf_trial[0];
    pv_c2_bank <= pv_c1_bank;
    pv_c2_pos  <= pk_shift;
  end

  assign pv_c2_snr = pv_c2_pos ? win_snr[SN_W+:SN_W] : win_snr[0+:SN_W];
  assign pv_c2_rising = (pv_c2_snr >= pv_rdata[pv_c2_bank]);

  always @(posedge clk) begin
    if (pk_shift) begin
      win_rising <= {win_rising[REACH-1:0], 1'b0};
    end
    if (pv_c2_valid) begin
      case ({
        pk_shift, pv_c2_pos
      })
        2'b00:   win_rising[0] <= pv_c2_rising;
        2'b11:   win_rising[2] <= pv_c2_rising;
        default: win_rising[1] <= pv_c2_rising;
      endcase
    end
  end

  // ==========================================================================
  // Centre decision and run compares
  // ==========================================================================
  wire    [ SN_W-1:0] ce_snr;
  wire    [AMP_W-1:0] ce_amp;
  wire    [ SN_W-1:0] ce_left_snr;
  wire    [ SN_W-1:0] ce_right_snr;
  wire                ce_is_peak;
  wire                ce_decide;
  reg     [REACH-1:0] ce_left_ok;
  reg     [REACH-1:0] ce_right_ok;
  integer             step;

  assign ce_snr = win_snr[REACH*SN_W+:SN_W];
  assign ce_amp = win_amp[REACH*AMP_W+:AMP_W];
  assign ce_left_snr = win_cont[REACH] ? win_snr[(REACH+1)*SN_W+:SN_W] : {SN_W{1'b0}};
  assign ce_right_snr = win_cont[REACH-1] ? win_snr[(REACH-1)*SN_W+:SN_W] : {SN_W{1'b0}};
  assign ce_is_peak = win_above[REACH] & win_rising[REACH] & (ce_snr > ce_left_snr) &
      (ce_snr >= ce_right_snr);
  assign ce_decide = pk_shift & win_valid[REACH];

  // Trial j of a side belongs to the run when it is adjacent to trial j - 1
  // and at or above the floor. Around a bright centre the amplitudes are
  // compared instead of the S/N. The lengths are counted in the next stage.
  always @(*) begin
    for (step = 1; step <= REACH; step = step + 1) begin
      ce_right_ok[step-1] = win_cont[REACH-step] &
          (run_value(win_bright, win_snr[(REACH-step)*SN_W+:SN_W],
                     win_amp[(REACH-step)*AMP_W+:AMP_W]) >= win_floor);
      ce_left_ok[step-1] = win_cont[REACH+step-1] &
          (run_value(win_bright, win_snr[(REACH+step)*SN_W+:SN_W],
                     win_amp[(REACH+step)*AMP_W+:AMP_W]) >= win_floor);
    end
  end

  // ==========================================================================
  // Run stage
  // ==========================================================================
  reg                s1_valid;
  reg                s1_mark;
  reg  [ BEAM_W-1:0] s1_beam;
  reg  [  RES_W-1:0] s1_res;
  reg  [   DM_W-1:0] s1_trial;
  reg  [  BOX_W-1:0] s1_box;
  reg  [   SN_W-1:0] s1_snr;
  reg  [  AMP_W-1:0] s1_amp;
  reg  [  RND_W-1:0] s1_rnd;
  reg  [  TAG_W-1:0] s1_tag;
  reg  [EPOCH_W-1:0] s1_epoch;
  reg                s1_gap;
  reg  [  REACH-1:0] s1_left_ok;
  reg  [  REACH-1:0] s1_right_ok;
  wire               s1_emit_point;

  assign s1_emit_point = ce_decide & ce_is_peak;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (pk_adv) begin
      s1_valid <= s1_emit_point | pk_mark_take;
    end
  end

  always @(posedge clk) begin
    if (pk_adv && s1_emit_point) begin
      s1_mark     <= 1'b0;
      s1_beam     <= win_beam[REACH];
      s1_res      <= job_res;
      s1_trial    <= win_trial[REACH];
      s1_box      <= win_box[REACH];
      s1_snr      <= ce_snr;
      s1_amp      <= ce_amp;
      s1_rnd      <= job_rnd;
      s1_tag      <= job_tag;
      s1_epoch    <= job_epoch;
      s1_gap      <= win_gap[REACH];
      s1_left_ok  <= ce_left_ok;
      s1_right_ok <= ce_right_ok;
    end else if (pk_mark_take) begin
      s1_mark     <= 1'b1;
      s1_beam     <= {BEAM_W{1'b0}};
      s1_res      <= mf_res;
      s1_trial    <= {DM_W{1'b0}};
      s1_box      <= {BOX_W{1'b0}};
      s1_snr      <= {SN_W{1'b0}};
      s1_amp      <= {AMP_W{1'b0}};
      s1_rnd      <= mf_rnd;
      s1_tag      <= mf_tag;
      s1_epoch    <= mf_epoch;
      s1_gap      <= 1'b0;
      s1_left_ok  <= {REACH{1'b0}};
      s1_right_ok <= {REACH{1'b0}};
    end
  end

  // run ends lo = d - left and hi = d + right
  wire [REACH_W-1:0] s1_left;
  wire [REACH_W-1:0] s1_right;
  wire [   DM_W-1:0] s1_run_lo;
  wire [   DM_W-1:0] s1_run_hi;

  assign s1_left   = run_length(s1_left_ok);
  assign s1_right  = run_length(s1_right_ok);
  assign s1_run_lo = s1_trial - {{(DM_W - REACH_W) {1'b0}}, s1_left};
  assign s1_run_hi = s1_trial + {{(DM_W - REACH_W) {1'b0}}, s1_right};

  // ==========================================================================
  // Output register
  // ==========================================================================
  reg               pk_out_valid;
  reg               pk_out_mark;
  reg [ BEAM_W-1:0] pk_out_beam;
  reg [  RES_W-1:0] pk_out_res;
  reg [   DM_W-1:0] pk_out_trial;
  reg [  BOX_W-1:0] pk_out_box;
  reg [   SN_W-1:0] pk_out_snr;
  reg [  AMP_W-1:0] pk_out_amp;
  reg [  RND_W-1:0] pk_out_rnd;
  reg [  TAG_W-1:0] pk_out_tag;
  reg [EPOCH_W-1:0] pk_out_epoch;
  reg               pk_out_gap;
  reg [   DM_W-1:0] pk_out_run_lo;
  reg [   DM_W-1:0] pk_out_run_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_out_valid <= 1'b0;
    end else if (pk_adv) begin
      pk_out_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (pk_adv && s1_valid) begin
      pk_out_mark   <= s1_mark;
      pk_out_beam   <= s1_beam;
      pk_out_res    <= s1_res;
      pk_out_trial  <= s1_trial;
      pk_out_box    <= s1_box;
      pk_out_snr    <= s1_snr;
      pk_out_amp    <= s1_amp;
      pk_out_rnd    <= s1_rnd;
      pk_out_tag    <= s1_tag;
      pk_out_epoch  <= s1_epoch;
      pk_out_gap    <= s1_gap;
      pk_out_run_lo <= s1_run_lo;
      pk_out_run_hi <= s1_run_hi;
    end
  end

  assign pk_valid  = pk_out_valid;
  assign pk_mark   = pk_out_mark;
  assign pk_beam   = pk_out_beam;
  assign pk_res    = pk_out_res;
  assign pk_trial  = pk_out_trial;
  assign pk_box    = pk_out_box;
  assign pk_snr    = pk_out_snr;
  assign pk_amp    = pk_out_amp;
  assign pk_rnd    = pk_out_rnd;
  assign pk_tag    = pk_out_tag;
  assign pk_epoch  = pk_out_epoch;
  assign pk_gap    = pk_out_gap;
  assign pk_run_lo = pk_out_run_lo;
  assign pk_run_hi = pk_out_run_hi;

endmodule
