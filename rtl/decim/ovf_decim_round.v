// ----------------------------------------------------------------------------
// ovf_decim_round.v: decimator round state, credits and slots
// ----------------------------------------------------------------------------
module ovf_decim_round #(
    parameter integer N_BEAM       = 4,
    parameter integer N_CHAN       = 1024,
    parameter integer N_DM         = 1024,
    parameter integer STREAM_WORDS = 331776
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_mark,
    in_cfg,
    in_beam,
    in_chan,
    in_gap,
    in_blank,
    in_epoch,
    in_q,
    rt_valid,
    rt_ready,
    rt_time,
    cfg_res_en,
    eng_slot_free,
    clu_tag_retire,
    rec_busy,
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
    mark_take,
    mark_round,
    mark_jobs,
    mark_rnd,
    mark_epoch,
    mark_beams,
    mark_gap,
    mark_blank,
    mark_slots,
    mark_time
);

  `include "ovf_params.vh"
  `include "ovf_regs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer FLAGS_W = N_RES * N_BEAM;
  localparam integer SLOTS_W = N_RES * SLOT_W;
  localparam integer SLOT_CNT_W = $clog2(JOB_SLOTS + 1);
  localparam integer TAG_CNT_W = $clog2(JOB_TAGS + 1);
  localparam integer COUNT5_W = 3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input clk;
  input rst_n;
  input in_valid;
  output in_ready;
  input in_mark;
  input in_cfg;
  input [BEAM_W-1:0] in_beam;
  input [CHAN_W-1:0] in_chan;
  input in_gap;
  input in_blank;
  input [EPOCH_W-1:0] in_epoch;
  input [Q_W-1:0] in_q;
  input rt_valid;
  output rt_ready;
  input [TIME_W-1:0] rt_time;
  input [N_RES-1:0] cfg_res_en;
  input eng_slot_free;
  input clu_tag_retire;
  input rec_busy;
  output reg [N_RES-1:0] res_en_act;
  output beat_take;
  output beat_sample;
  output beat_mark;
  output [BEAM_W-1:0] beat_beam;
  output [CHAN_W-1:0] beat_chan;
  output [Q_W-1:0] beat_q;
  output [N_RES-1:0] beat_fresh;
  output [N_RES-1:0] beat_wmask;
  output [SLOTS_W-1:0] beat_slots;
  output mark_take;
  output mark_round;
  output [N_RES-1:0] mark_jobs;
  output [RND_W-1:0] mark_rnd;
  output [EPOCH_W-1:0] mark_epoch;
  output [N_BEAM-1:0] mark_beams;
  output [FLAGS_W-1:0] mark_gap;
  output [FLAGS_W-1:0] mark_blank;
  output [SLOTS_W-1:0] mark_slots;
  output [TIME_W-1:0] mark_time;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function [COUNT5_W-1:0] count_ones;
    input [N_RES-1:0] mask;
    integer res;
    begin
      count_ones = {COUNT5_W{1'b0}};
      for (res = 0; res < N_RES; res = res + 1)
      count_ones = count_ones + {{(COUNT5_W - 1) {1'b0}}, mask[res]};
    end
  endfunction

  // jobs queued by a round marker, one empty job when the mask is clear
  function [COUNT5_W-1:0] round_job_count;
    input [N_RES-1:0] mask;
    begin
      round_job_count = (mask == {N_RES{1'b0}}) ? {{(COUNT5_W - 1) {1'b0}}, 1'b1} :
          count_ones(mask);
    end
  endfunction

  // ==========================================================================
  // Round state and active configuration
  // ==========================================================================
  reg [EPOCH_W-1:0] act_epoch;
  reg [N_RES-1:0] need_blank;
  reg [RND_W-1:0] round_idx;
  reg round_open;
  reg [N_RES-1:0] round_mask;
  reg [SLOTS_W-1:0] round_slots;
  reg [N_BEAM-1:0] beams_present;
  reg [FLAGS_W-1:0] seen_flags;
  reg [FLAGS_W-1:0] gap_flags;
  reg [FLAGS_W-1:0] blank_flags;
  reg [N_RES-1:0] spec_fresh;
  reg [SLOT_W-1:0] slot_ptr;
  reg [SLOT_CNT_W-1:0] free_slots;
  reg [TAG_CNT_W-1:0] free_tags;
  reg [TIME_W-1:0] last_time;
  reg [N_RES-1:0] cfg_res_en_q;

  wire sample_in = ~in_mark;
  wire round_mark_in = in_mark & ~in_cfg;
  wire epoch_change = in_epoch != act_epoch;
  wire [N_RES-1:0] eff_res_en = epoch_change ? cfg_res_en_q : res_en_act;
  wire [     N_RES-1:0] eff_need_blank = need_blank | (epoch_change ? cfg_res_en_q & ~res_en_act : {N_RES{1'b0}});

  // Resolution r completes a sample when the low r bits of R are all ones.
  wire [N_RES-1:0] res_complete;
  genvar res_gen;
  generate
    for (res_gen = 0; res_gen < N_RES; res_gen = res_gen + 1) begin : g_complete
      if (res_gen == 0) begin : g_base
        assign res_complete[res_gen] = 1'b1;
      end else begin : g_sum
        assign res_complete[res_gen] = &round_idx[res_gen-1:0];
      end
    end
  endgenerate

  wire [N_RES-1:0] alloc_mask = res_complete & eff_res_en;
  wire [COUNT5_W-1:0] alloc_count = count_ones(alloc_mask);
  // A round without beams still queues a beamless job per completing
  // resolution, and one empty job when no resolution completes.
  wire [N_RES-1:0] round_jobs = round_open ? round_mask : alloc_mask;
  wire round_has_jobs = round_jobs != {N_RES{1'b0}};
  wire [COUNT5_W-1:0] marker_jobs = round_mark_in & round_has_jobs ? count_ones(
      round_jobs
  ) : {{(COUNT5_W - 1) {1'b0}}, 1'b1};

  // Pending enables
  // The credit checks decode a registered copy of the pending enables, and
  // a beat that changes the epoch waits while the copy differs from the
  // port. The pending copies settle long before a new epoch arrives, so the
  // block never waits here.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_res_en_q <= RST_RES_EN[N_RES-1:0];
    end else begin
      cfg_res_en_q <= cfg_res_en;
    end
  end

  wire cfg_settled = ~epoch_change | (cfg_res_en_q == cfg_res_en);

  // Credit checks
  // The credits are checked for both the active and the pending enables,
  // and the beat's epoch only selects the result.
  wire [N_RES-1:0] alloc_mask_act = res_complete & res_en_act;
  wire [N_RES-1:0] alloc_mask_cfg = res_complete & cfg_res_en_q;

  wire slots_ok_act = {{(SLOT_CNT_W - COUNT5_W) {1'b0}}, count_ones(alloc_mask_act)} <= free_slots;
  wire slots_ok_cfg = {{(SLOT_CNT_W - COUNT5_W) {1'b0}}, count_ones(alloc_mask_cfg)} <= free_slots;

  wire [COUNT5_W-1:0] jobs_open = round_job_count(round_mask);
  wire [COUNT5_W-1:0] jobs_act = round_job_count(alloc_mask_act);
  wire [COUNT5_W-1:0] jobs_cfg = round_job_count(alloc_mask_cfg);

  wire tags_ok_one = free_tags != {TAG_CNT_W{1'b0}};
  wire tags_ok_open = {{(TAG_CNT_W - COUNT5_W) {1'b0}}, jobs_open} <= free_tags;
  wire tags_ok_act = {{(TAG_CNT_W - COUNT5_W) {1'b0}}, jobs_act} <= free_tags;
  wire tags_ok_cfg = {{(TAG_CNT_W - COUNT5_W) {1'b0}}, jobs_cfg} <= free_tags;
  wire tags_ok_round = round_open ? tags_ok_open : (epoch_change ? tags_ok_cfg : tags_ok_act);

  wire sample_ok = round_open | (epoch_change ? slots_ok_cfg : slots_ok_act);
  wire mark_ok = ~rec_busy & (round_mark_in ? rt_valid & tags_ok_round : tags_ok_one);

  assign in_ready = cfg_settled & (sample_in ? sample_ok : mark_ok);

  wire in_take = in_valid & in_ready;
  wire sample_take = in_take & sample_in;
  wire first_take = sample_take & ~round_open;
  wire spectrum_start = sample_take & (in_chan == {CHAN_W{1'b0}});
  wire round_mark_take = in_take & round_mark_in;
  wire cfg_mark_take = in_take & in_mark & in_cfg;

  assign rt_ready = round_mark_take;

  // slots of the round, in ascending resolution order
  reg [SLOTS_W-1:0] alloc_slots;
  always @(*) begin : slot_assign
    integer res_index;
    reg [SLOT_W-1:0] next_slot;
    next_slot   = slot_ptr;
    alloc_slots = {SLOTS_W{1'b0}};
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1) begin
      alloc_slots[res_index*SLOT_W+:SLOT_W] = next_slot;
      if (alloc_mask[res_index]) next_slot = next_slot + 1'b1;
    end
  end

  // flags of this beam for every resolution
  wire [31:0] beam_offset = {{(32 - BEAM_W) {1'b0}}, in_beam};

  reg [N_RES-1:0] seen_of_beam;
  always @(*) begin : b_seen
    integer res_index;
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1)
    seen_of_beam[res_index] = seen_flags[res_index*N_BEAM+beam_offset];
  end

  // period flags cleared after the round that completes them
  reg [FLAGS_W-1:0] clear_mask;
  always @(*) begin : b_clear
    integer res_index;
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1)
    clear_mask[res_index*N_BEAM+:N_BEAM] = {N_BEAM{res_complete[res_index]}};
  end

  reg [FLAGS_W-1:0] beam_onehot;
  always @(*) begin : b_onehot
    integer res_index;
    beam_onehot = {FLAGS_W{1'b0}};
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1)
    beam_onehot[res_index*N_BEAM+beam_offset] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_epoch     <= {EPOCH_W{1'b0}};
      res_en_act    <= RST_RES_EN[N_RES-1:0];
      need_blank    <= {N_RES{1'b1}};
      round_idx     <= {RND_W{1'b0}};
      round_open    <= 1'b0;
      round_mask    <= {N_RES{1'b0}};
      round_slots   <= {SLOTS_W{1'b0}};
      beams_present <= {N_BEAM{1'b0}};
      seen_flags    <= {FLAGS_W{1'b0}};
      gap_flags     <= {FLAGS_W{1'b0}};
      blank_flags   <= {FLAGS_W{1'b0}};
      spec_fresh    <= {N_RES{1'b0}};
      slot_ptr      <= {SLOT_W{1'b0}};
      last_time     <= {TIME_W{1'b0}};
    end else begin
      if (in_take && epoch_change) begin
        act_epoch  <= in_epoch;
        res_en_act <= cfg_res_en_q;
      end

      if (in_take) need_blank <= round_mark_take ? eff_need_blank & ~round_jobs : eff_need_blank;

      if (first_take) begin
        round_open  <= 1'b1;
        round_mask  <= alloc_mask;
        round_slots <= alloc_slots;
        slot_ptr    <= slot_ptr + alloc_count;
      end

      if (spectrum_start) begin
        spec_fresh    <= ~seen_of_beam;
        beams_present <= beams_present | ({{(N_BEAM - 1) {1'b0}}, 1'b1} << in_beam);
        seen_flags    <= seen_flags | beam_onehot;
        gap_flags     <= gap_flags | (in_gap ? beam_onehot : {FLAGS_W{1'b0}});
        blank_flags   <= blank_flags | (in_blank ? beam_onehot : {FLAGS_W{1'b0}});
      end

      if (round_mark_take) begin
        round_idx     <= round_idx + 1'b1;
        round_open    <= 1'b0;
        round_mask    <= {N_RES{1'b0}};
        beams_present <= {N_BEAM{1'b0}};
        seen_flags    <= seen_flags & ~clear_mask;
        gap_flags     <= gap_flags & ~clear_mask;
        blank_flags   <= blank_flags & ~clear_mask;
        last_time     <= rt_time;
      end
    end
  end

  // ==========================================================================
  // Slot and tag credits
  // ==========================================================================
  wire [SLOT_CNT_W-1:0] slots_taken = first_take ? {{(SLOT_CNT_W - COUNT5_W) {1'b0}}, alloc_count} : {SLOT_CNT_W{1'b0}};
  wire [ TAG_CNT_W-1:0] tags_taken = mark_take ? {{(TAG_CNT_W - COUNT5_W) {1'b0}}, marker_jobs} : {TAG_CNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots <= JOB_SLOTS[SLOT_CNT_W-1:0];
      free_tags  <= JOB_TAGS[TAG_CNT_W-1:0];
    end else begin
      free_slots <= free_slots - slots_taken + {{(SLOT_CNT_W - 1) {1'b0}}, eng_slot_free};
      free_tags  <= free_tags - tags_taken + {{(TAG_CNT_W - 1) {1'b0}}, clu_tag_retire};
    end
  end

  // ==========================================================================
  // Beat to the sum pipeline
  // ==========================================================================
  assign beat_take   = in_take;
  assign beat_sample = sample_take;
  assign beat_mark   = in_mark;
  assign beat_beam   = in_beam;
  assign beat_chan   = in_chan;
  assign beat_q      = in_q;
  assign beat_fresh  = spectrum_start ? ~seen_of_beam : spec_fresh;
  assign beat_wmask  = first_take ? alloc_mask : round_mask;
  assign beat_slots  = first_take ? alloc_slots : round_slots;

  // ==========================================================================
  // Marker record to the job issue
  // ==========================================================================
  // blank flags of the round, with the enable blank folded in
  reg [FLAGS_W-1:0] round_blank;
  always @(*) begin : b_round_blank
    integer res_index;
    for (res_index = 0; res_index < N_RES; res_index = res_index + 1)
    round_blank[res_index*N_BEAM+:N_BEAM] = blank_flags[res_index*N_BEAM+:N_BEAM] | {N_BEAM{eff_need_blank[res_index]}};
  end

  assign mark_take  = round_mark_take | cfg_mark_take;
  assign mark_round = round_mark_in;
  assign mark_jobs  = round_mark_in ? round_jobs : {N_RES{1'b0}};
  assign mark_rnd   = round_idx;
  assign mark_epoch = in_epoch;
  assign mark_beams = round_mark_in ? beams_present : {N_BEAM{1'b0}};
  assign mark_gap   = gap_flags;
  assign mark_blank = round_blank;
  assign mark_slots = round_slots;
  assign mark_time  = round_mark_in ? rt_time : last_time;

endmodule
