// ----------------------------------------------------------------------------
// ovf_mf_bank_formal.sv: matched-filter table bank select proof
// ----------------------------------------------------------------------------
module ovf_mf_bank_formal #(
    parameter integer N_BEAM       = 2,
    parameter integer N_CHAN       = 32,
    parameter integer N_DM         = 32,
    parameter integer STREAM_WORDS = 512
) (
    clk,
    rst_n,
    test_en,
    eng_tr_valid,
    eng_tr_mark,
    eng_tr_beam,
    eng_tr_trial,
    eng_tr_value,
    eng_tr_res,
    eng_tr_rnd,
    eng_tr_tag,
    eng_tr_epoch,
    eng_tr_warm,
    eng_tr_since_gap,
    cfg_plan_bank,
    cfg_beam_en,
    cfg_mf_ctrl,
    cfg_mf_var_min,
    cfg_thresh,
    win_wr_valid,
    win_wr_sel,
    win_wr_addr,
    win_wr_data,
    win_wr_bank,
    mf_ready
);

  `include "ovf_params.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire eng_tr_valid;
  input wire eng_tr_mark;
  input wire [BEAM_W-1:0] eng_tr_beam;
  input wire [DM_W-1:0] eng_tr_trial;
  input wire [STATE_W-1:0] eng_tr_value;
  input wire [RES_W-1:0] eng_tr_res;
  input wire [RND_W-1:0] eng_tr_rnd;
  input wire [TAG_W-1:0] eng_tr_tag;
  input wire [EPOCH_W-1:0] eng_tr_epoch;
  input wire eng_tr_warm;
  input wire [GAP_W-1:0] eng_tr_since_gap;
  input wire cfg_plan_bank;
  input wire [31:0] cfg_beam_en;
  input wire [31:0] cfg_mf_ctrl;
  input wire [31:0] cfg_mf_var_min;
  input wire [31:0] cfg_thresh;
  input wire win_wr_valid;
  input wire [2:0] win_wr_sel;
  input wire [15:0] win_wr_addr;
  input wire [31:0] win_wr_data;
  input wire win_wr_bank;
  input wire mf_ready;

  ovf_mf #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .eng_tr_valid    (eng_tr_valid),
      .eng_tr_ready    (),
      .eng_tr_mark     (eng_tr_mark),
      .eng_tr_beam     (eng_tr_beam),
      .eng_tr_trial    (eng_tr_trial),
      .eng_tr_value    (eng_tr_value),
      .eng_tr_res      (eng_tr_res),
      .eng_tr_rnd      (eng_tr_rnd),
      .eng_tr_tag      (eng_tr_tag),
      .eng_tr_epoch    (eng_tr_epoch),
      .eng_tr_warm     (eng_tr_warm),
      .eng_tr_since_gap(eng_tr_since_gap),
      .cfg_plan_bank   (cfg_plan_bank),
      .cfg_beam_en     (cfg_beam_en),
      .cfg_mf_ctrl     (cfg_mf_ctrl),
      .cfg_mf_var_min  (cfg_mf_var_min),
      .cfg_thresh      (cfg_thresh),
      .win_wr_valid    (win_wr_valid),
      .win_wr_sel      (win_wr_sel),
      .win_wr_addr     (win_wr_addr),
      .win_wr_data     (win_wr_data),
      .win_wr_bank     (win_wr_bank),
      .mf_valid        (),
      .mf_ready        (mf_ready),
      .mf_mark         (),
      .mf_beam         (),
      .mf_trial        (),
      .mf_res          (),
      .mf_rnd          (),
      .mf_tag          (),
      .mf_epoch        (),
      .mf_snr          (),
      .mf_amp          (),
      .mf_box          (),
      .mf_live         (),
      .mf_since_gap    ()
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is free after the first cycle, so resets in mid-traffic are
  // covered. Checks start after the first reset, as in ovf_mf_chk.
  reg  init = 1'b1;
  wire armed;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  assign armed = rst_n && !init;

  always @* begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Table bank select
  // ==========================================================================
  // Reads past their request, by stage, and the bank of the last edge.
  wire       tab_bank;
  wire       tab_seed_rd;
  wire       tab_factor_rd;
  reg  [4:2] seed_reads;
  reg  [8:6] factor_reads;
  reg        bank_prev;

  assign tab_bank      = u_dut.u_tables.tab_bank;
  assign tab_seed_rd   = u_dut.u_tables.seed_rd_valid;
  assign tab_factor_rd = u_dut.u_tables.factor_rd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_reads   <= 3'b000;
      factor_reads <= 3'b000;
    end else begin
      seed_reads   <= {seed_reads[3:2], tab_seed_rd};
      factor_reads <= {factor_reads[7:6], tab_factor_rd};
    end
  end

  always @(posedge clk) begin
    bank_prev <= tab_bank;
  end

  // a_bank_seed_hold and a_bank_factor_hold of ovf_mf_chk
  always @* begin
    if (armed && (tab_bank != bank_prev)) begin
      assert (seed_reads == 3'b000);
      assert (factor_reads == 3'b000);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // A bank change after both kinds of read shows that the environment and
  // the cuts leave the checked case reachable.
  reg seed_done;
  reg factor_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_done   <= 1'b0;
      factor_done <= 1'b0;
    end else begin
      seed_done   <= seed_done | tab_seed_rd;
      factor_done <= factor_done | tab_factor_rd;
    end
  end

  always @* begin
    cover (armed && (tab_bank != bank_prev) && seed_done && factor_done);
  end

endmodule
