// ----------------------------------------------------------------------------
// ovf_engine_tb.sv: engine and state memory test harness
// ----------------------------------------------------------------------------
module ovf_engine_tb #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 64,
    parameter integer N_DM         = 128,
    parameter integer STREAM_WORDS = 6144
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        dec_jb_valid,
    input  logic [                 2:0] dec_jb_slot,
    input  logic [                 1:0] dec_jb_beam,
    input  logic [  $clog2(N_CHAN)-5:0] dec_jb_word,
    input  logic [                63:0] dec_jb_data,
    input  logic                        dec_job_valid,
    output logic                        dec_job_ready,
    input  logic [                 2:0] dec_job_slot,
    input  logic [                 2:0] dec_job_res,
    input  logic [                23:0] dec_job_rnd,
    input  logic [                 4:0] dec_job_tag,
    input  logic [                 3:0] dec_job_epoch,
    input  logic [          N_BEAM-1:0] dec_job_beams,
    input  logic [          N_BEAM-1:0] dec_job_blank,
    input  logic [          N_BEAM-1:0] dec_job_gap,
    output logic                        eng_slot_free,
    input  logic                        cfg_plan_bank,
    input  logic [                31:0] cfg_beam_en,
    input  logic                        win_wr_valid,
    input  logic [                 2:0] win_wr_sel,
    input  logic [                15:0] win_wr_addr,
    input  logic [                31:0] win_wr_data,
    input  logic                        win_wr_bank,
    output logic                        eng_tr_valid,
    input  logic [                 7:0] tb_tr_hold_rate,
    output logic                        eng_tr_mark,
    output logic [                 1:0] eng_tr_beam,
    output logic [    $clog2(N_DM)-1:0] eng_tr_trial,
    output logic [4+$clog2(N_CHAN)-1:0] eng_tr_value,
    output logic [                 2:0] eng_tr_res,
    output logic [                23:0] eng_tr_rnd,
    output logic [                 4:0] eng_tr_tag,
    output logic [                 3:0] eng_tr_epoch,
    output logic                        eng_tr_warm,
    output logic [      $clog2(N_DM):0] eng_tr_since_gap,
    output logic                        eng_evt_job,
    output logic                        eng_evt_plan_err,
    output logic [                 2:0] eng_lanes_issued,
    input  logic [                 7:0] tb_stall_rate,
    input  logic [                 7:0] tb_wr_bp_rate,
    input  logic                        tb_count_en,
    output logic [                31:0] tb_cycles,
    output logic [                31:0] tb_lane_sum,
    output logic [                31:0] tb_busy_cycles,
    output logic [                31:0] tb_job_stall,
    output logic [                31:0] tb_plan_errs,
    output logic [                31:0] tb_slot_frees,
    output logic [                31:0] tb_stall_cycles,
    output logic [          N_BEAM-1:0] tb_sleep,
    output logic [                31:0] tb_log_n
);

  `include "ovf_params.vh"

  logic [ENGINE_LANES-1:0] eng_sm_rd_valid;
  logic [ENGINE_LANES*BEAM_W-1:0] eng_sm_rd_beam;
  logic [ENGINE_LANES*SM_ADDR_W-1:0] eng_sm_rd_addr;
  logic sm_rd_stall;
  logic [ENGINE_LANES-1:0] sm_rd_data_valid;
  logic [ENGINE_LANES*STATE_W-1:0] sm_rd_data;
  logic [ENGINE_LANES-1:0] eng_sm_wr_valid;
  logic [ENGINE_LANES*BEAM_W-1:0] eng_sm_wr_beam;
  logic [ENGINE_LANES*SM_ADDR_W-1:0] eng_sm_wr_addr;
  logic [ENGINE_LANES*STATE_W-1:0] eng_sm_wr_data;
  logic [ENGINE_LANES-1:0] sm_wr_ready;
  logic [N_BEAM-1:0] eng_sm_sleep;
  logic eng_tr_ready;

  // injected stall and write backpressure
  logic [31:0] tb_lfsr;
  logic tb_stall_q;
  logic [ENGINE_LANES-1:0] tb_bp;
  logic tb_sm_stall;
  logic [ENGINE_LANES-1:0] tb_sm_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_lfsr    <= 32'h1234_5678;
      tb_stall_q <= 1'b0;
      tb_bp      <= '0;
    end else begin
      tb_lfsr    <= {tb_lfsr[30:0], tb_lfsr[31] ^ tb_lfsr[21] ^ tb_lfsr[1] ^ tb_lfsr[0]};
      tb_stall_q <= (tb_lfsr[7:0] < tb_stall_rate);
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        tb_bp[lane] <= (tb_lfsr[8+lane*5+:8] < tb_wr_bp_rate);
      end
    end
  end

  ovf_dd_engine #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (1'b0),
      .dec_jb_valid    (dec_jb_valid),
      .dec_jb_slot     (dec_jb_slot),
      .dec_jb_beam     (dec_jb_beam),
      .dec_jb_word     (dec_jb_word),
      .dec_jb_data     (dec_jb_data),
      .dec_job_valid   (dec_job_valid),
      .dec_job_ready   (dec_job_ready),
      .dec_job_slot    (dec_job_slot),
      .dec_job_res     (dec_job_res),
      .dec_job_rnd     (dec_job_rnd),
      .dec_job_tag     (dec_job_tag),
      .dec_job_epoch   (dec_job_epoch),
      .dec_job_beams   (dec_job_beams),
      .dec_job_blank   (dec_job_blank),
      .dec_job_gap     (dec_job_gap),
      .dec_job_cfg     (1'b0),
      .eng_slot_free   (eng_slot_free),
      .cfg_plan_bank   (cfg_plan_bank),
      .cfg_beam_en     (cfg_beam_en),
      .win_wr_valid    (win_wr_valid),
      .win_wr_sel      (win_wr_sel),
      .win_wr_addr     (win_wr_addr),
      .win_wr_data     (win_wr_data),
      .win_wr_bank     (win_wr_bank),
      .eng_sm_rd_valid (eng_sm_rd_valid),
      .eng_sm_rd_beam  (eng_sm_rd_beam),
      .eng_sm_rd_addr  (eng_sm_rd_addr),
      .sm_rd_stall     (tb_sm_stall),
      .sm_rd_data_valid(sm_rd_data_valid),
      .sm_rd_data      (sm_rd_data),
      .eng_sm_wr_valid (eng_sm_wr_valid),
      .eng_sm_wr_beam  (eng_sm_wr_beam),
      .eng_sm_wr_addr  (eng_sm_wr_addr),
      .eng_sm_wr_data  (eng_sm_wr_data),
      .sm_wr_ready     (tb_sm_wr_ready),
      .eng_sm_sleep    (eng_sm_sleep),
      .eng_tr_valid    (eng_tr_valid),
      .eng_tr_ready    (eng_tr_ready),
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
      .eng_evt_job     (eng_evt_job),
      .eng_evt_plan_err(eng_evt_plan_err),
      .eng_lanes_issued(eng_lanes_issued)
  );

  // The injected stall hides reads from the state memory in the cycles the
  // engine sees it, so the engine's view of acceptance stays exact.
  assign tb_sm_stall    = sm_rd_stall | tb_stall_q;
  assign tb_sm_wr_ready = sm_wr_ready & ~tb_bp;

  ovf_state_mem #(
      .N_BEAM      (N_BEAM),
      .N_CHAN      (N_CHAN),
      .N_DM        (N_DM),
      .STREAM_WORDS(STREAM_WORDS)
  ) u_state_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_sm_rd_valid (eng_sm_rd_valid & {ENGINE_LANES{~tb_stall_q}}),
      .eng_sm_rd_beam  (eng_sm_rd_beam),
      .eng_sm_rd_addr  (eng_sm_rd_addr),
      .sm_rd_stall     (sm_rd_stall),
      .sm_rd_data_valid(sm_rd_data_valid),
      .sm_rd_data      (sm_rd_data),
      .eng_sm_wr_valid (eng_sm_wr_valid & ~tb_bp),
      .eng_sm_wr_beam  (eng_sm_wr_beam),
      .eng_sm_wr_addr  (eng_sm_wr_addr),
      .eng_sm_wr_data  (eng_sm_wr_data),
      .sm_wr_ready     (sm_wr_ready),
      .eng_sm_sleep    (eng_sm_sleep)
  );

  // counters read by the test at the end of a run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_cycles       <= '0;
      tb_lane_sum     <= '0;
      tb_busy_cycles  <= '0;
      tb_job_stall    <= '0;
      tb_plan_errs    <= '0;
      tb_slot_frees   <= '0;
      tb_stall_cycles <= '0;
    end else begin
      if (tb_count_en) begin
        tb_cycles   <= tb_cycles + 1;
        tb_lane_sum <= tb_lane_sum + 32'(eng_lanes_issued);
        if (eng_lanes_issued != 0) begin
          tb_busy_cycles <= tb_busy_cycles + 1;
        end
        if (dec_job_valid && !dec_job_ready) begin
          tb_job_stall <= tb_job_stall + 1;
        end
        if (tb_sm_stall) begin
          tb_stall_cycles <= tb_stall_cycles + 1;
        end
      end
      if (eng_evt_plan_err) begin
        tb_plan_errs <= tb_plan_errs + 1;
      end
      if (eng_slot_free) begin
        tb_slot_frees <= tb_slot_frees + 1;
      end
    end
  end

  assign tb_sleep = eng_sm_sleep;

  // Every trial beat is logged here and read by the test in bulk, so that
  // Python never runs on the edges of a long run.
  localparam integer LOG_DEPTH = 1 << 18;
  logic [79:0] tb_log[0:LOG_DEPTH-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tb_log_n <= '0;
    end else if (eng_tr_valid && eng_tr_ready) begin
      tb_log[tb_log_n[17:0]] <= 80'({
        eng_tr_since_gap,
        eng_tr_warm,
        eng_tr_epoch,
        eng_tr_tag,
        eng_tr_rnd,
        eng_tr_res,
        eng_tr_value,
        eng_tr_trial,
        eng_tr_beam,
        eng_tr_mark
      });
      tb_log_n <= tb_log_n + 1;
    end
  end

  assign eng_tr_ready = (tb_lfsr[31:24] >= tb_tr_hold_rate);

endmodule
