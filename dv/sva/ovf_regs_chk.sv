// ----------------------------------------------------------------------------
// ovf_regs_chk.sv: APB, commit and counter assertions
// ----------------------------------------------------------------------------
module ovf_regs_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    psel,
    penable,
    pready,
    pslverr,
    cfg_epoch,
    cfg_plan_bank,
    cfg_mask_bank,
    cfg_pending,
    cfg_beam_en,
    commit_pending,
    clu_epoch,
    win_wr_valid,
    win_wr_sel,
    win_wr_bank,
    reg_dma_err_clear,
    irq_status,
    irq_enable,
    irq,
    counter,
    evt
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  localparam integer PENDING_W = 32 * 15;
  localparam [2:0] WIN_SEL_CHAN_MASK = 3'd1;

  input clk;
  input rst_n;
  input psel;
  input penable;
  input pready;
  input pslverr;
  input [EPOCH_W-1:0] cfg_epoch;
  input cfg_plan_bank;
  input cfg_mask_bank;
  input [PENDING_W-1:0] cfg_pending;
  input [31:0] cfg_beam_en;
  input commit_pending;
  input [EPOCH_W-1:0] clu_epoch;
  input win_wr_valid;
  input [2:0] win_wr_sel;
  input win_wr_bank;
  input reg_dma_err_clear;
  input [N_IRQ-1:0] irq_status;
  input [N_IRQ-1:0] irq_enable;
  input irq;
  input [32*N_COUNTERS-1:0] counter;
  input [N_COUNTERS-1:0] evt;

  // ==========================================================================
  // APB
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

  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready && !irq);

  a_ready_after_access :
  assert property (@(posedge clk) disable iff (!armed) pready |-> $past(psel && penable));

  // A transfer with a setup phase completes after one wait state. One whose
  // access phase comes without a setup phase takes a second wait state.
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!armed)
      psel && penable && !pready && $past(psel && !penable) |=> pready);

  a_two_wait_states_at_most :
  assert property (@(posedge clk) disable iff (!armed)
      psel && penable && !pready && $past(psel && penable && !pready) |=> pready);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!armed) pready |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!armed) pslverr |-> pready);

  // ==========================================================================
  // Commit
  // ==========================================================================
  a_epoch_steps :
  assert property (@(posedge clk) disable iff (!armed) cfg_epoch != $past(
      cfg_epoch
  ) |-> cfg_epoch == $past(
      cfg_epoch
  ) + 1'b1 && !$past(
      commit_pending
  ) && commit_pending);

  a_pending_stable :
  assert property (@(posedge clk) disable iff (!armed) cfg_epoch == $past(
      cfg_epoch
  ) |-> $stable(
      cfg_pending
  ) && $stable(
      cfg_plan_bank
  ) && $stable(
      cfg_mask_bank
  ));

  a_commit_completes :
  assert property (@(posedge clk) disable iff (!armed)
      commit_pending && clu_epoch == cfg_epoch |=> !commit_pending);

  a_window_inactive :
  assert property (@(posedge clk) disable iff (!armed)
      win_wr_valid |-> win_wr_bank != ((win_wr_sel == WIN_SEL_CHAN_MASK) ?
      cfg_mask_bank : cfg_plan_bank));

  a_window_one_cycle :
  assert property (@(posedge clk) disable iff (!armed) win_wr_valid |-> $past(
      psel && penable && !pready
  ));

  a_err_clear_pulse :
  assert property (@(posedge clk) disable iff (!armed) reg_dma_err_clear |=> !reg_dma_err_clear);

  // ==========================================================================
  // Interrupts and counters
  // ==========================================================================
  a_irq_level :
  assert property (@(posedge clk) disable iff (!armed) irq == |(irq_status & irq_enable));

  genvar i;
  generate
    for (i = 0; i < N_COUNTERS; i = i + 1) begin : g_counter
      logic [31:0] value;
      logic [31:0] value_prev;
      logic        evt_prev;

      assign value = counter[i*32+:32];

      always @(posedge clk) begin
        value_prev <= value;
        evt_prev   <= evt[i];
      end

      a_counter_no_wrap :
      assert property (@(posedge clk) disable iff (!armed) value < value_prev |-> value <= 32'd1);

      a_counter_saturates :
      assert property (@(posedge clk) disable iff (!armed)
          value_prev == 32'hFFFF_FFFF |-> value == 32'hFFFF_FFFF || value <= 32'd1);

      a_counter_counts :
      assert property (@(posedge clk) disable iff (!armed)
          evt_prev && value_prev != 32'hFFFF_FFFF |-> value != value_prev || value == 32'd1);
    end
  endgenerate

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_commit_plan_swap :
  cover property (@(posedge clk) disable iff (!armed) cfg_epoch != $past(
      cfg_epoch
  ) && cfg_plan_bank != $past(
      cfg_plan_bank
  ));

  c_commit_no_swap :
  cover property (@(posedge clk) disable iff (!armed) cfg_epoch != $past(
      cfg_epoch
  ) && cfg_plan_bank == $past(
      cfg_plan_bank
  ));

  c_commit_no_beam :
  cover property (@(posedge clk) disable iff (!armed) cfg_epoch != $past(
      cfg_epoch
  ) && cfg_beam_en[N_BEAM-1:0] == {N_BEAM{1'b0}});

endmodule

bind ovf_regs ovf_regs_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS)
) u_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pready           (pready),
    .pslverr          (pslverr),
    .cfg_epoch        (cfg_epoch),
    .cfg_plan_bank    (cfg_plan_bank),
    .cfg_mask_bank    (cfg_mask_bank),
    .cfg_pending      (pending),
    .cfg_beam_en      (cfg_beam_en),
    .commit_pending   (commit_pending),
    .clu_epoch        (clu_epoch),
    .win_wr_valid     (win_wr_valid),
    .win_wr_sel       (win_wr_sel),
    .win_wr_bank      (win_wr_bank),
    .reg_dma_err_clear(reg_dma_err_clear),
    .irq_status       (irq_status),
    .irq_enable       (irq_enable),
    .irq              (irq),
    .counter          (counter),
    .evt              (evt)
);
