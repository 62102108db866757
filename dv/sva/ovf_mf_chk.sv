// ----------------------------------------------------------------------------
// ovf_mf_chk.sv: matched-filter handshake and macro assertions
// ----------------------------------------------------------------------------
module ovf_mf_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    eng_tr_valid,
    eng_tr_ready,
    eng_tr_mark,
    eng_tr_beam,
    eng_tr_trial,
    eng_tr_value,
    eng_tr_epoch,
    win_wr_valid,
    win_wr_sel,
    win_wr_bank,
    mf_valid,
    mf_ready,
    mf_mark,
    mf_beam,
    mf_trial,
    mf_snr,
    mf_amp,
    mf_box,
    mf_live,
    mf_epoch,
    mf_bank_act,
    mf_switch,
    mf_take,
    mf_vld_pipe,
    mf_pending,
    mf_push,
    mf_fifo_in_ready,
    mf_fifo_valid,
    mf_awake,
    mf_rd_valid,
    mf_use_s4,
    mf_beam_s4,
    mf_trial_s4,
    mf_wr_s22,
    mf_wr_beam_s22,
    mf_wr_odd_s22,
    mf_hold_new_s22,
    tab_bank,
    tab_seed_rd,
    tab_factor_rd
);

  `include "ovf_params.vh"

  localparam integer S_OUT = 18;
  localparam integer S_STATS = 22;
  localparam integer PEND_W = $clog2(S_OUT + 2);

  input logic clk;
  input logic rst_n;
  input logic eng_tr_valid;
  input logic eng_tr_ready;
  input logic eng_tr_mark;
  input logic [BEAM_W-1:0] eng_tr_beam;
  input logic [DM_W-1:0] eng_tr_trial;
  input logic [STATE_W-1:0] eng_tr_value;
  input logic [EPOCH_W-1:0] eng_tr_epoch;
  input logic win_wr_valid;
  input logic [2:0] win_wr_sel;
  input logic win_wr_bank;
  input logic mf_valid;
  input logic mf_ready;
  input logic mf_mark;
  input logic [BEAM_W-1:0] mf_beam;
  input logic [DM_W-1:0] mf_trial;
  input logic [SN_W-1:0] mf_snr;
  input logic [AMP_W-1:0] mf_amp;
  input logic [BOX_W-1:0] mf_box;
  input logic mf_live;
  input logic [EPOCH_W-1:0] mf_epoch;
  input logic mf_bank_act;
  input logic mf_switch;
  input logic mf_take;
  input logic [S_STATS:0] mf_vld_pipe;
  input logic [PEND_W-1:0] mf_pending;
  input logic mf_push;
  input logic mf_fifo_in_ready;
  input logic mf_fifo_valid;
  input logic [N_BEAM-1:0] mf_awake;
  input logic mf_rd_valid;
  input logic mf_use_s4;
  input logic [BEAM_W-1:0] mf_beam_s4;
  input logic [DM_W-1:0] mf_trial_s4;
  input logic mf_wr_s22;
  input logic [BEAM_W-1:0] mf_wr_beam_s22;
  input logic mf_wr_odd_s22;
  input logic [MF_HOLD_W-1:0] mf_hold_new_s22;
  input logic tab_bank;
  input logic tab_seed_rd;
  input logic tab_factor_rd;

  // Armed from the first reset
  logic armed;

  ovf_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(),
      .armed     (armed)
  );

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // upstream holds an offered trial
  assert property (@(posedge clk) disable iff (!armed)
      eng_tr_valid && !eng_tr_ready |=> eng_tr_valid &&
      $stable(
      {eng_tr_mark, eng_tr_beam, eng_tr_trial, eng_tr_value, eng_tr_epoch}
  ));

  // output holds until taken
  assert property (@(posedge clk) disable iff (!armed)
      mf_valid && !mf_ready |=> mf_valid &&
      $stable(
      {mf_mark, mf_beam, mf_trial, mf_snr, mf_amp, mf_box, mf_live, mf_epoch}
  ));

  assert property (@(posedge clk) disable iff (!armed) !$isunknown({mf_valid, eng_tr_ready}));
  assert property (@(posedge clk) disable iff (!armed) mf_valid |-> !$isunknown(
      {mf_mark, mf_live, mf_snr, mf_amp, mf_box}
  ));

  // ==========================================================================
  // Pipeline and FIFO
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!armed) mf_push |-> mf_fifo_in_ready);
  assert property (@(posedge clk) disable iff (!armed) mf_pending <= S_OUT + 1);
  assert property (@(posedge clk) disable iff (!armed) mf_take && mf_switch |-> mf_vld_pipe == '0);

  // an empty head register never waits while the FIFO holds a word
  assert property (@(posedge clk) disable iff (!armed) !mf_valid && mf_fifo_valid |=> mf_valid);

  // a stream that is not live shows no S/N and no amplitude
  assert property (@(posedge clk) disable iff (!armed)
      mf_valid && !mf_live |-> mf_snr == '0 && mf_amp == '0 && mf_box == '0);
  assert property (@(posedge clk) disable iff (!armed) mf_valid && mf_live |-> mf_box < N_BOX);

  // ==========================================================================
  // Macros
  // ==========================================================================
  // a read never meets a write in one bank's registers, and no access
  // reaches a sleeping beam
  assert property (@(posedge clk) disable iff (!armed)
      !(mf_rd_valid && mf_use_s4 && eng_tr_beam == mf_beam_s4 && eng_tr_trial[0] == mf_trial_s4[0]));
  assert property (@(posedge clk) disable iff (!armed)
      !(mf_rd_valid && mf_wr_s22 && eng_tr_beam == mf_wr_beam_s22 && eng_tr_trial[0] == mf_wr_odd_s22));
  assert property (@(posedge clk) disable iff (!armed) mf_rd_valid |-> mf_awake[eng_tr_beam]);
  assert property (@(posedge clk) disable iff (!armed) mf_use_s4 |-> mf_awake[mf_beam_s4]);
  assert property (@(posedge clk) disable iff (!armed) mf_wr_s22 |-> mf_awake[mf_wr_beam_s22]);

  // the hold-off count never exceeds the widest box
  assert property (@(posedge clk) disable iff (!armed) mf_wr_s22 |-> mf_hold_new_s22 <= BOX_MAX);

  // window writes land in the copy that is not read
  assert property (@(posedge clk) disable iff (!armed)
      win_wr_valid && (win_wr_sel == 3'd2 || win_wr_sel == 3'd3) && mf_vld_pipe != '0 |->
      win_wr_bank != mf_bank_act);

  // ==========================================================================
  // Table bank select
  // ==========================================================================
  // The tables decode the bank with each read request and register it again
  // for the copy select at the data, so a bank change must wait until no read
  // is left between its request and its data.
  // reads past their request, by stage
  logic [4:2] seed_reads;
  logic [8:6] factor_reads;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_reads   <= '0;
      factor_reads <= '0;
    end else begin
      seed_reads   <= {seed_reads[3:2], tab_seed_rd};
      factor_reads <= {factor_reads[7:6], tab_factor_rd};
    end
  end

  a_bank_seed_hold :
  assert property (@(posedge clk) disable iff (!armed) $changed(tab_bank) |-> seed_reads == '0);

  a_bank_factor_hold :
  assert property (@(posedge clk) disable iff (!armed) $changed(tab_bank) |-> factor_reads == '0);

  cover property (@(posedge clk) disable iff (!armed) $changed(tab_bank));

  // the next step of a trial, at least N_DM beats later, reads its row after
  // the statistics write has reached the macro
  initial assert (N_DM > S_STATS + 1 + MF_RAM_IN_STAGES);

endmodule

bind ovf_mf ovf_mf_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_mf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .eng_tr_valid    (eng_tr_valid),
    .eng_tr_ready    (eng_tr_ready),
    .eng_tr_mark     (eng_tr_mark),
    .eng_tr_beam     (eng_tr_beam),
    .eng_tr_trial    (eng_tr_trial),
    .eng_tr_value    (eng_tr_value),
    .eng_tr_epoch    (eng_tr_epoch),
    .win_wr_valid    (win_wr_valid),
    .win_wr_sel      (win_wr_sel),
    .win_wr_bank     (win_wr_bank),
    .mf_valid        (mf_valid),
    .mf_ready        (mf_ready),
    .mf_mark         (mf_mark),
    .mf_beam         (mf_beam),
    .mf_trial        (mf_trial),
    .mf_snr          (mf_snr),
    .mf_amp          (mf_amp),
    .mf_box          (mf_box),
    .mf_live         (mf_live),
    .mf_epoch        (mf_epoch),
    .mf_bank_act     (mf_bank_act),
    .mf_switch       (mf_switch),
    .mf_take         (mf_take),
    .mf_vld_pipe     (mf_vld_pipe),
    .mf_pending      (mf_pending),
    .mf_push         (mf_push),
    .mf_fifo_in_ready(mf_fifo_in_ready),
    .mf_fifo_valid   (mf_fifo_valid),
    .mf_awake        (mf_awake),
    .mf_rd_valid     (mf_rd_valid),
    .mf_use_s4       (mf_use_s4),
    .mf_beam_s4      (mf_beam_s4),
    .mf_trial_s4     (mf_trial_s4),
    .mf_wr_s22       (mf_wr_s22),
    .mf_wr_beam_s22  (mf_wr_beam_s22),
    .mf_wr_odd_s22   (mf_wr_odd_s22),
    .mf_hold_new_s22 (mf_hold_new_s22),
    .tab_bank        (u_tables.tab_bank),
    .tab_seed_rd     (u_tables.seed_rd_valid),
    .tab_factor_rd   (u_tables.factor_rd_valid)
);
