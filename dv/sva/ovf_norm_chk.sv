// ----------------------------------------------------------------------------
// ovf_norm_chk.sv: sample-bus handshake, order and normalizer invariants
// ----------------------------------------------------------------------------
module ovf_norm_chk #(
    parameter integer N_CHAN = 1024,
    parameter integer CHAN_W = 10,
    parameter integer IN_W   = 1,
    parameter integer OUT_W  = 1,
    parameter integer INV_W  = 1
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_mark,
    in_chan,
    in_payload,
    out_valid,
    out_ready,
    out_mark,
    out_chan,
    out_payload,
    invariant
);

  input clk;
  input rst_n;
  input in_valid;
  input in_ready;
  input in_mark;
  input [CHAN_W-1:0] in_chan;
  input [IN_W-1:0] in_payload;
  input out_valid;
  input out_ready;
  input out_mark;
  input [CHAN_W-1:0] out_chan;
  input [OUT_W-1:0] out_payload;
  input [INV_W-1:0] invariant;

  localparam [CHAN_W-1:0] LAST_CHAN = N_CHAN - 1;

  wire in_take = in_valid & in_ready;
  wire out_take = out_valid & out_ready;

  // ==========================================================================
  // Spectrum position on each side
  // ==========================================================================
  reg in_mid;
  reg out_mid;
  reg [CHAN_W-1:0] in_last;
  reg [CHAN_W-1:0] out_last;
  reg [31:0] in_beats;
  reg [31:0] out_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mid    <= 1'b0;
      out_mid   <= 1'b0;
      in_beats  <= 32'd0;
      out_beats <= 32'd0;
    end else begin
      if (in_take) begin
        in_mid   <= ~in_mark & (in_chan != LAST_CHAN);
        in_last  <= in_chan;
        in_beats <= in_beats + 32'd1;
      end
      if (out_take) begin
        out_mid   <= ~out_mark & (out_chan != LAST_CHAN);
        out_last  <= out_chan;
        out_beats <= out_beats + 32'd1;
      end
    end
  end

  // ==========================================================================
  // Reset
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
  assert property (@(posedge clk) reset_seen && !rst_n |-> !in_ready);

  a_no_valid_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !out_valid);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_in_held :
  assert property (@(posedge clk) disable iff (!armed)
      in_valid && !in_ready |=> in_valid && $stable(
      in_payload
  ));

  a_out_held :
  assert property (@(posedge clk) disable iff (!armed)
      out_valid && !out_ready |=> out_valid && $stable(
      out_payload
  ));

  a_out_after_in :
  assert property (@(posedge clk) disable iff (!armed) out_take |-> out_beats < in_beats);

  // ==========================================================================
  // Channel order
  // ==========================================================================
  a_in_spectrum_whole :
  assert property (@(posedge clk) disable iff (!armed)
      in_take && in_mid |-> !in_mark && in_chan == in_last + 1'b1);

  a_in_spectrum_start :
  assert property (@(posedge clk) disable iff (!armed)
      in_take && !in_mid && !in_mark |-> in_chan == {CHAN_W{1'b0}});

  a_out_spectrum_whole :
  assert property (@(posedge clk) disable iff (!armed)
      out_take && out_mid |-> !out_mark && out_chan == out_last + 1'b1);

  a_out_spectrum_start :
  assert property (@(posedge clk) disable iff (!armed)
      out_take && !out_mid && !out_mark |-> out_chan == {CHAN_W{1'b0}});

  // ==========================================================================
  // Unit invariants
  // ==========================================================================
  a_invariant :
  assert property (@(posedge clk) disable iff (!armed) &invariant);

endmodule

// RAM bank conflicts, output credits and the write-back distance
bind ovf_norm_stats ovf_norm_chk #(
    .N_CHAN(N_CHAN),
    .CHAN_W(CHAN_W),
    .IN_W  (4 + BEAM_W + EPOCH_W + SAMPLE_W),
    .OUT_W (4 + BEAM_W + CHAN_W + EPOCH_W + SAMPLE_W + Z_W),
    .INV_W (6)
) u_norm_stats_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(ing_valid),
    .in_ready(ing_ready),
    .in_mark(ing_mark),
    .in_chan(ing_chan),
    .in_payload({ing_mark, ing_cfg, ing_gap, ing_blank, ing_beam, ing_epoch, ing_x}),
    .out_valid(nst_valid),
    .out_ready(nst_ready),
    .out_mark(nst_mark),
    .out_chan(nst_chan),
    .out_payload({
      nst_mark, nst_cfg, nst_gap, nst_blank, nst_beam, nst_chan, nst_epoch, nst_x, nst_z
    }),
    .invariant({
      !(hold_valid[0] && (ram_rd[0] || ram_wr[0])),
      !(hold_valid[1] && (ram_rd[1] || ram_wr[1])),
      !(valid_s12 && !out_in_ready),
      out_credit_used <= OUT_DEPTH,
      pipe_in_flight < N_CHAN,
      !(rd_en_s0 && wr_en_s19 && rd_addr_s0 == wr_addr_s19 && rd_bank_s0 == wr_bank_s19)
    })
);

// Bank ownership between fill and emit, item and output credits
bind ovf_norm_requant ovf_norm_chk #(
    .N_CHAN(N_CHAN),
    .CHAN_W(CHAN_W),
    .IN_W  (5 + BEAM_W + EPOCH_W + Z_W),
    .OUT_W (4 + BEAM_W + CHAN_W + EPOCH_W + Q_W),
    .INV_W (5)
) u_norm_requant_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(rfi_valid),
    .in_ready(rfi_ready),
    .in_mark(rfi_mark),
    .in_chan(rfi_chan),
    .in_payload({rfi_mark, rfi_cfg, rfi_gap, rfi_blank, rfi_masked, rfi_beam, rfi_epoch, rfi_z}),
    .out_valid(nrq_valid),
    .out_ready(nrq_ready),
    .out_mark(nrq_mark),
    .out_chan(nrq_chan),
    .out_payload({nrq_mark, nrq_cfg, nrq_gap, nrq_blank, nrq_beam, nrq_chan, nrq_epoch, nrq_q}),
    .invariant({
      !(sample_take && emit_read && fill_bank == item_bank),
      !(sample_take && bank_full[fill_bank]),
      !(item_push && !item_in_ready),
      !(valid_e6 && !out_in_ready),
      out_credit_used <= OUT_DEPTH
    })
);
