// ----------------------------------------------------------------------------
// ovf_decim_jobs.v: decimator job issue and time table
// ----------------------------------------------------------------------------
module ovf_decim_jobs #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    mark_take,
    mark_round,
    mark_jobs,
    mark_rnd,
    mark_epoch,
    mark_beams,
    mark_gap,
    mark_blank,
    mark_slots,
    mark_time,
    valid_d3,
    mark_d3,
    hold_busy,
    rec_busy,
    dec_job_valid,
    dec_job_ready,
    dec_job_slot,
    dec_job_res,
    dec_job_rnd,
    dec_job_tag,
    dec_job_epoch,
    dec_job_beams,
    dec_job_blank,
    dec_job_gap,
    dec_job_cfg,
    clu_time_tag,
    dec_time
);

  `include "ovf_params.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer FLAGS_W = N_RES * N_BEAM;
  localparam integer SLOTS_W = N_RES * SLOT_W;
  localparam integer JOB_DEPTH = 8;
  localparam integer JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam integer JOB_W = SLOT_W + RES_W + RND_W + TAG_W + EPOCH_W + 3 * N_BEAM + 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input mark_take;
  input mark_round;
  input [N_RES-1:0] mark_jobs;
  input [RND_W-1:0] mark_rnd;
  input [EPOCH_W-1:0] mark_epoch;
  input [N_BEAM-1:0] mark_beams;
  input [FLAGS_W-1:0] mark_gap;
  input [FLAGS_W-1:0] mark_blank;
  input [SLOTS_W-1:0] mark_slots;
  input [TIME_W-1:0] mark_time;
  input valid_d3;
  input mark_d3;
  input hold_busy;
  output reg rec_busy;
  output dec_job_valid;
  input dec_job_ready;
  output [SLOT_W-1:0] dec_job_slot;
  output [RES_W-1:0] dec_job_res;
  output [RND_W-1:0] dec_job_rnd;
  output [TAG_W-1:0] dec_job_tag;
  output [EPOCH_W-1:0] dec_job_epoch;
  output [N_BEAM-1:0] dec_job_beams;
  output [N_BEAM-1:0] dec_job_blank;
  output [N_BEAM-1:0] dec_job_gap;
  output dec_job_cfg;
  input [TAG_W-1:0] clu_time_tag;
  output reg [TIME_W-1:0] dec_time;

  // ==========================================================================
  // Marker record
  // ==========================================================================
  // A marker's jobs leave only after the marker has passed stage d3 and every
  // staged word has reached the job buffer, so a job never precedes its data.
  reg rec_arrived;
  reg [N_RES-1:0] rec_mask;
  reg rec_empty;
  reg rec_cfg;
  reg [RND_W-1:0] rec_rnd;
  reg [EPOCH_W-1:0] rec_epoch;
  reg [N_BEAM-1:0] rec_beams;
  reg [FLAGS_W-1:0] rec_gap;
  reg [FLAGS_W-1:0] rec_blank;
  reg [SLOTS_W-1:0] rec_slots;
  reg [TIME_W-1:0] rec_time;
  reg [TAG_W-1:0] tag_ptr;
  reg [TIME_W-1:0] time_table[0:JOB_TAGS-1];

  wire job_in_ready;
  // The queue's own count is left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JOB_CNT_W-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire issue_go = rec_busy & rec_arrived & ~hold_busy & job_in_ready;

  // ==========================================================================
  // Job issue
  // ==========================================================================
  // lowest resolution still to issue
  reg [N_RES-1:0] issue_onehot;
  reg [RES_W-1:0] issue_res;
  always @(*) begin : b_issue
    integer res_index;
    issue_onehot = {N_RES{1'b0}};
    issue_res    = {RES_W{1'b0}};
    for (res_index = N_RES - 1; res_index >= 0; res_index = res_index - 1) begin
      if (rec_mask[res_index]) begin
        issue_onehot = {{(N_RES - 1) {1'b0}}, 1'b1} << res_index;
        issue_res    = res_index[RES_W-1:0];
      end
    end
  end

  wire              issue_last = rec_empty | ((rec_mask & ~issue_onehot) == {N_RES{1'b0}});

  reg  [N_BEAM-1:0] issue_gap;
  reg  [N_BEAM-1:0] issue_blank;
  reg  [SLOT_W-1:0] issue_slot;
  always @(*) begin : b_issue_fields
    integer res_index;
    issue_gap   = {N_BEAM{1'b0}};
    issue_blank = {N_BEAM{1'b0}};
    issue_slot  = {SLOT_W{1'b0}};
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1) begin
      if (issue_onehot[res_index]) begin
        issue_gap   = rec_gap[res_index*N_BEAM+:N_BEAM];
        issue_blank = rec_blank[res_index*N_BEAM+:N_BEAM];
        issue_slot  = rec_slots[res_index*SLOT_W+:SLOT_W];
      end
    end
  end

  wire [N_BEAM-1:0] job_beams = rec_empty ? {N_BEAM{1'b0}} : rec_beams;
  wire [JOB_W-1:0] job_in = {
    job_beams == {N_BEAM{1'b0}} ? {SLOT_W{1'b0}} : issue_slot,
    rec_empty ? {RES_W{1'b0}} : issue_res,
    rec_rnd,
    tag_ptr,
    rec_epoch,
    job_beams,
    issue_blank & job_beams,
    issue_gap & job_beams,
    rec_cfg
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_busy    <= 1'b0;
      rec_arrived <= 1'b0;
      rec_mask    <= {N_RES{1'b0}};
      rec_empty   <= 1'b0;
      rec_cfg     <= 1'b0;
      tag_ptr     <= {TAG_W{1'b0}};
    end else begin
      if (mark_take) begin
        rec_busy    <= 1'b1;
        rec_arrived <= 1'b0;
        rec_mask    <= mark_jobs;
        rec_empty   <= mark_jobs == {N_RES{1'b0}};
        rec_cfg     <= ~mark_round;
      end else begin
        if (valid_d3 && mark_d3) rec_arrived <= 1'b1;
        if (issue_go) begin
          rec_mask <= rec_mask & ~issue_onehot;
          tag_ptr  <= tag_ptr + 1'b1;
          if (issue_last) rec_busy <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mark_take) begin
      rec_rnd   <= mark_rnd;
      rec_epoch <= mark_epoch;
      rec_beams <= mark_beams;
      rec_gap   <= mark_gap;
      rec_blank <= mark_blank;
      rec_slots <= mark_slots;
      rec_time  <= mark_time;
    end
    if (issue_go) time_table[tag_ptr] <= rec_time;
  end

  // ==========================================================================
  // Time table read
  // ==========================================================================
  // The time of a tag is read through a flop, one cycle after the tag.
  always @(posedge clk) begin
    dec_time <= time_table[clu_time_tag];
  end

  // ==========================================================================
  // Job queue
  // ==========================================================================
  ovf_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_go),
      .in_ready(job_in_ready),
      .in_data(job_in),
      .out_valid(dec_job_valid),
      .out_ready(dec_job_ready),
      .out_data({
        dec_job_slot,
        dec_job_res,
        dec_job_rnd,
        dec_job_tag,
        dec_job_epoch,
        dec_job_beams,
        dec_job_blank,
        dec_job_gap,
        dec_job_cfg
      }),
      .count(job_count)
  );

endmodule
