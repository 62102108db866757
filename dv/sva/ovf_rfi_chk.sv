// ----------------------------------------------------------------------------
// ovf_rfi_chk.sv: assertions for the RFI excision stage
// ----------------------------------------------------------------------------
module ovf_rfi_chk #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776,
    parameter integer BUF_SAMPLES  = 1,
    parameter integer DESC_DEPTH   = 1,
    parameter integer SAMPLES_W    = 1,
    parameter integer DESC_CNT_W   = 1,
    parameter integer BLK_W        = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  nst_valid,
    input logic                  nst_ready,
    input logic                  nst_mark,
    input logic                  nst_cfg,
    input logic [           7:0] nst_beam_ext,
    input logic [          15:0] nst_chan_ext,
    input logic                  nst_gap,
    input logic                  nst_blank,
    input logic [           3:0] nst_epoch,
    input logic [           7:0] nst_x,
    input logic [          11:0] nst_z,
    input logic                  rfi_valid,
    input logic                  rfi_ready,
    input logic                  rfi_mark,
    input logic                  rfi_cfg,
    input logic [          15:0] rfi_chan_ext,
    input logic                  rfi_gap,
    input logic                  rfi_blank,
    input logic [           3:0] rfi_epoch,
    input logic [          11:0] rfi_z,
    input logic                  rfi_masked,
    input logic                  desc_push,
    input logic                  desc_in_ready,
    input logic                  fr_valid,
    input logic                  out_in_ready,
    input logic [ SAMPLES_W-1:0] buf_used,
    input logic [DESC_CNT_W-1:0] desc_used,
    input logic                  buf_rd,
    input logic                  buf_wr_new,
    input logic                  buf_hold_valid,
    input logic                  sk_acc_read,
    input logic                  sk_wr_new,
    input logic                  sk_hold_valid,
    input logic                  flag_wr,
    input logic                  flag_rd,
    input logic [           1:0] flag_wr_bank,
    input logic [           1:0] flag_rd_bank,
    input logic [     BLK_W-1:0] blk_in,
    input logic [     BLK_W-1:0] blk_retired
);

  localparam logic [15:0] CHAN_LAST = 16'(N_CHAN - 1);

  logic [15:0] in_next_chan;
  logic [15:0] out_next_chan;

  // expected channel on each side, markers only between spectra
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_next_chan  <= '0;
      out_next_chan <= '0;
    end else begin
      if (nst_valid && nst_ready && !nst_mark) begin
        in_next_chan <= (nst_chan_ext == CHAN_LAST) ? '0 : nst_chan_ext + 16'd1;
      end
      if (rfi_valid && rfi_ready && !rfi_mark) begin
        out_next_chan <= (rfi_chan_ext == CHAN_LAST) ? '0 : rfi_chan_ext + 16'd1;
      end
    end
  end

  // ==========================================================================
  // Handshakes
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
  assert property (@(posedge clk) reset_seen && !rst_n |-> !nst_ready);

  a_in_hold :
  assert property (@(posedge clk) disable iff (!armed)
    nst_valid && !nst_ready |=> nst_valid && $stable(
      {nst_mark, nst_cfg, nst_beam_ext, nst_chan_ext, nst_gap, nst_blank, nst_epoch, nst_x, nst_z}
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!armed)
    rfi_valid && !rfi_ready |=> rfi_valid && $stable(
      {rfi_mark, rfi_cfg, rfi_chan_ext, rfi_gap, rfi_blank, rfi_epoch, rfi_z, rfi_masked}
  ));

  a_in_order :
  assert property (@(posedge clk) disable iff (!armed)
    nst_valid && nst_ready |-> (nst_mark ? in_next_chan == 16'd0 : nst_chan_ext == in_next_chan));

  a_out_order :
  assert property (@(posedge clk) disable iff (!armed)
    rfi_valid && rfi_ready |-> (rfi_mark ? out_next_chan == 16'd0 : rfi_chan_ext == out_next_chan));

  a_masked_zero :
  assert property (@(posedge clk) disable iff (!armed)
    rfi_valid && (rfi_masked || rfi_gap || rfi_mark) |-> rfi_z == 12'd0);

  a_gap_not_masked :
  assert property (@(posedge clk) disable iff (!armed) rfi_valid && rfi_gap |-> !rfi_masked);

  // ==========================================================================
  // Buffers and FIFOs
  // ==========================================================================
  a_desc_room :
  assert property (@(posedge clk) disable iff (!armed) desc_push |-> desc_in_ready);

  a_out_room :
  assert property (@(posedge clk) disable iff (!armed) fr_valid |-> out_in_ready);

  a_buf_bound :
  assert property (@(posedge clk) disable iff (!armed) buf_used <= SAMPLES_W'(BUF_SAMPLES));

  a_desc_bound :
  assert property (@(posedge clk) disable iff (!armed) desc_used <= DESC_CNT_W'(DESC_DEPTH));

  a_blocks_ahead :
  assert property (@(posedge clk) disable iff (!armed) BLK_W'(blk_in - blk_retired) <= BLK_W'(4));

  // ==========================================================================
  // Single-port RAM scheduling
  // ==========================================================================
  a_buf_read_spacing :
  assert property (@(posedge clk) disable iff (!armed) buf_rd |=> !buf_rd);

  a_buf_hold_drains :
  assert property (@(posedge clk) disable iff (!armed) buf_hold_valid |-> !buf_rd && !buf_wr_new);

  a_sk_read_spacing :
  assert property (@(posedge clk) disable iff (!armed) sk_acc_read |=> !sk_acc_read);

  a_sk_hold_drains :
  assert property (@(posedge clk) disable iff (!armed) sk_hold_valid |-> !sk_acc_read && !sk_wr_new);

  a_flag_banks_apart :
  assert property (@(posedge clk) disable iff (!armed)
    flag_wr && flag_rd |-> flag_wr_bank != flag_rd_bank);

endmodule

bind ovf_rfi ovf_rfi_chk #(
    .N_BEAM      (N_BEAM),
    .N_CHAN      (N_CHAN),
    .N_DM        (N_DM),
    .STREAM_WORDS(STREAM_WORDS),
    .BUF_SAMPLES (BUF_SAMPLES),
    .DESC_DEPTH  (DESC_DEPTH),
    .SAMPLES_W   (SAMPLES_W),
    .DESC_CNT_W  (DESC_CNT_W),
    .BLK_W       (BLK_W)
) u_ovf_rfi_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .nst_valid     (nst_valid),
    .nst_ready     (nst_ready),
    .nst_mark      (nst_mark),
    .nst_cfg       (nst_cfg),
    .nst_beam_ext  (8'(nst_beam)),
    .nst_chan_ext  (16'(nst_chan)),
    .nst_gap       (nst_gap),
    .nst_blank     (nst_blank),
    .nst_epoch     (nst_epoch),
    .nst_x         (nst_x),
    .nst_z         (nst_z),
    .rfi_valid     (rfi_valid),
    .rfi_ready     (rfi_ready),
    .rfi_mark      (rfi_mark),
    .rfi_cfg       (rfi_cfg),
    .rfi_chan_ext  (16'(rfi_chan)),
    .rfi_gap       (rfi_gap),
    .rfi_blank     (rfi_blank),
    .rfi_epoch     (rfi_epoch),
    .rfi_z         (rfi_z),
    .rfi_masked    (rfi_masked),
    .desc_push     (desc_push),
    .desc_in_ready (desc_in_ready),
    .fr_valid      (fr_valid),
    .out_in_ready  (out_in_ready),
    .buf_used      (buf_used),
    .desc_used     (desc_used),
    .buf_rd        (buf_rd),
    .buf_wr_new    (buf_wr_new),
    .buf_hold_valid(buf_hold_valid),
    .sk_acc_read   (u_front.u_sk.acc_read),
    .sk_wr_new     (u_front.u_sk.sk_wr_new),
    .sk_hold_valid (u_front.u_sk.sk_hold_valid),
    .flag_wr       (flag_wr),
    .flag_rd       (flag_rd),
    .flag_wr_bank  (s7_block[1:0]),
    .flag_rd_bank  (flag_rd_bank),
    .blk_in        (blk_in),
    .blk_retired   (blk_retired)
);
