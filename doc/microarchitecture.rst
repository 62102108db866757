==================================
Ovalle-FRB microarchitecture
==================================

.. sectnum::

The block is a chain of valid/ready units on one clock. Samples flow one channel-sample per cycle from the ingest to the decimator, jobs flow from the decimator to the dedispersion engine, and trials, S/N values and points flow from the engine to the clusterer. Configuration is distributed as pending copies from the control unit, and each unit takes them when the epoch marker reaches it.

.. code-block:: text

   s_axis -> ingest -> norm_stats -> rfi -> norm_requant -> decimator -> dd_engine -> mf -> peak -> cluster -+-> trigger -> trig_*
               |                                             ^  |          |   ^                      |    +-> dma -> m_axi
               +------------- round time queue --------------+  |          v   |                      |
                                                                +- time <-------------- tag, retire --+
                                                                           state_mem        regs (APB4)

Units and files
===============

The table below lists the modules and their files.

=====================  ====================================  ===========================================
Module                 File                                  Job
=====================  ====================================  ===========================================
ovf_top                rtl/top/ovf_top.v                     unit instances and wiring
ovf_ingest             rtl/ingest/ovf_ingest.v               parser, round store and queue, emitter
ovf_ingest_skid        rtl/ingest/ovf_ingest_skid.v          registered input stage of the stream port
ovf_ingest_parse       rtl/ingest/ovf_ingest_parse.v         packet parsing, sequence check, round state
ovf_ingest_emit        rtl/ingest/ovf_ingest_emit.v          round emission, gap fill, flags, times
ovf_norm_stats         rtl/norm/ovf_norm_stats.v             seeding counts, statistics RAM, output FIFO
ovf_norm_score         rtl/norm/ovf_norm_score.v             z-score and sigma from the reciprocal square root
ovf_norm_update        rtl/norm/ovf_norm_update.v            clipped mean and variance update, write-back
ovf_rfi                rtl/rfi/ovf_rfi.v                     acceptance, block delay buffer, output
ovf_rfi_front          rtl/rfi/ovf_rfi_front.v               masks, channel clip, flag pipeline
ovf_rfi_spec           rtl/rfi/ovf_rfi_spec.v                zero-DM spectrum statistics and clip
ovf_rfi_sk             rtl/rfi/ovf_rfi_sk.v                  spectral-kurtosis sums and channel flags
ovf_norm_requant       rtl/norm/ovf_norm_requant.v           zero-DM subtraction, 4-bit requantization
ovf_decimator          rtl/decim/ovf_decimator.v             input skid buffers and decimator wiring
ovf_decim_round        rtl/decim/ovf_decim_round.v           round state, slot and tag credits
ovf_decim_sums         rtl/decim/ovf_decim_sums.v            running sums, requantization, job words
ovf_decim_jobs         rtl/decim/ovf_decim_jobs.v            job issue, time table
ovf_dd_engine          rtl/engine/ovf_dd_engine.v            plan-driven FDMT
ovf_dd_seq             rtl/engine/ovf_dd_seq.v               job sequencer and plan fetch
ovf_dd_stream_state    rtl/engine/ovf_dd_stream_state.v      step, warm-up and gap count per stream
ovf_dd_plan            rtl/engine/ovf_dd_plan.v              banked plan RAM and plan header
ovf_dd_jobbuf          rtl/engine/ovf_dd_jobbuf.v            job buffer, one RAM per slot
ovf_dd_issue           rtl/engine/ovf_dd_issue.v             operation queue, hazard checks, lane issue
ovf_dd_lane            rtl/engine/ovf_dd_lane.v              one lane with addresses, read wait and add
ovf_dd_bank_fifo       rtl/engine/ovf_dd_bank_fifo.v         banked FIFO (level FIFO, trial FIFO)
ovf_dd_trial_out       rtl/engine/ovf_dd_trial_out.v         trial FIFO, job fields, trial bus
ovf_state_mem          rtl/state_mem/ovf_state_mem.v         banked history store
ovf_state_bank         rtl/state_mem/ovf_state_bank.v        one bank with its buffers
ovf_xor_hash           rtl/state_mem/ovf_xor_hash.v          address to bank and row
ovf_mf                 rtl/detect/ovf_mf.v                   matched-filter control, stream state, stages
ovf_mf_ram             rtl/detect/ovf_mf_ram.v               history and statistics macros, bank registers
ovf_mf_tables          rtl/detect/ovf_mf_tables.v            seed and factor tables
ovf_mf_box             rtl/detect/ovf_mf_box.v               boxcar sums
ovf_mf_stats           rtl/detect/ovf_mf_stats.v             reciprocal sigma, statistics update, hold-off
ovf_mf_snr             rtl/detect/ovf_mf_snr.v               width products, best width, S/N
ovf_mf_mult            rtl/detect/ovf_mf_mult.v              pipelined multiplier
ovf_peak               rtl/detect/ovf_peak.v                 local maxima over DM and their runs
ovf_cluster            rtl/detect/ovf_cluster.v              friends-of-friends clustering, trigger hold
ovf_cluster_view       rtl/detect/ovf_cluster_view.v         selected beam's slots, registered selects
ovf_cluster_merge      rtl/detect/ovf_cluster_merge.v        linking test, merge, estimate point
ovf_cluster_order      rtl/detect/ovf_cluster_order.v        creation order of the open clusters
ovf_cluster_slots      rtl/detect/ovf_cluster_slots.v        one beam's slots behind a clock gate
ovf_cluster_scan       rtl/detect/ovf_cluster_scan.v         hold and close marks of the scan
ovf_cluster_emit       rtl/detect/ovf_cluster_emit.v         trigger and record packing
ovf_oldest             rtl/detect/ovf_oldest.v               first set entry under a pairwise order
ovf_trigger            rtl/output/ovf_trigger.v              trigger port
ovf_dma                rtl/output/ovf_dma.v                  record FIFO, AXI4 ring writer
ovf_regs               rtl/regs/ovf_regs.v                   APB4 registers, commit, counters
ovf_sram_sp            rtl/common/ovf_sram_sp.v              single-port RAM wrapper with sleep
ovf_sram_macro         rtl/common/ovf_sram_macro.v           one fakeram7 macro chosen by size
ovf_clock_gate         rtl/common/ovf_clock_gate.v           latch-based clock gate with test enable
ovf_reset_sync         rtl/common/ovf_reset_sync.v           reset release synchronizer
ovf_live_flag          rtl/common/ovf_live_flag.v            out-of-reset flag for ready outputs
ovf_fifo               rtl/common/ovf_fifo.v                 synchronous FIFO, flop storage
ovf_ram_fifo           rtl/common/ovf_ram_fifo.v             synchronous FIFO, RAM storage, flop head
ovf_rsqrt              rtl/common/ovf_rsqrt.v                pipelined reciprocal square root
=====================  ====================================  ===========================================

Every module except the generic ones (``ovf_sram_sp``, ``ovf_sram_macro``, ``ovf_clock_gate``, ``ovf_reset_sync``, ``ovf_live_flag``, ``ovf_fifo``, ``ovf_ram_fifo`` and ``ovf_oldest``) includes ``ovf_params.vh`` after its parameter list and takes the parameters N_BEAM, N_CHAN, N_DM and STREAM_WORDS, whether it uses them or not, so that one parameter set serves every instance. The generic modules take only their own parameters, if any. Modules that decode register fields also include ``ovf_regs.vh``.

Buses
=====

Signals of a bus carry the prefix of the unit that drives it. An input port of a unit has the name of the upstream unit's output, so ``ovf_top`` connects equal names.

Front-end sample bus
--------------------

The ingest, both normalizer modules and the RFI stage pass one beat per channel-sample. Every round ends with a round marker beat, and the ingest inserts a configuration marker beat when a commit starts a new epoch. Markers carry no sample and pass through every unit in order. The fields are given below with the ingest's prefix ``ing``. The same fields with the prefixes ``nst`` (norm_stats), ``rfi`` and ``nrq`` (norm_requant) form the later buses.

=============  ==========  =================================================================
Signal         Width       Meaning
=============  ==========  =================================================================
ing_valid      1           beat valid
ing_ready      1           beat accepted (driven by the consumer)
ing_mark       1           marker beat, no sample
ing_cfg        1           with ing_mark: configuration marker, otherwise round marker
ing_beam       BEAM_W      beam of the sample
ing_chan       CHAN_W      channel of the sample, 0 to N_CHAN-1 in order
ing_gap        1           the spectrum is a gap (filled) spectrum
ing_blank      1           the beam's history restarts at this spectrum
ing_epoch      EPOCH_W     configuration epoch of the round or marker
ing_x          8           raw sample (ingest bus only; also carried on the nst bus)
nst_z          12          z-score, signed Q7.4 (nst and rfi buses)
rfi_masked     1           the sample is masked (rfi bus)
nrq_q          4           requantized sample, signed (nrq bus)
=============  ==========  =================================================================

Within a round the spectra of the enabled beams come in beam order, each with its channels in order, then the round marker. gap and blank are constant across a spectrum. The round marker is accepted only while the round time queue can take the round's time, which the ingest pushes on ``ing_rt_valid``/``ing_rt_ready``/``ing_rt_time`` when the round marker is accepted. The queue (an ``ovf_fifo`` of ROUND_QUEUE_DEPTH entries in ``ovf_top``) presents it to the decimator as ``rtq_valid``/``rtq_ready``/``rtq_time``. The decimator takes beats and round times into two-entry skid buffers of its own, and consumes a round time together with the round marker that it belongs to.

Job interface
-------------

The decimator owns a job slot from allocation until it queues the job. It writes the job's samples into the engine's job buffer and then queues the job's descriptor. The engine releases slots in queue order with one ``eng_slot_free`` pulse per slot, once level 0 of that job is done. A job with no beams uses no slot.

The decimator checks its slot and tag credits against both the active and the pending resolution enables, and it decodes the pending ones from a registered copy of ``cfg_res_en`` to keep them off the input-to-ready path. A beat that changes the epoch waits while that copy differs from the port. The pending copies are stable from a commit until the epoch marker arrives, so in the block this wait does not occur.

=================  ==========  ===================================================================
Signal             Width       Meaning
=================  ==========  ===================================================================
dec_jb_valid       1           job buffer write, always accepted
dec_jb_slot        SLOT_W      job slot
dec_jb_beam        BEAM_W      beam
dec_jb_word        CHAN_W-4    channels 16 x word to 16 x word + 15
dec_jb_data        64          channel 16 x word + i in bits 4i+3:4i
dec_job_valid      1           job descriptor valid
dec_job_ready      1           job descriptor accepted
dec_job_slot       SLOT_W      slot holding the samples
dec_job_res        RES_W       resolution r
dec_job_rnd        RND_W       round index R of the last base spectrum
dec_job_tag        TAG_W       job tag, index into the time table
dec_job_epoch      EPOCH_W     epoch of the last base spectrum
dec_job_beams      N_BEAM      beams present, zero for an empty job
dec_job_blank      N_BEAM      the stream's blanking starts at this job
dec_job_gap        N_BEAM      the sample is a gap
dec_job_cfg        1           the job stands for a configuration marker
eng_slot_free      1           one slot released, in queue order
=================  ==========  ===================================================================

Tags are allocated in job order, one per job including empty jobs, and retired in the same order by ``clu_tag_retire`` when the clusterer has processed the job's end marker. The decimator holds the 64-bit time of each live tag in a table and returns it on ``dec_time`` through a flop, so ``dec_time`` gives the time of the tag that ``clu_time_tag`` held in the previous cycle.

The decimator-to-engine interface is an observation point: the testbench checks at ``dec_jb_*`` and ``dec_job_*`` that every spectrum enters dedispersion once per enabled resolution.

State-memory interface
----------------------

The state memory has ENGINE_LANES read ports and ENGINE_LANES write ports. Lane vectors are packed, lane l in bits (l+1) x W - 1 to l x W. Addresses are word addresses within a beam, r x STREAM_WORDS + ring word for resolution r.

=================  ======================  =============================================================
Signal             Width                   Meaning
=================  ======================  =============================================================
eng_sm_rd_valid    ENGINE_LANES            read request
eng_sm_rd_beam     ENGINE_LANES x BEAM_W   beam
eng_sm_rd_addr     ENGINE_LANES x          word address within the beam
                   SM_ADDR_W
sm_rd_stall        1                       registered; while low every valid read is accepted
sm_rd_data_valid   ENGINE_LANES            read data valid, STATE_READ_DELAY cycles after acceptance
sm_rd_data         ENGINE_LANES x STATE_W  read data, on the lane of the request
eng_sm_wr_valid    ENGINE_LANES            write request
eng_sm_wr_beam     ENGINE_LANES x BEAM_W   beam
eng_sm_wr_addr     ENGINE_LANES x          word address within the beam
                   SM_ADDR_W
eng_sm_wr_data     ENGINE_LANES x STATE_W  write data
sm_wr_ready        ENGINE_LANES            write accepted
eng_sm_sleep       N_BEAM                  the beam's macros sleep and lose their contents
=================  ======================  =============================================================

A read accepted in cycle c returns in cycle c + STATE_READ_DELAY the value of the youngest write to its word accepted before cycle c. Writes accepted in cycle c are ordered by lane, lane 0 first, and are not seen by reads accepted in cycle c. Reads and writes to a sleeping beam are not allowed, and a read of a word not written since the beam woke returns an undefined value.

The address passes through an XOR matrix: the bank is the low BANK_W address bits XORed with folds of the higher bits, and the row is the higher bits, which makes the map invertible and spreads strided accesses over the banks. The beam sits above the row, so each beam has its own macros. Each bank holds a read queue and a write buffer of STATE_WBUF_DEPTH entries. Reads take priority, writes drain on cycles without a read, and a read takes the youngest matching buffered write at acceptance. ``sm_rd_stall`` rises when any bank's read backlog or write-buffer occupancy could overflow within the next cycle's worst case, so it is never a combinational function of the requests. This is the banked-memory pattern of the paper on a two-port PCM virtually pipelined memory architecture (section IV, the pipelined memory with read and write reservation tables), without its PCM cell or queuing figures.

Each bank keeps one ``ovf_sram_sp`` per beam, built with STATE_IN_STAGES request stages and STATE_OUT_STAGES read data stages, so a RAM read takes L = 1 + STATE_IN_STAGES + STATE_OUT_STAGES cycles (3 at this chip). The table below follows a read accepted in cycle c and issued in cycle i.

==========  ========================  ============================================================================
Stage       Cycle                     Work
==========  ========================  ============================================================================
s0          c                         acceptance, XOR hash, entry into the bank's read queue
s1          i, from c + 1             issue from the read queue (or a write drained from the buffer), forwarding
request     i + 1 to i + IN_STAGES    registered copies of the enables, address and data, one per group of macros
macro       i + IN_STAGES             macro access
read data   up to i + L               registered levels of the read data mux tree
sr          i + L                     data with lane and tick into the return slot
out         c + STATE_READ_DELAY      ``sm_rd_data`` and ``sm_rd_data_valid``
==========  ========================  ============================================================================

A read must be issued by cycle c + STATE_READ_DELAY - 1 - L, so a bank's read queue holds at most STATE_READ_DELAY - 1 - L reads (6 at this chip), and the stall keeps it there. The lane, tick and forwarding result of an issued read travel beside the RAM stages and meet its data at stage sr. Requests pass the request stages in issue order, so a read issued before a write to its word finds the old value at the macro and a read issued after it finds the new one, as in the read queue. The sleep of a beam's macros rises STATE_READ_DELAY cycles after ``eng_sm_sleep`` so that accepted reads complete, passes the request stages with the enables, and falls with ``eng_sm_sleep``.

The parameters of ``ovf_sram_sp`` are given below.

===========  =======  =================================================================
Parameter    Default  Meaning
===========  =======  =================================================================
WIDTH        32       word width
DEPTH        256      words
IN_STAGES    0        request stages ahead of the macros
OUT_STAGES   0        registered levels of the read data mux tree
FLOP_BITS    4096     largest array kept in flops (never above the flow's 4,096 bits)
===========  =======  =================================================================

The RFI unit sets FLOP_BITS to 1,024 for its flag and mask RAMs, so they take fakeram7_128x64 macros at the chip size, which are smaller than 4,096 flops, and stay in flops at the test size. Its sample buffer (17 fakeram7_2048x39 macros at the chip size) and its flag RAMs are built with one request stage and one read data stage, so their reads take three cycles. The fetched descriptor fields wait in a delay line of the same length and meet the read data there, and the output FIFO holds six beats, so every fetch in flight has its place reserved and the stage still passes one sample per cycle.

Read data appears 1 + IN_STAGES + OUT_STAGES cycles after the request and holds until the data of the next read, in the macro and the flop mapping alike. In the macro mapping the last request stage has one register copy per group of four macros (fewer rows when a word spans several macro columns) with decoded chip enables, and each earlier stage has one copy per four copies of the next. The copies carry the keep attribute, so synthesis does not merge them back into one. Address and data copies load only with an access, which leaves the macro inputs still in idle cycles. Each macro takes its clock through an ``ovf_clock_gate`` enabled by the macro's own chip enable, so a macro sees a clock edge only in the cycles of its accesses, and none while its wrapper sleeps. The gate's test enable is tied low, because the macros are outside the scan chains. The first read data level selects among the macros of one group and each later level among four nodes. The sleep input travels with the request, so an access and a following sleep reach the macros in their order. Because the wrapper has no reset, an access already in the request stages completes even when the driving unit is reset.

Trial bus
---------

The engine emits, per job and per beam of the job, the N_DM trials in ascending order, then one end marker for the job. An empty job emits only the marker. Job fields are constant across a job. The bus is below with the engine's prefix. The matched filter's output (prefix ``mf``) and the peak finder's output (prefix ``pk``) carry the same job fields.

===================  ==========  =============================================================
Signal               Width       Meaning
===================  ==========  =============================================================
eng_tr_valid         1           beat valid
eng_tr_ready         1           beat accepted
eng_tr_mark          1           end marker of the job, no trial
eng_tr_beam          BEAM_W      beam
eng_tr_trial         DM_W        trial d
eng_tr_value         STATE_W     trial value, signed
eng_tr_res           RES_W       job resolution
eng_tr_rnd           RND_W       job round index
eng_tr_tag           TAG_W       job tag
eng_tr_epoch         EPOCH_W     job epoch
eng_tr_warm          1           the stream's history is valid at this step
eng_tr_since_gap     GAP_W       steps since the stream's last gap sample, saturating
===================  ==========  =============================================================

The engine-to-matched-filter interface is an observation point: every warm trial must equal the model's. The matched filter adds ``mf_snr`` (SN_W), ``mf_amp`` (AMP_W), ``mf_box`` (BOX_W, width index) and ``mf_live`` and drops the value and warm bit. The peak finder forwards points only, with ``pk_snr``, ``pk_amp``, ``pk_box``, ``pk_trial``, the run ends ``pk_run_lo`` and ``pk_run_hi`` and ``pk_gap``, and every job end marker.

Detection outputs
-----------------

The clusterer drives a trigger request and a record, neither with a ready.

=================  ==========  =============================================================
Signal             Width       Meaning
=================  ==========  =============================================================
clu_trg_valid      1           trigger request
clu_trg_beam       BEAM_W      beam
clu_trg_res        RES_W       resolution of the estimate point
clu_trg_trial      DM_W        trial of the estimate point
clu_trg_width      WIDTH_W     box width of the estimate point, in samples
clu_trg_snr        SN_W        S/N of the peak point
clu_trg_time       TIME_W      time of the estimate point
clu_rec_valid      1           closed record
clu_rec_data       RECORD_W    record, word 0 in bits 63:0
clu_epoch          EPOCH_W     epoch of the last end marker processed
clu_tag_retire     1           the oldest live tag is retired
clu_time_tag       TAG_W       tag whose time is wanted
dec_time           TIME_W      time of that tag (from the decimator)
=================  ==========  =============================================================

Ingest
======

The ingest takes the stream port through a two-beat register stage (``ovf_ingest_skid``) into the parser, which writes the data beats of each packet into a round store of two round buffers and pushes each closed round into a round queue of four entries. The emitter takes the queue's entries in order, reads the round store one word ahead of the sample bus and emits each round at one channel-sample per cycle, with gap spectra for the empty slots of enabled beams. The parser's states are given below.

=======  ======================================================================
State    Work
=======  ======================================================================
P_HDR    header taken, or an owed idle close made
P_CLS1   sequence difference to the open round
P_CLS2   packet class, buffer and queue room checked
P_WAIT   waiting for a free buffer or queue room
P_DATA   data beats written to the round store
P_DROP   beats dropped up to TLAST
=======  ======================================================================

A packet that opens a round needs a free buffer, and every packet that is not late needs room for two queue entries, one for the round it closes and one for the completion of the round it fills. The emitter frees buffers and entries as it finishes rounds, so a parser in P_WAIT is paced by the emitter. A held cycle at the port counts in CNT_STALL only while the parser waits and the emitter's output is held at the same time, by a beat that is not taken or by a round marker that waits for the round time queue.

The emitter forms a round's time by adding SPP to the previous round's time. After a resynchronization or a configuration change, and for the round after SEQ 2^48 - 1, it forms SEQ x SPP + TIME_EPOCH instead, one multiplier bit per cycle, because the new time does not follow from the previous one.

The input stage registers a flag that is set in each cycle in which the port is idle between packets. The parser counts the idle cycles of a stretch in round times, and each round time from the IDLE_ROUNDS-th to the (IDLE_ROUNDS + IDLE_FILL_MAX - 1)-th adds one owed close. An owed close is made in P_HDR ahead of the next header as soon as the round queue has room, and it closes the open round as a completed round closes, without a buffer. The counter of cycles within a round time has log2(ROUND_CYCLES) bits, so no wide counter lies on the path to the parser's state.

Decimator
=========

The decimator accepts one beat per cycle. Beats and round times first enter two-entry skid buffers (``ovf_fifo``), whose readies depend only on their own fill level, so the epoch compare, the credit checks and the round-time test act on the buffered beat and never reach ``nrq_ready`` or ``rtq_ready``. This adds one cycle of latency and changes nothing else at the ports. The stages behind the buffers are given below.

=========  ============================================================================================================
Stage      Work
=========  ============================================================================================================
d0         beat taken from the skid buffer, credits checked, slots of a new round allocated, sum RAM read
d1         running sum of every coarse resolution (previous sum, or zero for the first spectrum of a period)
d2         sums written back, requantization of every resolution
d3         samples staged into 16-channel job-buffer words, one register set per resolution
d4         one finished word per cycle to the job buffer, lowest resolution first
=========  ============================================================================================================

The running sums of one beam and channel share one RAM word, split into two banks by channel parity. A write-back that meets a read on its bank waits one cycle in that bank's hold register. A round marker records the round's jobs, and they are queued only after the marker has passed stage d3 and every staged word has reached the job buffer, so a job never overtakes its samples.

Dedispersion engine
===================

The sequencer breaks each job into groups of up to ENGINE_LANES plan operations of one beam and writes them into the 16-entry issue queue of ``ovf_dd_issue``. Each cycle the queue issues up to ENGINE_LANES operations in plan order, one per lane, and the lanes take them into stage 1 with their plan entry, beam, resolution, step and current operand. An operation that must wait stops every operation behind it in that cycle. The reasons to wait are listed below.

===========================================================  =============================================
Operation                                                    Waits until
===========================================================  =============================================
trial result or job marker, no trial credit left             the trial output returns a credit
ring write, no row slot free                                 the row FIFO frees a slot
first operation of a level, writes of its beam still open    every earlier write of its beam has completed
ADD at LAG 0 whose ring may be written in flight             every earlier write of its beam has completed
pop of a level FIFO value not yet in the prefetch buffer     the value reaches the prefetch buffer
move from a second job-buffer word in the cycle              the next cycle
slot release behind another release in the cycle             the next cycle
===========================================================  =============================================

The issue fields of the four oldest entries (the operation flags, the beam and the job-buffer word of a move) are held in a registered head window. The window moves on by the number of lanes issued and refills from the queue entries behind it or from a group written in the same cycle. Lanes issue as a prefix, so each lane is checked against every entry ahead of it in the window, whether or not that entry issues. The four checks therefore run in parallel from registers, and the number issued is the length of the prefix that passes.

Moves issued in one cycle must read the same job-buffer word. Each entry records, when it is written, whether its word equals that of the previous move in the queue. A move with another move ahead of it in the window waits when this flag shows a different word. A move behind a mismatch waits anyway, so the flag stands in for a comparison with the first move.

The payload of the lanes is read from the queue at the read pointer and goes only to the stage 1 registers. The state-memory stall arrives late in the cycle, so the lanes are chosen as if the state memory accepts, and the stall only clears the issue.

Write-back puts the ring writes of a row into the 16-row row FIFO. The row at its head moves into a register before it is offered to the state memory, whose write hash and bank occupancy prediction start from that register, so the FIFO's read multiplexer stays off the state memory's stall path. A row slot is returned when the row moves into the head register, and the head leaves when every lane of the row has been accepted.

The level hazard scoreboard counts, per beam, the writes issued and not yet completed. A level FIFO push and a suppressed ring write complete at write-back, and a ring write when the state memory accepts it. The writes issued in a cycle are held in their own count for one cycle and then added to the scoreboard, which keeps the adder off the issue path, and the level check reads both counts. No write completes in the cycle after its issue, so the delayed add changes no decision.

Every write of a beam's earlier levels has completed when its next level starts, so a ring read can meet a write still in flight only within its own level. A read at lag L names the word that its ring was given L steps earlier, and every ring is longer than its largest lag, so only a read at LAG 0 can name a word written in the same step. For each beam the issue stage keeps the lowest and highest ring base among the ring writes that have been in the head window since the beam's scoreboard was last empty. Every ring write in flight was in the window when it issued, so this range covers all of them. An ADD at LAG 0 waits like the first operation of a level when its read base lies in the range or equals the base of a ring write ahead of it in the window. The check compares bases, so it relies on the rings of a plan not overlapping, as the plan compiler lays them out. The plan compiler places the rings written by a level above those of the levels before it, so the reads of compiled plans fall below the range and never wait. The range is updated from the window registers, with the compares of every window entry against each other and against the range made in parallel, and the check reads only registers.

Matched filter
==============

The matched filter accepts one trial per cycle and returns its S/N to the output FIFO 18 cycles later. It never stalls in steady state. The stages are given below.

=========  ==========================================================================================
Stage      Work
=========  ==========================================================================================
0          trial accepted, read request held in the bank registers, live flag decided
1          seed read request on a seed step
3          history and statistics out of the macros, bank select
4          history and statistics registered, seed selected, history row written back
4 to 7     box sums
4 to 10    reciprocal square root of V
5          factor read request on an update step
7 to 11    numerator of each width, limited at zero, times its factor
11 to 14   largest product and its width, one compare level per stage
14 to 18   best product times the reciprocal sigma, shift and saturation
14 to 18   amplitude of the best product, shifted and saturated in stage 14, delayed to stage 18
18         output FIFO push, crossing test against THRESH.CAND
4 to 22    statistics update and hold-off count, statistics written back
=========  ==========================================================================================

Each beam has two banks of history and two of statistics, one for even and one for odd trials, with one row per resolution and trial pair. The RAMs are listed below. Every request to a bank is registered once per bank and then fanned out by the wrapper's request stage to groups of at most four macros. The read data comes back through the wrapper's output stage and the registered bank select, which sets the read latency at four cycles.

==========  ======  ======================  ================================  ===========  ===========
RAM         Copies  Words                   Word                              In stages    Out stages
==========  ======  ======================  ================================  ===========  ===========
history     2 x 4   N_RES x N_DM / 2        31 values of STATE_W bits         1            1
statistics  2 x 4   N_RES x N_DM / 2        mean, variance, hold-off count    1            1
seed        2       N_DM                    32 bits                           0            1
factor      2 x 10  N_DM                    16 bits                           0            1
==========  ======  ======================  ================================  ===========  ===========

The history write leaves the bank registers one cycle after stage 4 and the statistics write one cycle after stage 22, so both lie an odd number of cycles behind the read of the same bank. While trials alternate between the even and odd banks, a write therefore never needs the port of a read. After a bubble the incoming trial waits one cycle when a write would load the registers of its own bank in the same cycle. The statistics of a trial are read again only at the stream's next step, at least N_DM beats later, and the write reaches the macro 24 cycles after the read, so no forwarding is needed as long as N_DM exceeds 24. The bound checker asserts this at elaboration.

The seeded flag and the age since the seed of each stream sit in flops behind the beam's clock gate and are updated at trial 0 of every step. The incoming trial selects a precomputed flag for the update decision, and the live test against BOX_MAX + MF_SETTLE runs in stage 0 from a registered age, so neither compare lies on the path from the trial inputs. A new configuration epoch enters only into an empty pipeline, because the later stages read the active shift, clip, floor and threshold. The output FIFO holds 24 words, and the input accepts a trial only while the trials in flight and the FIFO's contents leave room for it.

The hold-off count H of every trial sits in the statistics word beside the mean and the variance, and a seed step reads it as zero. On an update step the best S/N of stage 18 is compared with the active THRESH.CAND (taken from ``cfg_thresh``), and the result travels beside the statistics to stage 22. There a crossing loads H with BOX_MAX and any other step decrements a nonzero H. Statistics are written back on seed and update steps only. An update step that crosses, or that read a nonzero H, writes back the mean and variance it read together with the new H. Factors are read on every update step, live or not, because the crossing test needs the S/N from the first update on.

The reciprocal sigma is positive and common to every width of a trial, so the best width is found on the ten products num_w x F_w, and one multiplier per trial applies the reciprocal to the winner. The S/N stage therefore holds eleven multipliers (ten of POS_W x 16 bits and one of (POS_W + 16) x 16 bits, with POS_W = STATE_W + 13), each cut into four slices and summed over two more stages. The products are POS_W + 16 bits wide (43 on the chip), so the compare tree takes one level per stage and finishes the last three candidates with three compares in parallel. The factor read is issued in stage 5, three stages ahead of the products, to fit this tree into the 18-cycle latency that the statistics update expects.

The amplitude is taken from the winning product in the candidate register of stage 14, beside the reciprocal multiplier. The product shifted right by AMP_SHIFT keeps POS_W + 4 bits (31 on the chip, 27 in the tests), and it saturates at 2^AMP_W - 1 when any bit above the lowest AMP_W of them is set. That test is an OR of a few register bits ahead of the stage 15 register, so it stays off the multiplier paths. The amplitude then travels beside the width index and leaves with the S/N in stage 18. Like the S/N and the width, it is forced to zero when the stream is not live, and the output FIFO word carries it, which widens the word by AMP_W bits in the FIFO's flops.

Peak finder
===========

The peak finder shifts each accepted trial into a window of 2 x RUN_REACH + 1 trials, newest first, and decides the trial at its centre as it leaves the centre. At that moment the RUN_REACH trials on either side are in view, so the local-maximum test and both runs of the point are formed from flops, with no search. Each entry carries a flag, set when it is accepted, that marks it as the next trial of the same beam after the entry before it. A run on either side is the unbroken prefix of entries that carry this link and reach the floor. The floor of the next centre is registered with the shift, which keeps its subtraction off the compares.

Every entry holds the trial's amplitude beside its S/N. With the floor, the shift also registers whether the next centre's S/N is at or above AMP_GATE. That bit chooses the floor, either the amplitude floor or the S/N floor widened to AMP_W bits, and it selects, for every entry, the value compared with it. The run stage therefore holds a 2:1 multiplexer driven from a flop and one AMP_W-bit compare per entry, and the centre's own amplitude travels with the point to ``pk_amp``.

The decision takes one stage and the run lengths, the run ends and the output register a second one. At RUN_REACH = 12 the window holds 25 trials of SN_W + AMP_W bits. The window, both stages and the output register advance together whenever the output register is free, so backpressure holds the whole finder. An end marker is not accepted while the centre or any trial to its right is held. It shifts empty entries in instead, at most RUN_REACH + 1 of them, and clears the window when it is accepted, so every window holds the trials of one job only and the marker leaves after the job's last point. A job therefore costs at most RUN_REACH + 1 cycles more than its trials.

The previous step's S/N of every stream and trial sits in two RAMs behind ``ovf_sram_sp``, one for even and one for odd trials, each N_BEAM x N_RES x N_DM / 2 words of SN_W bits at the address (beam x N_RES + resolution, d >> 1). An accepted trial reads its own bank, and its S/N (zero on a not-live step) waits in that bank's write buffer for the next cycle without a read there, which is the next cycle in steady state, because trials alternate between the banks. A trial that finds its bank's buffer still full is held for a cycle. The read data returns two cycles after the trial is accepted, while the trial sits at window index 0 or 1, and the compare sets the trial's rising flag, which travels with it to the centre. A word is read again only at the stream's next step, N_DM trials later, so no forwarding is needed.

Clusterer
=========

The clusterer takes one item from its point FIFO when it is idle or in the last cycle of the previous item. A point then passes four stages, one cycle each, and an end marker starts a scan. The table below lists the stages of a point.

=======  ======================================================================================
Stage    Work
=======  ======================================================================================
COMPARE  linking and peak tests against every slot of the point's beam, joining rules, peak order
         and estimate orders
SELECT   kept slot (or early-close victim), winning peak, free slot, floor, candidates above the
         peak, partial extents
MERGE    merged peak, estimate point, extents, flags and member counts
WRITE    slot write, valid bits, creation order, record of an early close
=======  ======================================================================================

The slots of each beam sit in their own ``ovf_cluster_slots`` behind a clock gate, which runs while the beam is enabled in the active or pending configuration or holds an open cluster. Inside it every slot has a second gate, opened for one cycle by the slot's write strobe, so the entry flops take the write as a gated clock and carry no enable. Valid bits and the creation order sit outside the gates. The creation order is one bit per pair of the N_BEAM x CLUSTER_SLOTS slots, set when the lower-numbered slot was opened first, so the other half of the relation is its complement. Instances of ``ovf_oldest`` find the kept slot or the victim, the winning peak and the best estimate within a beam, each under its own order, and the next pick of the scan across every beam.

Every select and strobe that reaches the slots of all beams starts at a flop. The beam view, the emission select (one bit per slot of every beam), the trigger and record strobes, the point FIFO's pop slot and the per-slot write, trigger-set and creation-order strobes are decoded a cycle early from the next state and the inputs that decide it, and registered. Each register holds exactly the value that the decode of the current state would give, so the cycle behaviour at the ports is that of the decoded state. MERGE always follows SELECT and WRITE always follows MERGE, so the trigger of an early-close victim is decided in SELECT and the slot write in MERGE. The beam view (``ovf_cluster_view``) has its own registered select for every slot of every beam, which also carries the slot's valid bit, so an invalid slot reads as zero in the view. No stage uses the fields of an invalid slot. The select is held in eight equal copies, each driving the AND-OR of one eighth of the slot entry's bits, so that no select flop fans out over a whole entry on its way into the merge. The copies carry the keep attribute, because synthesis would otherwise merge them into one.

COMPARE holds no adder chain. When the item register is loaded, it also takes the point's delay D, its box length b = w x 2^r, the window R - LINK_T on the last round, D + LINK_DELAY and D + LINK_DELAY + b for the low end of the delay span, the link keys R + LINK_DELAY - D and R + LINK_DELAY + b - D, the point's reach b - 1 and its extent reach + D. The reach and the extent are both (x << r) OR (2^r - 1), so only the extent needs a small adder. The round window holds when the last round less R - LINK_T is not negative.

Each slot holds its widest box W_C and its link key L - DELAY_MAX, which WRITE forms with one 24-bit subtraction from the point's round, the merged cluster's last round L. The delay window widens the span by K = min(b, W_C). Both of its ends move outwards as K grows, so each end holds when it holds for K = b and for K = W_C. The low end holds when D + LINK_DELAY + b is at least DELAY_MIN and D + LINK_DELAY + W_C - DELAY_MIN is not negative. Because R is never before L, the high end, D <= DELAY_MAX + LINK_DELAY + K + (R - L), holds when the point's link key with b less the slot's is not negative and its plain link key plus W_C less the slot's is not negative. Each slot therefore takes a comparison and a three-input sum for the low end and a subtraction and a three-input sum of 24 bits for the high end, in parallel with the round window's subtraction. LINK_DELAY stays on the point's side, because a configuration marker can change it while clusters are open.

SELECT reduces the widest boxes of the joined slots over pairs, and MERGE takes the largest of them and b.

Each slot holds its peak's round P and key P - D_P, written with the peak. The box starts after P when P + reach - R is negative, and after P + max(0, D - D_P) when that holds and P - D_P + extent - R is negative as well, so each slot takes two three-input sums in parallel with the linking test. The linked slots then split into those that have not triggered and those that have, an ``ovf_oldest`` under the creation order picks the earliest triggered one, and a follower among the untriggered ones drops the triggered ones. The follower bit of a slot is written with the entry, set when the point was late for any triggered slot or a joined slot was a follower.

Each slot holds an estimate point (S/N, amplitude, resolution, own trial, run ends, width, round, time and epoch), its ridge ends and its reported trial beside its peak, and a peak flag that is set when the estimate is the peak point itself. A point's run ends and amplitude travel with it through the point FIFO. The run ends reach only the ridge ends, because the linking test and the delay span use the point's own trial. Candidates of the estimate choice are compared by a rank key of the resolution, a bright bit that is set when the S/N is at or above AMP_GATE, and then the amplitude of a bright point or the S/N of any other. Within one resolution a bright point has a higher S/N than every point that is not bright, so comparing keys gives the pairwise rule of the interface specification. COMPARE compares the keys of the beam's estimates pairwise and registers two orders: the rank order (the higher key, then the earlier opening) and the strict order of the keys alone. It also registers, for every estimate, whether its key is at least the point's and whether it is higher. SELECT registers the floor S - (S >> EST_SHIFT) of the merged peak's S/N and, from the winning peak, which candidates lie above the merged peak. The merged peak is the point or the peak of a joined slot. In the second case that slot's estimate either is the peak, as its peak flag shows, or lies above it and reaches the floor, because it was chosen under the same peak. MERGE keeps the peak as the estimate when the peak is the point or its slot's estimate and no candidate at or above the floor lies above it. Otherwise it takes the best-ranked of the joined estimates and the point among those at or above the floor, where the point loses a tie. The result equals that of the ordered rule in the interface specification, ties included, and needs no amplitude of the peak. The written peak flag is set when the peak was kept. The trigger and the record take their position from the estimate and their S/N from the peak.

The ridge ends follow the estimate. COMPARE tests every slot's estimate against the point for the same resolution and a round no more than 2^r back, with the point's S/N floor for an estimate beside the point and the estimate's own floor for the point beside it. SELECT reduces the own run ends of the joined estimates beside the point over pairs of slots, and forms for every slot its ends widened by the point's when the point lies beside it, or the own run of its estimate when that estimate is bright. MERGE takes the point's run widened by the first set when the point is the estimate, or the point's run alone when the point is bright, and otherwise the second set's entry of the estimate's slot. The reported trial is formed from the merged ends with one adder in WRITE, or taken as the estimate's own trial when the ridge reaches an end of the trial range, and ``ovf_cluster_emit`` reads it from its own field. ``ovf_cluster_emit`` selects the emitted slot with the registered one-hot select and packs the trigger and the record.

The scan (``ovf_cluster_scan``) spends one cycle per beam marking the held peaks and the expired clusters. It then takes the marked clusters one at a time in creation order, held peaks first, with a pick cycle and an emit cycle each and one more cycle for a record after a trigger at close. The next item waits for the scan, so the longest scan is N_BEAM + 5 x N_BEAM x CLUSTER_SLOTS + 2 cycles.

DMA
===

The DMA queues the clusterer's records in a record FIFO of RECORD_FIFO_DEPTH records and writes each one as a burst of four 64-bit beats. A launch takes the head record when the DMA is enabled, neither ERR nor DRAIN is set, the ring has room, fewer than DMA_OUTSTANDING bursts are outstanding, the previous burst has loaded its last beat and the AW register is free or being accepted. The launch loads the slot address into the AW register and starts the beat counter, so AW and W run independently. Beats are selected from the head record into the W register, and the head pops when its last beat is loaded. A head record that finds the DMA disabled, halted or the ring full while no burst is loading is popped and dropped, one per cycle. Drops from the input, the head and discarded responses can meet in one cycle, so they are kept as a debt that raises ``dma_evt_drop`` once per cycle.

The record FIFO is ``ovf_ram_fifo``, which keeps its records in one ``ovf_sram_sp`` of RECORD_FIFO_DEPTH words of RECORD_W bits behind a head of flops. The wrapper's table maps the RAM to ten fakeram7_64x28 macros in synthesis. Its parts are given below for the DMA's settings of one request stage and no read data stage. The request stage keeps the macro pins away from the record input, which comes straight from a port and would otherwise need hold buffers on every data pin after clock tree synthesis.

==============  ================================  ==============================================
Part            Size                              Job
==============  ================================  ==============================================
count           0 to RECORD_FIFO_DEPTH            ``in_ready``, the full test
RAM             RECORD_FIFO_DEPTH x RECORD_W      records behind the head
read pipeline   1 + IN_STAGES + OUT_STAGES (2)    RAM reads not yet in the head
head            read latency + 2 (4 records)      ``out_data``, source of the beat select
==============  ================================  ==============================================

A record is written straight into the head when the RAM and the read pipeline are empty and the head has a free slot, so an empty FIFO shows a record in the next cycle and passes one per cycle. Any other record is written to the RAM. The RAM has one port, and a write always takes it, because the record input has no ready. A read is issued when the port is free, the RAM holds a record and the head will have a slot for the data once the reads in flight have returned. These decisions use registered state and the record valid only, never the pop, so the DMA's launch and drop logic stays off the macro pins. The head therefore holds one record more than the read latency needs, and the RAM supplies one pop per cycle.

The count covers the RAM, the read pipeline and the head, and ``in_ready`` depends on the count alone. The FIFO therefore holds exactly RECORD_FIFO_DEPTH records and refuses a record in a cycle in which it is full, even if the head pops. A record that passes through the RAM costs a write and a read, so while records wait in the RAM the FIFO moves at most one record every two cycles. The AXI side takes at most one record every four cycles, so the limit matters only to the head drop, which pops one record per cycle. While records keep arriving, the drop can fall behind them, and the records it has not reached stay queued for the next launch or drop. Every record is still written or counted as dropped exactly once.

The RAM's sleep input is tied low. ``m_axi_bready`` is gated by the unit's out-of-reset flag (``dma_live_q``, an ``ovf_live_flag``).

Configuration distribution
==========================

The control unit drives the pending copy of every shadowed register as ``cfg_<register>`` (32 bits each, for example ``cfg_norm_ctrl``), with ``cfg_time_epoch`` as 64 bits, and ``cfg_epoch``, ``cfg_plan_bank`` and ``cfg_mask_bank``. Each unit holds active copies of the fields it uses, reset to the register reset values, and loads them from the pending copies when it takes a beat, job or trial whose epoch differs from its active epoch. The pending copies stay stable from a commit until the marker has passed the clusterer, so every unit loads the same values.

Window writes reach the units on one bus: ``win_wr_valid``, ``win_wr_sel`` (3 bits: 0 plan header, 1 channel mask, 2 seed, 3 factor, 4 plan entries), ``win_wr_addr`` (16 bits, the word index within the window) and ``win_wr_data`` (32 bits). ``win_wr_bank`` gives the copy written. The engine takes the plan and its header, the matched filter the seeds and factors, and the RFI stage the masks. Writes always land in the inactive copy, so they never meet the reads of the active one. The engine's plan and the matched filter's tables register the bus on entry, because it fans out to every copy of their tables, so their writes land one cycle after the others.

Events and status
=================

Every unit drives a one-cycle pulse per counted event. ``ovf_top`` packs them into ``evt`` (N_COUNTERS bits, bit i for counter i) for the control unit, and the interrupt sources into ``irq_src`` (N_IRQ bits). Commit completion is detected by the control unit itself from ``clu_epoch``.

Reset
=====

``ovf_top`` passes ``rst_n`` through ``ovf_reset_sync``, which asserts its output at once and releases it on the second rising edge of ``clk`` after ``rst_n`` rises. The synchronized reset reaches the asynchronous reset pins of the units' flops and no other pin. RAMs and the register stages of ``ovf_sram_sp`` are not reset.

A unit whose input must be refused during reset holds its own out-of-reset flag, an ``ovf_live_flag`` instance (``u_live``) whose flop is cleared by the reset and set by the first clock edge after it, and ANDs the flag into its ready outputs. The reset net therefore never enters a data path, and its tree is timed for recovery and removal only. The gated inputs refuse a transfer in the first cycle after the internal reset ends and can accept one from the second, which at the ports applies to ``s_axis_tready`` and ``m_axi_bready``. The ingest's port ready is itself a register that is cleared by the reset and set at the first edge after it, so it serves as the flag of that port. The flags are listed below.

=================  ===========  ==============================================
Module             Flag         Outputs gated
=================  ===========  ==============================================
ovf_ingest_skid    sk_ready_q   ``s_axis_tready`` (the ready register itself)
ovf_norm_stats     nst_live_q   ``ing_ready``
ovf_rfi            rfi_live_q   ``nst_ready``
ovf_norm_requant   nrq_live_q   ``rfi_ready``
ovf_decimator      dec_live_q   ``nrq_ready``, ``rtq_ready``
ovf_dd_engine      eng_live_q   ``dec_job_ready``, job buffer writes
ovf_dma            dma_live_q   ``m_axi_bready``
=================  ===========  ==============================================

The engine ignores job buffer writes until its flag is set. No write is lost, because the decimator's own flag rises at the same edge and a job buffer write always follows an accepted sample. The state memory, matched filter, peak finder, clusterer and trigger need no flag, because every valid input they see comes from a reset flop of the unit before them. The control unit takes an APB access from the first cycle, and ``pready`` is its registered phase bit.
