==================================
Ovalle-FRB verification plan
==================================

.. sectnum::

The block is verified against one transaction-level reference model, described in the model document and written from the interface specification. The model tests in ``dv/model/tests`` run with pytest in about a minute. Of them 208 pass and 11 are strict expected failures, each for an open finding of the design review (``python3 -m pytest dv/model/tests``). The top-level tests in ``dv/tests/top`` drive ``ovf_top`` at the test size with cocotb on Verilator, from random initial state with assertions on, and compare it with the model at the ports and at the observation points ``dec_job_*``, ``dec_jb_*``, ``eng_tr_*`` and ``mf_*``. Expected values come from the model only.

Bus models
==========

The bus models in ``dv/bfm`` wake Python on the clock only while a transfer is pending. Idle stretches pass with a timer. The table below lists them.

=====================  ==========================================================================
Model                  Behaviour
=====================  ==========================================================================
AxisSource             spectra from prepared beat lists, random source gaps,
                       every beat driven while the clock is low and offered at the first rising
                       edge after the call
ApbMaster              APB4 reads and writes, each driven from a falling edge with a setup phase,
                       PSLVERR returned and checked
AxiWriteSlave          host memory, random AWREADY, WREADY and BVALID driven from the falling edge,
                       BVALID held with its response until BREADY, response delays and errors,
                       address and response times for the ring checker, reset with the block, and
                       optionally stalls of each channel on their own, long response delays and
                       checks of the AW and W handshakes
TriggerMonitor         every ``trig_valid`` cycle with its payload
CrossingMonitor        every live ``mf_*`` trial at or above the run's lowest THRESH.TRIG, and every
                       job end marker, filtered in the simulator by the bound module
                       ``ovf_mf_crossing_mon``
HandshakeMonitor       accepted beats of a valid/ready bus (``dec_job``, and ``eng_tr`` in a window)
WriteMonitor           every write of the job buffer (``dec_jb``)
=====================  ==========================================================================

AxisSource and AxiWriteSlave never write a port in the time step of a rising edge. A value written from a timer that ends at a rising edge is taken by that edge, while the same value written after a wait on that edge is taken by the next one, so such a model would put a beat, a gap or a response one cycle early depending on how the caller reached the time step. AxisSource therefore drives from the falling edge, or at once when the call comes while the clock is low, and drops TVALID at the falling edge after the last handshake of a packet. A gap of n cycles leaves TVALID low at exactly n rising edges. AxiWriteSlave drives every cycle from the falling edge before the rising edge that samples it, and ends its response sleep half a cycle before the edge it waits for, so that BVALID is sampled high exactly the drawn delay d (at least one cycle) after the handshake that completes a burst.

``dv/tests/unit/bfm/test_bfm.py`` checks these rules on a stub (``ovf_bus_stub``) that has the top-level stream and AXI port names, a registered TREADY and BREADY pattern and a write master. Its five tests cover calls from five points of the cycle, caller and source gaps, back-to-back packets under TREADY stalls, the response delay from 1 to 20 cycles, and 24 bursts under random readies, BREADY stalls, long delays and SLVERR responses.

The bound checker ``ovf_bus_chk`` asserts the handshake rules at the ports of ``ovf_top`` in every top-level build that holds the bound checkers and in ``make gls-rtl``, and at the stub's ports in test_bfm.py. The table below lists its assertions.

==========================  ===================================================================
Assertion                   Rule
==========================  ===================================================================
a_tvalid_held               TVALID stays high until TREADY
a_tpayload_stable           TDATA and TLAST hold while TVALID is high and TREADY low
a_awvalid_held              AWVALID stays high until AWREADY, with every AW field held
a_wvalid_held               WVALID stays high until WREADY, with WDATA, WSTRB and WLAST held
a_bvalid_held               BVALID stays high until BREADY, with BRESP and BID held
a_response_after_burst      BVALID only for a burst whose address and last data beat were
                            taken at an earlier edge, so there is never more than one response
                            per burst
==========================  ===================================================================

Top-level tests
===============

Every scenario is one cocotb test and one pytest entry. The first entry builds ``ovf_top`` once, and the selected scenarios then run as parallel simulator processes from that build, longest first, each in its own folder under ``build/top/runs``. ``OVF_TOP_JOBS`` sets the number of processes (by default the number of cores, at most eight), and ``OVF_BUILD_ROOT`` moves the build folder, so that two runs with different roots never share a build. Only the signals of ``ovf_top`` itself are public to VPI, through a Verilator control file written by the build helper, because the runner's default of making every signal public slows the model almost fourfold. Each scenario carries a cycle watchdog of twice its simulated length. A scenario that searches commits the deployed register values of the interface specification (section Deployed values) with its own beams, resolutions and thresholds, and loads SEED and FACTOR compiled for the deployed gain.

The table below gives each scenario with its traffic, its simulated length and its wall time. Every scenario with pulses checks each pulse it can find for a trigger within 64 rounds and for the reported point (the record, or the trigger where the cluster has not closed) within one trial in DM and one sample in time at the reported resolution. Where the plan's trials are closer than one sample of delay (the 31-sample plan of the shorter scenarios has 0.24 samples per trial), one sample of delay at the reported resolution stands for the trial, because no plan resolves DM more finely than that. The wall times are for scale only. Most were measured on older RTL with four or five scenarios in parallel on a machine whose load stayed between 50 and 70, where each process got about 12% of a core, so they are about eight times what an idle machine gives. The two wide x4 scenarios give the range of runs of the present tree with four scenarios in parallel on a shared machine. The longest scenario of ``make test`` (``test_pulses_full_rate``, 2.8 million cycles) needs about 190 s of CPU time with the reference model included, and ``test_sensitivity_grid`` (10.8 million cycles) about 700 s, which is why it stays in ``make test-long``.

=================================  ===================================================================  ======  ==========
Test                               Traffic                                                              Rounds  Wall time
=================================  ===================================================================  ======  ==========
test_register_reset_and_access     APB only                                                             0       12 s
test_commit_rules                  commits with no beam, threshold commit, 8 rounds                     8       22 s
test_beams_without_plan            beams enabled after reset without a plan swap, then a plan swap      637     114 s
test_reset_release                 power-on reset and a reset shorter than one clock, one packet each   0       3 s
test_reset_in_traffic              reset with packets, APB and AXI bursts in flight, then 200 rounds    360     293 s
test_dma_ring_and_errors           groups of four records, responses held up to 8,000 cycles, SLVERR    360     42 s
test_every_trial_crosses           candidate threshold 0 for 12 rounds at x1, x2 and x4                 300     529 s
test_dm0_burst_on_pulse            flat and sloped bursts of 3 and 12 sigma inside pulse sweeps         700     675 s
test_decimation_boundary           pulses whose edges fall inside x2 and x4 samples                     740     998 s
test_gaps_and_restart              lost packet, silent beam, sequence restart at 0                      1,100   1,731 s
test_plan_change_in_flight         plan swap with sweeps in flight                                      700     1,003 s
test_beam_sleep_and_wake           beam 2 asleep for 200 rounds, full-range plan                        900     1,600 s
test_repeat_pulse                  two pulses at one DM per beam, 96 rounds apart                       640     603 s
test_pulses_full_rate              four beams, five resolutions, random AW, W and B backpressure        1,100   1,549 s
test_host_ring_stress              random AW, W and B stalls, responses held up to 12,000 cycles,       400     75 to 140 s
                                   software ring service and interrupt handler over APB, seeds 1 and
                                   2 (3 to 6 long)
test_early_close_in_pulse          a pulse and eight narrow pulses in four low-DM lanes of beam 0       330     40 s
test_sequence_wrap_time            SPP 16 and TIME_EPOCH 2^32, first round 41 below the sequence wrap   220     28 s
test_forward_step_across_wrap      as above, with a forward step whose filled rounds cross the wrap     220     28 s
test_stall_counts_only_full_queue  back-to-back packets with no resolution (four beams, one beam),      672     18 s
                                   then with every resolution above the engine's rate
test_input_stops_at_end_of_scan    one pulse per beam at x1, input stopped after round 213, LINK_T 32   214     25 s
test_input_stops_after_pulse       one pulse per beam, input stopped 2 to 11 rounds after them          252     27 s
test_resume_after_idle_close       input resumed with old sequence numbers, then ahead, after idle      200     21 s
                                   closes
test_ring_read_after_write         ADDs reading a ring word written earlier in their step, three plans  510     46 s
test_one_record_per_pulse          23 isolated pulses of widths 5 to 9, one beam in turn                1,500   113 s
test_wide_pulse_position           one bright 32-sample pulse per beam at trials 105 to 123             660     52 s
test_wide_pulses_x4                eight pulses of 64 to 96 samples on x4 trials, x4 alone,             2,194   150 to 190 s
                                   NORM_CTRL.SHIFT 4
test_wide_pulses_x1_to_x8          six such pulses with x1 to x8 at full rate                           2,002   264 to 340 s
test_bright_wide_pulses            three sets of one bright 32-sample pulse per beam at trials drawn    1,140   220 s
                                   from 96 to 127
test_bright_wide_pulses_x1_to_x8   one bright 32-sample pulse per beam with x1 to x8 at full rate,      1,467   523 s
                                   two of them at trials 89 and 90
test_wide_pulse_dm_bright          one bright 32-sample pulse per beam at a trial drawn from 96 to      660     190 s
                                   127, at full rate
test_wide_pulse_dm_middle          such pulses at about 1 sigma a sample, from another seed             660     190 s
test_sim_speed                     idle, then full rate with monitors idle and on                       120     126 s
test_sensitivity_grid              38 pulses over DM, width and phase at x1 to x8, narrow first (long)  2,989   1,605 s
test_sensitivity_grid_shuffled     the same pulses in a shuffled order (long)                           3,112   1,259 s
test_false_alarm_rate              pure noise at the threshold for 100 expected events (long)           1,200   1,600 s
=================================  ===================================================================  ======  ==========

The DMA scenario holds responses for 4,000 to 8,000 cycles and closes its records in groups of four into a ring of four entries, because records that close one at a time, thousands of cycles apart, never meet more than two bursts outstanding. With it the top reaches four bursts outstanding and issues no fifth. Its time in the table was measured alone, at a load near 25.

Sensitivity grid
----------------

``test_top_detect.py`` scores the sensitivity target on a grid of pulses. The grid holds 32 pulses at delays of 6, 30, 64 and 110 base samples, widths of 1, 3, 8 and 16 base samples and arrival phases of 0 and 0.5 of a sample, all at S/N 20. Two bright wide pulses (width 32, delays 40 and 90, S/N 40) and four low-DM wide pulses (widths 16 and 32, delays 12 to 32, S/N 20) are added. The pulses are dealt to the four beams in turn, and each pulse reaches the top of the band 64 rounds after the previous pulse of its beam has ended. Resolutions x1 to x8 are searched at full rate, one round every 2,289 cycles. At full rate CNT_STALL stays at zero in both grids. ``test_sensitivity_grid`` sends the pulses narrowest first. ``test_sensitivity_grid_shuffled`` sends them in an order drawn once with seed 7, so that wide and bright pulses also come before narrow ones on a beam.

The amplitude of each pulse is set so that the float64 search of the model, run on the pulse alone without noise, finds exactly its nominal S/N. This search is the sensitivity reference of the model document (exact normalization, zero-DM subtraction, nearest-sample delays, the ten boxcars over their exact noise sigma, x1 to x8). At equal amplitude it finds 0.82 to 0.995 of the exact-template S/N, the lowest for one-sample pulses split over two samples. The reference of each pulse is the same search on the noisy input that the block receives. A pulse scores the highest S/N among the records of its beam that end from 48 rounds before the pulse to 48 rounds plus its width after it, and its ratio is that S/N over the reference. The target is a mean ratio of at least 0.90 with no pulse below 0.75. The ratio to the exact-template S/N is logged for information.

Each pulse must also be reported within one trial and one sample at the reported resolution and get a matching trigger within 64 spectra. The scenarios compare every job, trigger, record and counter with the model as well, and check the third invariant and the latency of every trigger after its cluster's peak.

Trigger latency
---------------

``Bench.check_pulses`` measures the latency of each pulse from the round that completes the pulse at the resolution of its trigger to the first trigger that matches the pulse in beam, DM and time. It logs the largest value in spectra, so every scenario that checks pulses reports it. The latency is always taken from the injected pulse, never from a position that the block reports.

``Bench.check_crossings`` checks the third invariant at the matched filter's output. The bound module ``ovf_mf_crossing_mon`` is compiled into every top-level build and passes to Python every live trial whose ``mf_snr`` is at or above the lowest THRESH.TRIG committed in the run, together with every job end marker, so the bench wakes only for those beats. The S/N is taken at the width that the interface specification gives ``mf_snr`` (SN_W bits), and the check fails if ``mf_snr`` has another width. A trial is a crossing when its S/N is at or above the THRESH.TRIG of its job's epoch. The check runs over the jobs whose end markers have passed the matched filter and applies the rules below.

* Every crossing equals the model's S/N for its beam, resolution, round and trial, and every crossing of the model is seen.
* Each crossing is held by a point of the model. A crossing that is not itself a point fails one of the peak finder's tests, so it is charged to the trial or step that beat it: trial d - 1 while its S/N is at least that of d, otherwise trial d + 1 while its S/N is higher, otherwise trial d at the stream's previous step while that S/N was higher. Each move goes to an S/N at least as high, so the walk ends at a point.
* The cluster that holds the point, after every merge it went through, must raise its trigger on ``trig_*`` before round R + 64 is sent, where R is the round index of the crossing's job. Its trigger is the model's trigger of that cluster, paired in order with the block's trigger of the same payload.

The number of crossings and the largest latency from a crossing's round to its trigger are logged. A crossing whose cluster has not triggered in the model is not yet due while the model has processed fewer than 64 rounds after it, and is a breach otherwise. Every top-level scenario runs this check except ``test_sim_speed``, which feeds no model, and ``test_stall_counts_only_full_queue``, whose last phase lies outside the input-rate condition. ``test_beams_without_plan`` feeds the model from reset, and gives the model's engine the rule that a job whose plan copy is not loaded runs no operation.

``Bench.check_trigger_latency`` checks every trigger, including those of noise, against the round of its cluster's peak point. Every block trigger, paired in order with the model trigger of equal payload, must come within 64 spectra of that round. The grid and false-alarm scenarios run this check as well.

The bound holds only within the input-rate condition of the interface specification (section Latency), so every latency check also requires CNT_STALL = 0 for its run. ``check_pulses``, ``crossing_failures`` and ``check_trigger_latency`` each read CNT_STALL over APB when they run and log it with their figures. ``check_crossings`` and ``check_trigger_latency`` fail at once when it is not zero. The scenarios of ``test_top.py`` that call ``crossing_failures`` judge it as the target "input rate" after every other check, so an expected-failure mark excuses a stall only where ``KNOWN_MISSES`` names that target. The review and host-ring scenarios fail on it beside their own latency checks. A count read before the last round was sent fails the check, because it does not cover the run. A reset in traffic clears the counter together with the model, so ``test_reset_in_traffic`` is judged on the run after its reset.

Several scenarios send rounds faster than full rate with fewer resolutions enabled. One round every 1,200 cycles at x1 alone is sent by ``test_dm0_burst_on_pulse``, ``test_dma_ring_and_errors``, ``test_repeat_pulse``, ``test_beams_without_plan``, ``test_reset_in_traffic``, ``test_early_close_in_pulse`` and every host-ring seed, and one every 1,200 cycles at x4 alone by ``test_wide_pulses_x4``. ``test_false_alarm_rate`` sends one every 1,600 cycles at x1 and x2. The engine keeps up with such a run only if CNT_STALL stays at zero, which held in every one of them.

The table below gives the figures of the grid runs on the present RTL at full rate (``make test-long``). The block's records, triggers and counters equal the model's in both grids.

=========================  ============  =====  ======  ==========  ===  ==========  =======  ==============================
Configuration              Order         Mean   Lowest  Below 0.75  Off  No trigger  Latency  Source
=========================  ============  =====  ======  ==========  ===  ==========  =======  ==============================
full rate                  narrow first  0.920  0.777   0 of 38     2    2           20.9     test_sensitivity_grid
full rate                  shuffled      0.914  0.792   0 of 38     3    2           20.9     test_sensitivity_grid_shuffled
=========================  ============  =====  ======  ==========  ===  ==========  =======  ==============================

Every trigger of both grids came within 19.9 spectra of its cluster's peak. Both grids break the third invariant for 223 of 31,688 crossings (narrow first) and 218 of 30,550 (shuffled), the latest 76.9 spectra after its crossing, because the hold counts from the peak (R-5). The exact-template ratio is 0.881 narrow first and 0.872 shuffled.

The latency from the completing round to the matching trigger was measured in the short scenarios on the present RTL. The largest values were 48.4 spectra in test_input_stops_after_pulse, where idle closes stand in for the rounds after the pulse, 23.8 in test_input_stops_at_end_of_scan, 21.8 in test_repeat_pulse, 20.9 in test_pulses_full_rate, 20.8 in test_dm0_burst_on_pulse and test_one_record_per_pulse, 20.7 in test_beams_without_plan, 19.9 in test_beam_sleep_and_wake, 18.9 in test_gaps_and_restart, 18.7 in test_plan_change_in_flight and 17.6 in test_decimation_boundary. The largest latency from a crossing to its trigger was 55.4 spectra in test_input_stops_after_pulse, 48.4 in test_repeat_pulse, 45.2 in test_beam_sleep_and_wake, 37.3 in test_beams_without_plan and 34.6 or less in the other scenarios without a mark for the third invariant, and 41.8 in test_false_alarm_rate.

A triggered cluster takes a point only when the point's box starts by the peak round plus the delay difference, and a later point opens a follower cluster that the triggered one cannot absorb. A pulse that follows a bright or wide pulse on its beam therefore gets its own record and trigger, although the widest box of the coarse resolution that found the first pulse holds it for 32 of its samples (256 rounds at x8). The shuffled order tests this, because it puts a delay-30 and a delay-6 pulse of beam 2 behind the delay-90 bright pulse, and the low-DM pulse of delay 16 on beam 1 behind the delay-40 bright pulse.

Two of the pulses counted under Off in each order are estimate positions on a ridge that runs diagonally over trials and rounds. On such a ridge the S/N of neighbouring steps is equal within about 1%, so noise picks the estimate's step, and the ridge ends cover only the steps within one sample of it. These two have no matching trigger. The third of the shuffled order is the delay-30 pulse of beam 2 behind the bright pulse. Its trigger is in place, but its cluster keeps taking the x4 and x8 boxes that still hold the pulse up to 54 rounds after it ends, and the record reports x8 trial 11, 6 samples late (LC-12).

Host ring stress
----------------

``test_top_host.py`` drives the host side of the DMA for 400 rounds at 1,200 cycles per round. The 31-sample plan runs at x1 with three pulses per beam every 20 rounds at delays 4, 15 and 26, LINK_T and LINK_DELAY of 4 and both thresholds at 7, so that 110 to 150 records close per run, in groups at the job end markers. Seeds 1 to 5 close no cluster early and seed 6 closes 4, so the interrupt handler meets EARLY_CLOSE only in ``make test-long``. The AXI slave gives AWREADY, WREADY and BVALID with probabilities 0.7, 0.7 and 0.6 per cycle, and each channel also enters stalls of its own, of up to 400, 400 and 300 cycles. Of the responses, 8% are held 2,000 to 12,000 cycles. Software shares the APB master with the bench. It wakes every 200 to 4,000 cycles, and with probability 0.1 stays away for 10,000 to 40,000 cycles, so that the ring stays full while records close. At each wake it reads DMA_WR_IDX, takes a random number of the new records from host memory and writes DMA_RD_IDX. At every second wake on average it also reads the counters and status registers, and at one wake in 25 it clears DMA_CTRL.EN for 3,000 to 15,000 cycles. An interrupt handler serves ``irq`` with RECORD, DROP, TRIGGER, AXI_ERR, PLAN_ERR and INGEST enabled. It reads IRQ_STATUS, serves the ring on RECORD at about every second call and clears the bits it read. The seed selects the stimulus, the stalls, the software timing and DMA_CTRL.LOG2, which is 3, 2, 0 and 1 for seeds 1 to 4 and repeats from there. ``make test`` runs seeds 1 and 2 as parallel processes, and ``make test-long`` runs seeds 3 to 6. Each seed simulates about 600,000 cycles.

The checks of the scenario are given below.

=====================  ==================================================================================================
Check                  Rule
=====================  ==================================================================================================
records                every burst equals the model's record of its RECORD_SEQ, RECORD_SEQ rises strictly from burst to
                       burst, and software read every slot once, in index order, holding the record of the burst with
                       that index
ring                   each address is DMA_BASE OR 32 x (issue index mod 2^LOG2), no address is offered (AWVALID rising)
                       while the bursts offered before it minus DMA_RD_IDX, as written up to two cycles later, is 2^LOG2
                       or more, no address is accepted into a full ring as the ring checker replays it, DMA_WR_IDX is
                       never more than 2^LOG2 ahead of the software's index, and the most bursts outstanding are exactly
                       min(4, 2^LOG2). No address is offered from the third cycle after a write that clears DMA_CTRL.EN
                       until the write that sets it again
drops                  every dropped record lies between the offers of the bursts before and after it, during which the
                       ring was full (offered bursts counted, DMA_RD_IDX writes two cycles late) or the DMA disabled,
                       unless the records before it less the bursts accepted by the first cycle of its last member's
                       round reach RECORD_FIFO_DEPTH
handshakes             AWVALID and WVALID stay high with a stable payload until ready, WLAST is set on the fourth beat
                       only, and the fixed AW fields have their specified values
registers in the run   DMA_WR_IDX and CNT_RECORDS lie between the responses published 6 cycles before the read and
                       those published by it, CNT_TRIGGERS likewise against ``trig_valid``, no counter decreases,
                       DMA_STATUS and ERR_STATUS read zero, STATUS shows no pending commit and no lost beam, and at most
                       40 closed records are neither published nor dropped
registers at the end   CNT_CLUSTERS, CNT_TRIGGERS and CNT_EARLY_CLOSE equal the model, CNT_RECORDS and DMA_WR_IDX equal
                       the bursts, CNT_DROPPED equals the model's records less the bursts, CNT_AXI_ERR is zero and
                       CNT_SPECTRA equals the packets sent
interrupts             ``irq`` is high two cycles after a read of IRQ_STATUS that shows an enabled bit, falls only after
                       a write of IRQ_STATUS, and is never high without an enabled bit. RECORD and TRIGGER are latched
                       after every publication and trigger that follows their last clear, and only then. DROP is seen
                       exactly when a record was dropped. EARLY_CLOSE is latched without raising ``irq`` until it is
                       enabled
model                  jobs, triggers and records equal the model's
=====================  ==================================================================================================

The checks were shown to fire on four faults planted in a copy of the bench, all in one run of seed 1: DMA_RD_IDX logged one below the value written (10 addresses offered and accepted into a full ring), one slot read at the wrong index, IRQ_STATUS clears left unlogged after the twentieth (irq falls and latches without an event), and the full-ring spans emptied (15 drops without a full ring or a full FIFO).

Review findings at the ports
----------------------------

``test_top_review.py`` shows an open finding of the design review at the ports. Its scenario runs the full-range plan at x1 with the deployed thresholds, at 1,200 cycles per round, and compares every job, trigger and record with the model before it checks the rule that the finding breaks.

In ``test_early_close_in_pulse`` beam 0 carries a pulse of delay 110, width 4 and S/N 25 ending at round 260, whose cluster is the first of the beam. Eight narrow pulses of S/N 12 at delays 4, 22, 40 and 58 end 4 rounds before it and 14 rounds after it, and each opens a cluster of its own. The last of them finds the table full and closes the pulse's cluster early, while the rest of the pulse still crosses THRESH.TRIG. Every cluster of the pulse lies above 70 base trials and every other cluster below, and the check requires one trigger and one record above that line.

The entry is a strict expected failure that is excused only when the finding's check fails. A difference from the model, a scenario that does not set up its case (no early close of the pulse's cluster), CNT_STALL other than zero, a breach of the third invariant, the watchdog or a dead simulator fail the entry. The table below gives the result on the present RTL, from a run of every short top-level scenario (``OVF_TOP_JOBS=4 python3 -m pytest dv/tests/top -m "not long"``) on a shared machine.

============================  ======  =======  ==========  ==========================================================
Test                          Rounds  Cycles   Wall time   Result
============================  ======  =======  ==========  ==========================================================
test_early_close_in_pulse     330     500,895  34 to 40 s  jobs, triggers and records equal to the model, 2 early
                                                           closes (model 2), 11 clusters, CNT_STALL 0, 383 crossings
                                                           of THRESH.TRIG with no breach. The pulse gives two
                                                           triggers, 17.2 rounds apart, and two records, the first
                                                           with EARLY and TRIGGERED
============================  ======  =======  ==========  ==========================================================

Input stream and idle input
---------------------------

The bench gives the model every stretch of idle input that its own schedule leaves between packets. Before each packet and each commit it tells the model how many cycles have passed since the last packet ended, and the model closes the rounds that are due by then (interface specification, section Round assembly). A round closed this way counts as sent at its due cycle. The exact cycle at which the block starts and ends its count is not the bench's to know, so the bench refuses a stretch that ends within 400 cycles of an idle close's due time. Every comparison with the model also requires that no idle close is due that the model has not taken and that the last one lies at least six round times back.

Scenarios that are not about idle input must not close rounds in their drain, so ``Bench.drain``, and ``Bench.hold`` for a number of cycles, send a late packet (the round before the open one, beam 0) after every six round times of idle input, which the block drops and counts in CNT_LATE and the model with it. A drain whose stretch has already closed a round sends nothing, because a packet behind the open round would then resynchronize. The scenarios that stop their input on purpose end the stretch with ``Bench.park``, a packet for the open round that fills an empty slot, and compare with the model six round times later, before the next idle close is due.

``test_top_input.py`` holds the scenarios of the input stream below. Every one compares jobs, crossings, triggers, records and the ingest counters with the model and requires CNT_STALL = 0. The stall scenario compares jobs, triggers, records and the ingest counters, and checks CNT_STALL itself. Its last phase lies outside the input-rate condition of the latency bound, so it runs no latency check.

=================================  ========================================================================================
Test                               Checks
=================================  ========================================================================================
test_sequence_wrap_time            SPP 16 and TIME_EPOCH 2^32 are committed before traffic, and the first round has
                                   SEQ = 2^48 - 41. Every trigger and record time lies in SEQ x SPP + TIME_EPOCH for some
                                   SEQ below 2^48, and each of the four pulses after the wrap has a trigger within 64
                                   spectra at the time of its completing round
test_forward_step_across_wrap      as above, with a forward step from SEQ 2^48 - 2 to SEQ 5, so that the filled rounds
                                   cross the wrap before the pulses
test_stall_counts_only_full_queue  304 rounds of four packets and then 304 rounds of beam 0 alone are offered back to
                                   back with RES_EN = 0, so TVALID is high in every cycle and TREADY is held for pacing
                                   only. CNT_STALL must stay at zero. Then 64 rounds with every resolution, about three
                                   times the engine's rate, must stall (CNT_STALL above zero and at most the cycles held)
                                   and drop nothing (CNT_SPECTRA, CNT_ROUNDS, CNT_JOBS and every job equal to the model)
test_input_stops_at_end_of_scan    the 31-sample plan at x1, THRESH CAND 6.0 and TRIG 8.0, CLUSTER_CTRL at reset, one pulse
                                   per beam (S/N 25) ending at rounds 200, 203, 206 and 209, input stopped after round
                                   213. After 76.5 round times of idle input each pulse must have a trigger within 64
                                   spectra of its completing round, the rounds after the last one sent counting at full
                                   rate, and a record in the ring
test_input_stops_after_pulse       the full-range plan at x1, one pulse per beam of width 2 and S/N 20 at delays 30, 60,
                                   90 and 110, completed at rounds 240 to 249, input stopped after round 251. After 48.5
                                   round times of idle input each pulse must have a trigger within 64 spectra and a
                                   record, and at least as many records of the pulses as the model must be written
test_resume_after_idle_close       100 rounds at x1 and x2, 22.5 round times of idle input (15 idle closes, every beam
                                   lost), 50 rounds with the old sequence numbers, which resynchronize once (CNT_RESYNC,
                                   IRQ_INGEST), 10.5 round times of idle input (3 idle closes) and 50 rounds starting 3
                                   ahead of the open round, which the forward step fills
=================================  ========================================================================================

All six scenarios pass on the present RTL, in 126 s for the six from ``python3 -m pytest dv/tests/top/test_top_input.py``.

Rules at the ports
------------------

``test_top_rules.py`` checks rules of the specification and the requirements at the ports in nine scenarios. A scenario first compares every job with the model and stops on a difference. Everything else is judged at the end of the run as named targets, each logged with the pulses or crossings that miss it, so that a failing run shows every target it missed. The targets are listed below.

=====================  =====================================================================================
Target                 Met when
=====================  =====================================================================================
model                  triggers, records and crossings of THRESH.TRIG equal the model's, and the cluster of
                       every crossing triggers
own rule               the scenario's rule, given with each scenario below (one record per event, position)
accuracy               every trigger of a pulse, and every record at or above THRESH.TRIG, lies within one
                       trial and one sample of it
trigger                every pulse with no trigger or record off in DM or time has a matching trigger within
                       64 spectra of its completing round
invariant              the trigger of every crossing of THRESH.TRIG comes within 64 spectra of its round
input rate             CNT_STALL = 0
=====================  =====================================================================================

The model target and one record per event fail the entry whatever its mark. A strict expected-failure mark can excuse only the targets that the table below lists for its scenario, each for a known issue. Every scenario of the file except ``test_ring_read_after_write`` is marked.

================================  =============================  ==============================================
Test                              Targets                        Known issue
================================  =============================  ==============================================
test_ring_read_after_write        none
test_one_record_per_pulse         accuracy                       the estimate's accuracy
test_wide_pulse_position          invariant                      the hold counted from the peak (R-5)
test_wide_pulses_x4               accuracy, invariant            the leading edge of a pulse longer than the
                                                                 normalizer's time constant, a side lobe that
                                                                 triggers first, and the hold counted from the
                                                                 peak (R-5)
test_wide_pulses_x1_to_x8         accuracy, invariant            as for test_wide_pulses_x4
test_bright_wide_pulses           invariant                      the hold counted from the peak (R-5)
test_bright_wide_pulses_x1_to_x8  invariant                      the hold counted from the peak (R-5)
test_wide_pulse_dm_bright         accuracy, invariant            the estimate of a wide pulse taken from single
                                                                 points of a ridge flat within noise, the point
                                                                 at the pulse's end ranked by S/N below
                                                                 AMP_GATE (AR-2), and the hold counted from the
                                                                 peak (R-5)
test_wide_pulse_dm_middle         accuracy, invariant            as for test_wide_pulse_dm_bright
================================  =============================  ==============================================

``test_ring_read_after_write`` checks that a ring read sees every ring write of earlier operations of its beam and step (interface specification, sections Dedispersion and Concurrent requests). The plan of largest delay 31 runs at x1 in three stretches of 150 rounds, each started by a plan swap. Each plan is the compiler's plan with four ADDs of one level (1, 2 or 4) rewritten, so that their delayed operand reads with LAG 0 the ring that an earlier ADD of the same level writes in the same step, 12, 4, 2 and 1 entries before them. No other field changes, so the plan keeps every rule of the plan format and writes no word twice in a step. The model runs such a plan entry by entry, exactly as the plan format defines it. The trial bus is compared with the model for 30 rounds of each stretch once its streams are warm, and CNT_PLAN_ERR must stay at zero. THRESH.CAND is 3.0, so that many points and records carry the rewritten trials. The log gives, for every rewritten ADD, the trials that depend on it and how many of them differ from the model.

``test_one_record_per_pulse`` checks that an isolated pulse gives one record and one trigger (requirements, peak finder and clustering). It runs the full-range plan at x1 with THRESH and CLUSTER_CTRL at their reset values. Each beam carries pulses of S/N 11 to 20, widths 5 to 9 and delays 4 to 40 that end 200 rounds apart, and the beams are staggered by 50 rounds, 23 pulses in all. Each beam's input is one beam of a generator run with its own seed. Beams 0 to 2 take their input from seed 202 and beam 3 from seed 307, which hold two pulses (delays 10.2 and 10.5, widths 6.0 and 6.6, S/N 16.0 and 17.2) that split into two triggered records without the delay reach max(0, R - L) of the link test (LC-8). Beams are processed apart, so each beam behaves as in its source run. Its own rule (one record per event) takes the triggers and the records of the pulse's beam within 95 rounds of its last round, wherever they are reported in DM and time, and requires exactly one of each. Records below THRESH.TRIG are not counted, because at the ports a noise event near THRESH.CAND cannot be told from a weak part of the pulse. That every one of them lies within one trial and one sample of the pulse is the accuracy target.

``test_wide_pulse_position`` checks the position of bright wide pulses (requirements, arrival time to one sample and DM to one trial). It runs the full-range plan at x1 with NORM_CTRL and CLUSTER_CTRL at their reset values, THRESH.CAND 6.0 and THRESH.TRIG 10.0. After 380 rounds of noise of mean 100 and sigma 10, each beam carries one pulse of 32 samples laid on the path delays of trials 105, 116, 123 and 108, with 2.1 to 2.3 sigma per sample, ending at rounds 380, 420, 460 and 500. Its own rule (position) requires that each pulse give exactly one trigger and one record at or above THRESH.TRIG within 100 rounds of its end, both within one trial of the trial that carries it and one sample of its end.

``test_wide_pulses_x4`` and ``test_wide_pulses_x1_to_x8`` check that a wide pulse found at x4 gives one record and one trigger, in place (requirements, peak finder and clustering, and arrival time and DM). Each pulse adds 8 counts (0.8 sigma) to every channel for 64 to 96 base samples, laid on the path delays of an x4 trial drawn from 40 to 110 of the full-range plan, so that one x4 box of that trial holds the whole pulse. In one round the local maxima of such a pulse spread over several x4 trials, about as far in delay as its box is long, which is the case of LC-10 in the design review. The pulses end 160 rounds apart, the beams taking them in turn, and the first ends at round 820, 112 rounds after the x4 streams are live. The input runs on until the widest box of the coarsest enabled resolution has passed the last pulse and its cluster has closed. THRESH and CLUSTER_CTRL keep their reset values, RFI excision is off (RFI_CTRL 0x6000), and NORM_CTRL.SHIFT is 4 in place of the deployed 12, so the normalizer's running mean takes up a pulse within about 16 spectra. ``test_wide_pulses_x4`` runs x4 alone (RES_EN 0x4) at 1,200 cycles a round with eight pulses from seed 83, and ``test_wide_pulses_x1_to_x8`` runs x1 to x8 (RES_EN 0xF) at full rate with six pulses from seed 84. Both also compare the trial bus with the model for 16 rounds around the first pulse's end and every counter with the model at the end. Their own rule (one record per event) takes the triggers and the records at or above THRESH.TRIG of the pulse's beam within 300 rounds of its last round and requires exactly one of each.

``test_bright_wide_pulses`` and ``test_bright_wide_pulses_x1_to_x8`` check the position of bright wide pulses over a range of trials (requirements, arrival time to one sample and DM to one trial). Their input is that of ``test_wide_pulse_position``, noise of mean 100 and sigma 10 with pulses of 32 samples laid on the path delays of x1 trials of the full-range plan, and NORM_CTRL and MF_CTRL keep 0x608 and 0x100408. The height of each pulse is drawn from 2.0 to 2.4 sigma per sample. ``test_bright_wide_pulses`` runs x1 alone at 1,200 cycles a round with THRESH.CAND 6.0, THRESH.TRIG 10.0 and CLUSTER_CTRL at its reset value. It sends three sets of four pulses from seed 47, one per beam in each set, at trials drawn from 96 to 127. The pulses of a set end 40 rounds apart, the first set from round 380, and the sets start 240 rounds apart, so that a beam's cluster has closed before its next pulse reaches the band. ``test_bright_wide_pulses_x1_to_x8`` runs x1 to x8 (RES_EN 0xF) at full rate with THRESH and CLUSTER_CTRL at their reset values. Beams 0 and 1 carry pulses at trials 89 and 90, whose delays lie between x4 trials 22 and 23, and beams 2 and 3 pulses at trials drawn from 64 to 127 with seed 54. The first pulse ends at round 846, so that its whole sweep comes after the x4 streams are live at round 708, and the others follow 40 rounds apart. The x8 streams go live only at round 1,416, after the pulses, so every pulse is found at x4 or finer. The x4 trials of larger delay still reach a pulse of delay D up to 508 - D rounds after its end, and their points keep its cluster open, so the input runs on until that round of every pulse has passed and its cluster has closed. This scenario also compares the trial bus with the model for 16 rounds around the first pulse's end. Both scenarios compare every counter with the model at the end, and their own rule (position) is that of ``test_wide_pulse_position``, with the records at or above THRESH.TRIG within 100 rounds (x1) and 300 rounds (x1 to x8) of the pulse's last round. An event at x4 must lie within one x4 trial of D/4 and within 4 rounds of the last round of the x4 sample that holds the pulse's end.

``test_wide_pulse_dm_bright`` and ``test_wide_pulse_dm_middle`` check the DM and time of 32-sample pulses over the upper trials (requirements, arrival time to one sample and DM to one trial). Each sends one set of pulses built as in ``test_bright_wide_pulses`` at full rate, x1 alone with THRESH.CAND 6.0, THRESH.TRIG 10.0, NORM_CTRL 0x608, MF_CTRL 0x100408 and CLUSTER_CTRL at its reset value. Beam b carries one pulse at a trial drawn from 96 to 127 ending at round 380 + 40b, and the noise runs to round 659. The heights are drawn from 2.0 to 2.4 sigma per sample with seed 61 and from 0.95 to 1.15 sigma with seed 56, which on the model give a reported S/N of about 59 to 73 and 32 to 43. Over seeds 1 to 64 the model reports 11 of 256 bright and 18 of 256 middle pulses more than one trial off, and the two seeds were chosen among those that show the fault. Both scenarios compare the trial bus with the model for 16 rounds around the first pulse's end and every counter at the end. Their own rule (one record per event) takes the triggers and the records at or above THRESH.TRIG of the pulse's beam within 100 rounds of its last round and requires exactly one of each.

The table below gives the results on the present RTL. The wall times of the first three rows come from ``python3 -m pytest dv/tests/top/test_top_rules.py`` with ``OVF_TOP_JOBS=2`` on a build without coverage, at a machine load of about 7, those of the wide x4 scenarios from runs of every short top-level scenario with ``OVF_TOP_JOBS=4`` on a shared machine, those of the bright wide-pulse scenarios from a run of the two with ``OVF_TOP_JOBS=2`` on a shared machine, and those of the two DM scenarios from a run of each alone on a shared machine. Targets that are not named were met.

================================  ======  =========  ==========  ==========================================================
Test                              Rounds  Cycles     Wall time   Result
================================  ======  =========  ==========  ==========================================================
test_ring_read_after_write        510     725,239    46 s        passed. In the 381 warm trial blocks compared every trial
                                                                 equals the model, CNT_PLAN_ERR 0, 2,185 crossings of
                                                                 THRESH.TRIG equal to the model with the largest latency
                                                                 25.9 spectra, CNT_STALL 0
test_one_record_per_pulse         1,500   1,904,896  113 s       expected failure, accuracy missed. Every pulse gives
                                                                 exactly one trigger and one record, the two that were
                                                                 chosen for splitting (delays 10.2 and 10.5) at trial 10
                                                                 with S/N 14.94 and 17.26 and delays 4 to 25 and 2 to
                                                                 37. Accuracy is missed by 7 of 23 pulses, reported 1.1
                                                                 to 3.6 trials off in DM, one of them also 2 samples
                                                                 early. The other 16 pulses have their trigger within
                                                                 20.8 spectra, and 3,453 crossings of THRESH.TRIG equal
                                                                 the model with the largest latency 31.8 spectra
test_wide_pulse_position          660     896,895    52 s        expected failure, invariant missed. Every pulse gives
                                                                 exactly one trigger and one record at x1, within one trial
                                                                 and one sample of it, with S/N 59.6 to 69.9 (reported at
                                                                 trials 104, 117, 123 and 108 for pulses at 105, 116, 123
                                                                 and 108), and jobs, triggers and records equal the
                                                                 model's. Every pulse has its trigger within 23.2 spectra.
                                                                 7,310 of 21,461 crossings of THRESH.TRIG, all equal to the
                                                                 model, get their trigger later than 64 spectra, up to
                                                                 122.2, because each pulse crosses THRESH.TRIG at low
                                                                 trials about 80 rounds before it ends and the hold counts
                                                                 from the peak (R-5). CNT_STALL 0
test_wide_pulses_x4               2,194   2,737,746  150 to      expected failure, accuracy and invariant missed. Every
                                                     190 s       pulse gives exactly one trigger and one record, all at
                                                                 x4, and jobs, triggers, records, counters and 16 warm
                                                                 trial blocks equal the model's. Every record lies on its
                                                                 pulse's leading edge, 7 to 18 samples before its end,
                                                                 and four of the eight triggers report side lobes 35 to
                                                                 46 trials below the pulse. 377 of 7,358 crossings of
                                                                 THRESH.TRIG, all equal to the model, get their trigger
                                                                 later than 64 spectra, up to 165.8, because the hold
                                                                 counts from the peak (R-5). CNT_STALL 0
test_wide_pulses_x1_to_x8         2,002   4,773,555  264 to      expected failure, accuracy and invariant missed. Every
                                                     340 s       pulse gives exactly one trigger and one record, four
                                                                 records at x4 and two at x8, and jobs, triggers, records,
                                                                 counters and 112 warm trial blocks equal the model's.
                                                                 Every record lies on its pulse's leading edge, 6 to 21
                                                                 samples before its end, and five of the six triggers
                                                                 report side lobes. 97 of 13,154 crossings of
                                                                 THRESH.TRIG, all equal to the model, get their trigger
                                                                 later than 64 spectra, up to 84.9. CNT_STALL 0
test_bright_wide_pulses           1,140   1,472,947  220 s       expected failure, invariant missed. Every pulse gives
                                                                 exactly one trigger and one record at x1, with S/N 56.2
                                                                 to 67.3, 11 of them at the pulse's trial and end and
                                                                 the pulse at trial 109 at trial 108 one sample early,
                                                                 and jobs, triggers, records and counters equal the
                                                                 model's. Every pulse has its trigger within 22.4
                                                                 spectra. 20,463 of 66,120 crossings of THRESH.TRIG,
                                                                 all equal to the model, get their trigger later than
                                                                 64 spectra, up to 119.2, because each pulse crosses
                                                                 THRESH.TRIG at low trials long before it ends and the
                                                                 hold counts from the peak (R-5). CNT_STALL 0
test_bright_wide_pulses_x1_to_x8  1,467   3,548,940  523 s       expected failure, invariant missed. Every pulse gives
                                                                 exactly one trigger and one record at x4, within one x4
                                                                 trial and one x4 sample of it, with S/N 60.0 to 71.1
                                                                 (x4 trials 22, 23, 23 and 17 for trials 89, 90, 96 and
                                                                 69), and jobs, triggers, records, counters and 112 warm
                                                                 trial blocks equal the model's. Every pulse has its
                                                                 trigger within 18.6 spectra. 4,638 of 48,130 crossings
                                                                 of THRESH.TRIG, all equal to the model, get their
                                                                 trigger later than 64 spectra, up to 99.3 (R-5).
                                                                 CNT_STALL 0
test_wide_pulse_dm_bright         660     1,701,717  190 s       expected failure, accuracy and invariant missed. Every
                                                                 pulse gives exactly one trigger and one record at x1, with
                                                                 S/N 62.9 to 72.4, and jobs, triggers, records, counters
                                                                 and 64 warm trial blocks equal the model's. The pulse at
                                                                 trial 119 ending at round 460 is reported at trial 116 and
                                                                 round 458, because its point (116, 458), amplitude 227,930
                                                                 and run 114 to 119, is 0.3% and 0.6% above the points
                                                                 (118, 459) and (120, 460). The pulses at trials 109, 107
                                                                 and 118 are reported at trials 109, 106 and 118. The three
                                                                 in place have their trigger within 20.3 spectra. 7,130 of
                                                                 21,509 crossings of THRESH.TRIG, all equal to the model,
                                                                 get their trigger later than 64 spectra, up to 113.9
                                                                 (R-5). CNT_STALL 0
test_wide_pulse_dm_middle         660     1,701,717  190 s       expected failure, accuracy and invariant missed. Every
                                                                 pulse gives exactly one trigger and one record at x1, with
                                                                 S/N 32.5 to 38.5, and jobs, triggers, records, counters
                                                                 and 64 warm trial blocks equal the model's. The pulse at
                                                                 trial 107 ending at round 380 is reported at trial 102 and
                                                                 round 376, because the point at its end, (107, 380) with
                                                                 amplitude 102,799, has S/N 31.94 and ranks by S/N behind
                                                                 the peak (103, 376) of S/N 32.52 and amplitude 97,473
                                                                 (AR-2). The pulse at trial 119 ending at round 420 is
                                                                 reported at trial 117 and round 418, because its point
                                                                 (116, 418) is 0.2% above (120, 421) in amplitude. The
                                                                 pulses at trials 115 and 119 are in place, with their
                                                                 triggers within 20.8 spectra. 2,710 of 14,194 crossings of
                                                                 THRESH.TRIG, all equal to the model, get their trigger
                                                                 later than 64 spectra, up to 97.3 (R-5). CNT_STALL 0
================================  ======  =========  ==========  ==========================================================

Simulation speed
----------------

The speed of the top level is given below in simulated cycles per CPU second of the simulator process, for the traffic of ``test_sim_speed`` (a full-range plan at every resolution, spectra at the full rate of one round per 2,289 cycles). CPU time is used because wall time on a shared machine varies several-fold. The builds were timed on older RTL, the first four by a probe of the same traffic and the last one by ``test_sim_speed`` itself, and have not been timed again.

==========================================================  ===========  ===========
Build                                                       Full rate    Idle
==========================================================  ===========  ===========
cocotb runner default (every signal public, ``--timing``)   4,650        5,670
as above without ``--assert``                               5,040        5,430
public signals of ``ovf_top`` only                          17,200       19,800
as above, C++ at ``-O2`` instead of ``-Os``                 17,800       20,300
as above, ``test_sim_speed``                                19,400       20,400
==========================================================  ===========  ===========

These builds held no bound checker. The top build compiles every checker of ``dv/sva`` (``OVF_TOP_CHECKERS=0`` leaves them out for timing), and its speed with them was not measured separately. Leaving out ``--assert`` changed nothing in those builds, and leaving out ``--timing`` changes nothing because Verilator finds no timing construct in the design and builds without its timing support. With the job, trigger and AXI monitors running the speed drops by about 17%, and with the trial monitor as well, which wakes Python on most edges while trials flow, it drops to 8,100 cycles per CPU second, so scenarios watch the trial bus only in a window. ``perf`` on a build with ``--prof-cfuncs`` (``OVF_EXTRA_BUILD_ARGS=--prof-cfuncs``) puts 81% of the process in the Verilator model, 15% in Python and NumPy and the rest in the C library. Within the model, the state memory (``ovf_state_bank``, ``ovf_state_mem`` and the RAM models of ``ovf_sram_sp``) takes 26%, the evaluation loop's own body 24%, and no other unit more than 3%. Verilator runs every block that depends combinationally on a top-level input (through ``clk`` and the clock gates) on each of the four to five evaluations per cycle, which is why blocks of the RAM models and the state memory show up in its input region. ``--threads`` is not used, because the scenarios already run as parallel processes. The aim of 50,000 cycles per second needs the model itself about three times faster.

Checks
======

The table below maps each requirement and corner case to the test that covers it and gives its state. "Model" means the check runs against the reference model only. "Expected failure" means that the test is marked as a strict expected failure. A top-level scenario so marked (``dv/tests/top/test_top.py``, ``test_top_rules.py`` and ``test_top_review.py``) is listed with its measured figures among the README's known issues, and a review finding with its reason in the design review. The mark of each such scenario excuses only the detection targets that it is known to miss (``KNOWN_MISSES``), checked after every other check of the scenario, so a difference from the model, a counter, a dropped record, a protocol error, the watchdog or a dead simulator still fails it. In ``test_pulses_full_rate``, ``test_decimation_boundary`` and ``test_repeat_pulse`` a breach of the third invariant also fails. The marks of the two grids excuse two targets, whatever the number of pulses or crossings that miss them. The first is a pulse reported outside one trial or one sample, together with its missing trigger. The second is a crossing of THRESH.TRIG whose trigger equals the model's but comes more than 64 spectra after the crossing's round (R-5). A grid still fails on a mean ratio below 0.90, a pulse below 0.75, a pulse reported in place without a matching trigger, a crossing that differs from the model or whose cluster never triggers, and a trigger more than 64 spectra after its cluster's peak.

=========================================================  ====================================================  ==================
Requirement or case                                        Test                                                  State
=========================================================  ====================================================  ==================
plan compiler equals direct dedispersion                   test_fdmt.py test_engine_equals_direct                passing
warm trials independent of unwritten ring words            test_fdmt.py test_warm_trials_ignore_initial_memory   passing
ring lengths, fit check, plan fields, APB list             test_plan.py                                          passing
ring length codes above 2^10 and 3 x 2^9 suppressed        test_fdmt.py test_long_ring_codes_suppressed          passing
SEED and FACTOR against simulated zero-DM noise            test_plan.py test_seed_matches_simulated_noise        passing
loss chain equals the matched filter, exact chain optimum  test_loss.py                                          passing
centre trial, run floor and reach, test over the           test_estimate.py                                      passing (model)
previous step, centre in trigger and record
estimate rule review findings ER-1 to ER-7                 test_estimate_review.py                               passing (model),
                                                                                                                 4 of 13 cases
                                                                                                                 expected failures
                                                                                                                 (ER-2, ER-6, ER-7)
bright points placed by amplitude from AMP_GATE: the       test_amplitude.py                                     passing (model)
amplitude and its clip at 2^AMP_W - 1, runs over the
amplitudes, amplitude rank of two bright estimates,
own run of a bright estimate as its ridge, ridge rules 2
and 3 below AMP_GATE
bright 32-sample pulses at trials 105 to 123 on four       test_amplitude.py                                     passing (model)
beams, each within one trial and one sample                test_bright_wide_pulses_through_the_model
placement by amplitude review findings AR-1 to AR-3, the   test_amplitude_review.py                              passing (model),
rank as an order, no trigger round or record count                                                               3 of 5 cases
changed by the amplitudes                                                                                        expected failures
                                                                                                                 (AR-1, AR-2, AR-3)
bright points placed by amplitude in the peak finder and   test_peak.py peak_amp_runs, peak_bright_random and    passing (unit)
the clusterer: runs over the amplitudes, S/N and           peak_floor_values; test_cluster.py
amplitudes on AMP_GATE and on the floors, saturated and    cluster_amplitude_rank, cluster_bright_ridge,
repeated amplitudes, long runs, bridging points, under     cluster_amplitude_merge, cluster_random_bright and
bubbles and backpressure                                   cluster_amplitude_edges
every run end against the values of its job, and every     ovf_peak_chk (a_point_seen, a_run_inside,             passing in every
estimate against its source and its peak's amplitude       a_run_end) and ovf_cluster_chk (a_peak_source,        cluster and peak
                                                           a_est_source, a_est_peak_amp, a_est_amp_order)        unit test
delay window widened by LINK_DELAY + min(b, W_C), so that  test_cluster_link.py (wide-box cases) and             passing (model
the maxima of one wide pulse link and a narrow event       test_link_review.py (LR-1 to LR-4),                   and unit)
beside a wide cluster keeps its own record and trigger,    test_cluster.py cluster_widest_box
W_C raised by a joining point and kept by a merge
rsqrt error bound                                          test_frontend.py test_rsqrt_error_bound               passing
every spectrum enters dedispersion once per resolution     Bench.check_jobs (descriptors and samples), all       passing in every
                                                           traffic tests                                         scenario
the integer transform equals the model's                   Bench.check_trials in a window of warm steps          passing (381 warm
                                                                                                                 trial blocks in
                                                                                                                 the ring read
                                                                                                                 scenario)
a trigger follows each crossing within its bound           Bench.check_triggers and check_pulses, and            triggers equal
                                                           check_trigger_latency in test_sensitivity_grid,       the model's in
                                                           test_sensitivity_grid_shuffled and                    every scenario.
                                                           test_false_alarm_rate                                 Latency after
                                                                                                                 the peak at most
                                                                                                                 19.9 spectra (both
                                                                                                                 grids) and 20.3
                                                                                                                 (noise)
four beams at full rate, random DMA backpressure,          test_pulses_full_rate                                 passing (the
no spectrum dropped                                                                                              scenario is an
                                                                                                                 expected failure
                                                                                                                 for trigger and
                                                                                                                 accuracy only)
trigger within 64 spectra of the completing spectrum       Bench.check_pulses in every scenario with pulses      expected failure
                                                                                                                 in the scenarios
                                                                                                                 of the README's
                                                                                                                 known issues
arrival time to one sample and DM to one trial at the      Bench.check_accuracy in every scenario with pulses    expected failure
resolution of the reported point                                                                                 in the scenarios
                                                                                                                 of the README's
                                                                                                                 known issues
sensitivity grid, mean 90% and floor 75% of the optimum    test_sensitivity_grid,                                passing (both grid
                                                           test_sensitivity_grid_shuffled                        entries are
                                                                                                                 expected failures
                                                                                                                 for accuracy and
                                                                                                                 the third
                                                                                                                 invariant only)
bright wide and low-DM wide pulses at 75%                  test_sensitivity_grid,                                passing (both grid
                                                           test_sensitivity_grid_shuffled                        entries are
                                                                                                                 expected failures
                                                                                                                 for accuracy and
                                                                                                                 the third
                                                                                                                 invariant only)
false events on Gaussian noise within a factor of two      test_false_alarm_rate                                 passing
pulse straddling a decimation boundary                     test_decimation_boundary                              expected failure
                                                                                                                 (trigger,
                                                                                                                 sensitivity,
                                                                                                                 accuracy). 1 of 8
                                                                                                                 pulses without
                                                                                                                 trigger, 1 of 8
                                                                                                                 off, largest error
                                                                                                                 5.71 trials and
                                                                                                                 1.00 samples
                                                                                                                 (LC-11)
broadband burst at DM 0 on a real pulse                    test_dm0_burst_on_pulse                               passing
input gap in a sweep, GAP flag in records                  test_gaps_and_restart                                 passing
DM-plan change with sweeps in flight                       test_plan_change_in_flight                            passing
beam re-enabled from sleep                                 test_beam_sleep_and_wake                              passing
commit with every beam disabled                            test_commit_rules                                     passing
beams enabled after reset without a plan swap              test_beams_without_plan                               passing
second pulse at one DM 96 spectra after the first          test_repeat_pulse                                     expected failure
                                                                                                                 (trigger,
                                                                                                                 accuracy)
committed threshold against a later shadow write           test_commit_rules                                     passing
second commit while pending, plan write while pending      test_commit_rules                                     passing
register reset values and access types                     test_register_reset_and_access                        passing
counter saturation                                         not reachable in a test run (2^32 events)             not covered
reset alone and in mid-traffic, outputs low and known in   test_reset_release, test_reset_in_traffic             passing; X and Z
reset, ready from the second cycle after it, APB access                                                          can show only in
in the first cycle after it                                                                                      a four-state
                                                                                                                 simulator
DMA ring nearly full, four bursts outstanding, error       test_dma_ring_and_errors                              passing (four
response in mid-stream, random backpressure                                                                      outstanding, ring
                                                                                                                 full, error
                                                                                                                 clear)
every trial above the candidate threshold                  test_every_trial_crosses                              passing
state memory loses, duplicates and reorders nothing, at    ``make formal`` (six state_mem tasks),                passing
the test size and at the layout's lanes and write-buffer   test_state_mem.py
depth
host ring under random AW, W and B stalls, software        test_top_host.py test_host_ring_stress, seeds 1 to 6  passing
moving DMA_RD_IDX, counters and interrupts over APB
lost packet, long-silent beam, sequence restart at 0       test_gaps_and_restart                                 passing
APB setup phase in the last reset cycle, access in the     test_regs.py test_setup_in_reset                      passing
first cycle after it, back-to-back transfers
access phase without a setup phase: two wait states,       test_regs.py test_access_without_setup                passing
one effect, PSLVERR as usual
round time SEQ x SPP + TIME_EPOCH across the 48-bit         test_top_input.py test_sequence_wrap_time and         passing
sequence wrap, filled rounds of a forward step included    test_forward_step_across_wrap
CNT_STALL only for a full job queue, not for pacing; a     test_top_input.py                                     passing
full queue stalls and drops nothing                        test_stall_counts_only_full_queue
idle close of the open round when the input stops, its     test_top_input.py test_input_stops_after_pulse,       passing
triggers and records, resumption behind and ahead          test_input_stops_at_end_of_scan and
                                                           test_resume_after_idle_close; test_frontend.py
                                                           (model)
``s_axis_tready`` independent of ``s_axis_tvalid`` in      test_ingest.py test_ready_from_register               passing
its cycle, under source gaps and sink stalls
bus models: beat at the first rising edge after the        test_bfm.py (five tests on a port stub)               passing
call, gaps of exactly n cycles, BVALID d cycles after
the burst, one response per burst, in order
stream input and AXI4 write handshakes at the top's        ovf_bus_chk, bound in every top-level build           passing
ports: valid held, payload stable, one response per
burst
ring read of a word written earlier in the same step,      test_top_rules.py test_ring_read_after_write          passing
readers 1, 2, 4 and 12 entries after the writer, levels
1, 2 and 4
one record and one trigger per isolated pulse              test_top_rules.py test_one_record_per_pulse           expected failure
                                                                                                                 (accuracy)
bright wide pulse within one trial and one sample, one     test_top_rules.py test_wide_pulse_position            expected failure
trigger and one record                                                                                           (invariant)
one trigger and one record within one trial and one        test_top_rules.py test_wide_pulses_x4 and             expected failure
sample for each wide pulse found at x4, with x4 alone      test_wide_pulses_x1_to_x8                             (accuracy,
and with x1 to x8                                                                                                invariant)
bright wide pulses at trials 96 to 127 (x1) and 64 to      test_top_rules.py test_bright_wide_pulses and         expected failure
127 (x1 to x8) within one trial and one sample, one        test_bright_wide_pulses_x1_to_x8                      (invariant)
trigger and one record
32-sample pulses at trials 96 to 127 above and around      test_top_rules.py test_wide_pulse_dm_bright and       expected failure
AMP_GATE within one trial and one sample, one trigger      test_wide_pulse_dm_middle                             (accuracy,
and one record                                                                                                   invariant)
=========================================================  ====================================================  ==================

Design review items
===================

The table below maps the design-review findings to their tests.

=====  ==========================================================  ==================================
Item   Test                                                        State
=====  ==========================================================  ==================================
DR-1   test_gaps_and_restart, restart at 0                         passing
DR-2   test_gaps_and_restart, lost packet and silent beam          passing
DR-3   test_frontend.py test_normalizer_follows_level_step         passing (model)
DR-4   test_beam_sleep_and_wake                                    passing
DR-5   test_sensitivity_grid and test_sensitivity_grid_shuffled,   passing (the grid entries are
       bright wide pulses                                          expected failures for accuracy and
                                                                   the third invariant)
DR-6   test_sensitivity_grid and test_sensitivity_grid_shuffled,   passing (the grid entries are
       low-DM wide pulses, test_false_alarm_rate by DM range       expected failures for accuracy and
                                                                   the third invariant). Every DM
                                                                   range of test_false_alarm_rate
                                                                   within a factor of two
DR-7   test_dma_ring_and_errors                                    passing, four outstanding reached
DR-8   test_commit_rules                                           passing
DR-9   test_commit_rules                                           passing
DR-10  wall time of each top test                                  measured, mostly on older RTL
                                                                   (section Top-level tests)
DR-11  synthesis report                                            outside this plan
DR-12  test_every_trial_crosses                                    passing
DR-13  test_pulses_full_rate, longest TREADY stall logged          expected failure, see the README's
                                                                   known issues
SR-1   test_pulses_full_rate (trigger from the held peak)          expected failure, see the README's
                                                                   known issues
SR-2   test_beam_sleep_and_wake (warm flag at the trial bus)       passing
SR-3   test_commit_rules                                           passing
SR-4   unit test of the normalizer                                 outside this plan
SR-5   test_commit_rules, threshold commit without swap            passing
SR-6   unit test of the DMA                                        outside this plan
FR-8   test_top_review.py test_early_close_in_pulse                expected failure, see the README's
                                                                   known issues
FR-10  test_top_input.py test_input_stops_after_pulse and          passing
       test_input_stops_at_end_of_scan
FR-13  CNT_STALL = 0 required by Bench.check_pulses,               passing, zero in every scenario,
       crossing_failures and check_trigger_latency in every        the sensitivity grids included
       top-level scenario with a latency check                     (make test, make test-long)
=====  ==========================================================  ==================================

Findings of the model runs
==========================

The model runs of this section were made on the matched filter before it picked its best width on the numerator-by-factor products, and have not been repeated. The grid figures are given under Trigger latency and the state of every target in the Checks table. The plan tests (``test_plan.py``, ``make test``) give a largest path delay error of 0.99 samples and a mean of 0.28 samples at the test size.

Sensitivity
-----------

The losses of the weakest grid pulses and of the straddling pulses of ``test_decimation_boundary`` are attributed to the stages of the chain below. With the block arithmetic (``loss_table.py``), these thirteen pulses reach a mean of 0.836 of the float64 optimum and a lowest of 0.55, the boundary pulses of widths 2 and 4 a mean of 1.007 and those of widths 48 and 96 a mean of 0.674. The wide pulses at low DM lose most, to the roundings that zero-DM subtraction does not cancel.

Loss attribution
----------------

``dv/tests/top/loss_table.py`` runs the eight pulses of ``test_decimation_boundary`` and the five weakest pulses of the sensitivity grid with template scaling (``grid_scenario(scaling="template")``) through the search chain of ``ovfmodel.loss``. With every stage at its block arithmetic the chain equals the model's matched filter bit for bit (``test_loss.py``). A setting replaces stages by their exact float counterparts: the generator's mean and sigma in the normalizer, no RFI excision, the exact zero-DM mean, no rounding or clamp in the requantizer and in the decimator, nearest-sample delays, and in the matched filter the true trial mean and variance, a float reciprocal and float factors, or the true spread of every box. True statistics are measured on 8,192 rounds of noise through the same chain. A ratio is the best live S/N within the optimum's window over the float64 optimum. The table below gives the means with NORM_CTRL.SHIFT = 8 and a gain of 1.5 (``loss_table.py NORM_CTRL=0x608``). "Only" rows keep one stage at its block arithmetic and make the others exact.

=====================  ===========  ===========  ===========  =====  ======
Setting                Boundary,    Boundary,    Grid, five   Mean   Lowest
                       width 2, 4   width 48,96  weakest
=====================  ===========  ===========  ===========  =====  ======
block                  1.007        0.674        0.829        0.836  0.55
exact normalizer       1.009        0.736        0.864        0.869  0.67
no RFI excision        1.007        0.674        0.828        0.836  0.55
exact zero-DM mean     1.005        0.667        0.835        0.836  0.53
exact requantizer      0.972        0.689        0.841        0.835  0.55
exact decimator        0.971        0.656        0.829        0.820  0.54
nearest delays         1.034        0.699        0.835        0.854  0.58
true MF statistics     0.910        0.638        0.802        0.785  0.50
float precision        1.006        0.674        0.824        0.834  0.55
true box spread        0.911        0.592        0.803        0.771  0.45
every stage exact      0.997        1.016        0.995        1.002  0.98
only normalizer        0.986        0.915        0.933        0.944  0.86
only RFI excision      0.997        1.016        0.995        1.002  0.98
only zero-DM mean      0.994        0.829        0.940        0.923  0.73
only requantizer       0.967        0.789        0.896        0.885  0.72
only decimator         0.981        0.797        0.995        0.930  0.73
only delays            0.976        1.008        0.988        0.991  0.95
only matched filter    1.005        0.758        0.891        0.885  0.69
=====================  ===========  ===========  ===========  =====  ======

With every stage exact the chain reaches the optimum, which checks the substitutes. The narrow pulses lose nothing that the table resolves. The wide pulses at low DM lose to three roundings: the Q7.4 zero-DM mean, the 4-bit requantizer and the decimator's requantizer each cost 17 to 21% of the wide boundary pulses' S/N in an otherwise exact chain, the normalizer 8% and the path delays nothing. Zero-DM subtraction cancels most of the Gaussian noise of a wide box at low DM but none of these roundings, so they make up most of that box's noise. For the width-96 pulse at x4, trial 13 and width 24 the rounding variance is 2.2 times the Gaussian residual. Making one stage of the block exact therefore gains little while the other roundings remain.

True matched-filter statistics lower the ratios (mean 0.785 against 0.836). SEED and FACTOR leave out the decimator's rounding, so the block underestimates the noise of low-DM boxes at x2 and coarser and reports their S/N high, by 6% on average over the thirteen pulses and by 14% for the wide boundary pulses (README, section Known issues).

A gain of 2.0 instead of 1.5 lowers the rounding noise against the signal. In the same chain it raises the mean over the thirteen pulses from 0.836 to 0.875 and the lowest from 0.55 to 0.67, and from 0.771 to 0.825 with true box spreads, with the narrow pulses unchanged. It is not deployed, because on the RTL and the model it moves the reported DM of two width-12 pulses at x1 in ``test_beam_sleep_and_wake`` by two trials, and it lets the leading edge of the width-48 pulse in ``test_decimation_boundary`` trigger 22 rounds before the pulse ends. Raising NORM_CTRL.SHIFT from 8 to 12 changes no boundary pulse's S/N by more than 0.3 in the model, because a pulse 420 to 570 spectra after the blank still meets the normalizer's warm-up shift of 8 or 9.

A rounding-error carry along the channels in both requantizers, with a Q7.8 zero-DM mean, answers the three roundings in the loss chain, where ``carry=True`` gives it as a candidate change that is not in the block. With ``carry=True`` and an exact zero-DM mean, at a gain of 2.0, the thirteen pulses reach a mean of 0.968 and a lowest of 0.87 with true box spreads (0.825 and 0.56 without them). A form of the carry was built in the RTL and the bit-exact model and measured. It rounds the carried errors with halves up, because rounding away from zero ties the error to the sign of the sample at the exact halves of x4 and x16 and raises the x4 noise variance by 38%. Its SEED and FACTOR count the Gaussian part at GAIN^2 plus the run edges of the carried rounding, and the box noise measured on the model was 0.98 to 1.03 of the tables. Only trials whose channels all share one path delay lose their noise, because their sums are exact, and they get FACTOR 0. The loss chain then reaches a mean of 0.922 and a lowest of 0.85 over the thirteen pulses, the straddling pulses of ``test_decimation_boundary`` reached 0.84 to 1.01 on the RTL, and the narrow-first grid reached a mean of 0.971 and a lowest of 0.886 with no pulse off on the model. The carry is not in the block, because with it ``test_beam_sleep_and_wake`` reports a width-12 pulse 1.28 trials and 2 samples off on a ridge whose S/N is flat within 1% over five steps, and ``test_dm0_burst_on_pulse`` one pulse 1.64 trials off. With the carry the leading edge of the width-48 boundary pulse also crosses THRESH.TRIG 24 rounds before its trailing edge peaks, so that scenario would need TRIG_HOLD 20.

False events
------------

The matched filter's mean update rounds its shifted step (interface specification, section Matched filter), because with the floor of the step the model, at 1,200 rounds of noise and the threshold at which the float64 search expects 100 events (3.74), reported 37, 32 and 77 events below a delay of 16, from 16 to 63 and from 64 up, against 16, 20 and 64 expected, which fails the lowest range. Rounding the step gave 23 events in that range. ``test_false_alarm_rate`` gives 137 events against 100 on the present RTL, with every DM range within a factor of two.

Coverage
========

``make test`` builds every simulator with Verilator line coverage and cover points (``--coverage-line --coverage-user``) in addition to the assertions, and every simulation run writes its own data file to ``build/coverage/data``. ``make coverage`` runs no test. verilator_coverage merges the data of the last ``make test`` into one lcov trace, and lcov counts the lines and branches of the files under ``rtl/`` only, so the testbenches and checkers do not count. A branch is one arm of an ``if``, a ``case`` or a ``?:`` as Verilator records it. The target is 90% of the lines and 90% of the branches of the RTL as a whole, with every cover point below hit. Missing data, a ``make test`` run that failed or did not finish (``build/coverage/tests.status``), a figure below its target, a missed cover point or an exclusion that no longer matches its line fails the target. The HTML report is written to ``build/coverage/html``.

Figures
-------

The present ``.ci/run`` gives 99.3% of lines (3,790 of 3,818) and 94.4% of branches (12,417 of 13,152), with 15 of 15 cover points and the 20 exclusions below applied. The table below gives the figures of each unit, merged from the data of its ``make test`` run over every unit test folder, the model tests and the short top-level tests (74 data files).

=========  =======================  =========================
Unit       Lines                    Branches
=========  =======================  =========================
common     100.0% (279 of 279)      84.4% (2,918 of 3,459)
decim      100.0% (245 of 245)      100.0% (624 of 624)
detect     99.8% (851 of 853)       99.1% (2,551 of 2,574)
engine     98.9% (831 of 840)       97.0% (2,202 of 2,270)
include    100.0% (16 of 16)        93.8% (90 of 96)
ingest     100.0% (328 of 328)      98.5% (800 of 812)
norm       96.7% (438 of 453)       93.8% (1,019 of 1,086)
output     97.7% (84 of 86)         96.5% (191 of 198)
regs       100.0% (147 of 147)      98.4% (368 of 374)
rfi        100.0% (427 of 427)      99.5% (1,099 of 1,104)
state_mem  100.0% (144 of 144)      100.0% (555 of 555)
total      99.3% (3,790 of 3,818)   94.4% (12,417 of 13,152)
=========  =======================  =========================

Exclusions
----------

A line leaves the figures only through a row of ``dv/coverage/exclusions.txt``, which gives the file, the exact text of the line (or of the first and last line of a range) and the reason. The rows cover three kinds of line: constant functions that only size hardware during elaboration (macro choice in ``ovf_sram_sp``, accumulator widths in ``ovf_decimator``, box shifts in ``ovf_mf_snr``), defensive defaults of the ingest state machines whose unused codes are never entered, and entries of the zero-DM reciprocal table above N_CHAN = 64, which no simulation at the test size can address.

Cover points
------------

Every bound checker except that of ``ovf_sram_sp`` instantiates ``ovf_chk_arm``. Its armed output rises when ``rst_n`` is high after a clock edge with ``rst_n`` low, and falls with ``rst_n``. Every assertion is disabled while it is low, so random initial state before the first reset fires nothing. Checks of outputs in reset use ``reset_seen`` and hold from the second clock edge in reset. ``ovf_sram_sp`` has no reset, so its checker starts at the second clock edge. The checker of each macro wrapper (``ovf_sram_macro_chk``, bound to ``ovf_sram_macro`` in the macro mapping) starts at the third edge, because the clock gate's enable latch also starts random, and from then on asserts that the macro's gated clock has an edge in exactly the cycles in which its chip enable is high. ``ovf_fakeram_chk`` is bound to the macro models themselves, so it sees the net at each macro's clock pin. It is kept in ``dv/sva/macros`` and compiled only by builds that include the macro models, because the top-level builds compile every checker in ``dv/sva``. It starts at the third edge of that pin and asserts that the macro's chip enable is high at every edge there.

The cover points are ``cover property`` statements of the bound checkers, so they are counted wherever the checker is bound. The top-level build compiles every checker as well, so the unit tests and the top-level tests both count toward them. The longest TREADY stall, the most bursts outstanding and the resolution of every reported peak are also logged by the top-level tests. Every cover point of the table below was hit in the run of the figures above.

=======================  ===============  =============================================================
Cover point              Checker          Event
=======================  ===============  =============================================================
``c_trigger_res0``       ovf_trigger_chk  ``trig_valid`` with ``trig_res`` 0
``c_trigger_res1``       ovf_trigger_chk  ``trig_valid`` with ``trig_res`` 1
``c_trigger_res2``       ovf_trigger_chk  ``trig_valid`` with ``trig_res`` 2
``c_trigger_res3``       ovf_trigger_chk  ``trig_valid`` with ``trig_res`` 3
``c_trigger_res4``       ovf_trigger_chk  ``trig_valid`` with ``trig_res`` 4
``c_record_gap``         ovf_dma_chk      a record written with the GAP flag
``c_record_early``       ovf_dma_chk      a record written with the EARLY flag
``c_record_triggered``   ovf_dma_chk      a record written with the TRIGGERED flag
``c_tready_stall``       ovf_ingest_chk   a cycle with ``s_axis_tvalid`` high and ``s_axis_tready`` low
``c_axi_okay``           ovf_dma_chk      a write response with OKAY
``c_axi_slverr``         ovf_dma_chk      a write response with SLVERR
``c_four_outstanding``   ovf_dma_chk      four bursts outstanding
``c_commit_plan_swap``   ovf_regs_chk     a commit with PLAN_SWAP
``c_commit_no_swap``     ovf_regs_chk     a commit without PLAN_SWAP
``c_commit_no_beam``     ovf_regs_chk     a commit with every beam disabled
=======================  ===============  =============================================================

Formal proofs
=============

SymbiYosys proves the units below at small sizes. ``make formal`` runs each job in ``dv/formal`` as one sby call, three jobs at a time with up to two tasks of a job at once, and passes only when the status file of every task reads PASS, so a failed, undecided, timed-out or missing proof fails the target. Each property is also written as a concurrent assertion in the unit's bound checker, which runs in every Verilator test of that unit. The table below gives each task with its size, engine and depth. ``make formal`` took 257 s in the present ``.ci/run``, 256 s of it in the dd_issue job. The times of the table are for scale, because they come from several runs on an eight-core machine shared with other jobs: the fifo, dma and dd_level_fifo rows from an earlier ``.ci/run``, where the whole target took 81 s, the state_mem rows from a run with one job at a time (``FORMAL_JOBS=1``) at a load average of about 40, the state_mem_layout rows from a run with ``FORMAL_JOBS=2`` at a load average of about 7, the mf_bank rows from that job alone (3 s in all), and the dd_issue row from that job run alone with sby.

======================  ====================================  =============  ======================  ========
Task                    Unit and size                         Engine         Depth                   Time
======================  ====================================  =============  ======================  ========
fifo depth1 to depth5   ``ovf_fifo`` at depths 1, 2, 4 and    abc pdr        unbounded               1 to 4 s
                        5, 4-bit words
dma                     ``ovf_dma`` at its fixed sizes,       smtbmc yices   unbounded, k-induction  11 s
                        rings of 1, 2 and 4 slots                            of depth 8
dd_level_fifo count     ``ovf_dd_bank_fifo``, 16 words of 2   smtbmc yices   unbounded, k-induction  5 s
                        bits                                                 of depth 8
dd_level_fifo order     ``ovf_dd_bank_fifo``, 16 words of 2   abc bmc3       bounded, 8 cycles from  16 s
                        bits                                                 reset
dd_issue                ``ovf_dd_issue``, 2 beams, 64         smtbmc         bounded, 8 cycles from  303 s
                        channels, 8 trials                    bitwuzla       reset
state_mem flow          ``ovf_state_mem``, 2 lanes, 4 banks,  abc pdr        unbounded               371 s
                        read delay 10
state_mem bank          ``ovf_state_bank``, 4 lanes, read     smtbmc yices   unbounded, k-induction  273 s
                        delay 10                                             of depth 3
state_mem slots         ``ovf_state_mem``, 4 lanes, 4 banks   smtbmc yices   unbounded, k-induction  315 s
                        reduced to their return contract,                    of depth 4
                        read delay 10
mf_bank small           ``ovf_mf``, 2 beams, 32 channels, 32  abc pdr        unbounded               1 s
                        trials, data path cut
mf_bank test            ``ovf_mf``, 4 beams, 64 channels,     abc pdr        unbounded               1 s
                        128 trials, data path cut
mf_bank reach           ``ovf_mf``, 2 beams, 32 channels, 32  smtbmc yices   cover, 40 cycles        2 s
                        trials, data path cut
state_mem_layout flow   ``ovf_state_mem``, 2 lanes, 4 banks,  abc pdr        unbounded               61 s
                        write buffers of 4, read delay 10
state_mem_layout bank   ``ovf_state_bank``, 2 lanes, write    smtbmc yices   unbounded, k-induction  19 s
                        buffers of 4, read delay 10                          of depth 3
state_mem_layout slots  ``ovf_state_mem``, 2 lanes, 4 banks   smtbmc yices   unbounded, k-induction  25 s
                        reduced to their return contract,                    of depth 4
                        read delay 10
======================  ====================================  =============  ======================  ========

The properties and the checker assertions that carry them in simulation are listed below.

======================  ==============================================================  ========================================
Unit                    Property                                                        Checker assertions
======================  ==============================================================  ========================================
``ovf_fifo``            every accepted word leaves once, in order, with its data        ``a_head_order``, ``a_count_matches``
``ovf_fifo``            count, ``in_ready`` and ``out_valid`` exact                     ``a_count_matches``, ``a_count_bound``,
                                                                                        ``a_no_push_when_full``,
                                                                                        ``a_ready_when_room``,
                                                                                        ``a_no_pop_when_empty``,
                                                                                        ``a_valid_when_stored``
``ovf_dma``             AW and W held until accepted, WLAST on the fourth beat only     ``a_aw_stable``, ``a_w_stable``,
                                                                                        ``a_wlast_fourth``
``ovf_dma``             a burst goes to the issue index, never while ERR or DRAIN is    ``a_burst_slot``, ``a_burst_allowed``,
                        set and never into a slot that software has not read            ``a_burst_room``, ``a_read_behind``
``ovf_dma``             a slot is published only by the OKAY response of its own        ``a_publish_own``, ``a_wr_idx_ref``,
                        burst, in order and once                                        ``a_response_order``, ``a_evt_record``
``ovf_dma``             the first response that is not OKAY freezes DMA_WR_IDX, and a   ``a_err_ref``, ``a_drain_ref``,
                        clear drains every burst outstanding at the clear before        ``a_evt_axi_err``
                        issuing again from DMA_WR_IDX
``ovf_dma``             every record is published or counted as dropped exactly once,   ``a_records_balance``,
                        and the drop count never saturates                              ``a_drop_debt_bound``
``ovf_dd_bank_fifo``    count exact, a push dropped only at capacity, and a stored      ``a_level_count``,
                        value at the head within 6 cycles                               ``a_level_drop_full``, ``a_level_fill``
``ovf_dd_bank_fifo``    the head window holds the oldest values in push order           ``a_level_head``
``ovf_dd_issue``        the first operation of a level issues only after every earlier  ``a_level_hazard``, ``a_release_issued``
                        write of its beam was accepted
``ovf_dd_issue``        an ADD at LAG 0 never issues while a ring write of its read     ``a_ring_hazard``,
                        base by its beam, issued before it, is still open               ``a_read_after_write``
``ovf_dd_issue``        operations issue in queue order, lanes from zero up             ``a_issue_order``
``ovf_state_mem``       every accepted read returns once, exactly STATE_READ_DELAY      ``a_return_delay``, ``a_stall_bounded``
                        cycles later, and the stall always clears
``ovf_state_bank``      a read reaches its lane and slot once, by STATE_READ_DELAY -    ``a_read_backlog``, ``a_write_buffer``,
                        1 cycles, with the youngest write accepted before it            ``a_forward_window``,
                                                                                        ``a_return_deadline``
``ovf_state_bank``      a return belongs to a read that the bank accepted on its lane   ``a_return_owner``
                        4 to STATE_READ_DELAY - 1 cycles before and has not returned,
                        and no return leaves during reset
``ovf_state_mem``       no two banks return to one lane and slot in a cycle             ``a_return_slot_once``
``ovf_state_mem``       two different words never map to one bank and row               ``a_hash_distinct``
``ovf_state_mem``       a read returns the youngest write to its word accepted before   ``a_return_data``
                        its own cycle
``ovf_mf``              the tables' bank select changes only while no seed read is in   ``a_bank_seed_hold``,
                        stages 2 to 4 and no factor read is in stages 6 to 8            ``a_bank_factor_hold``
======================  ==============================================================  ========================================

The inputs of each proof are constrained only as the protocol or the surrounding logic constrains them, and reset may be asserted in any cycle. The AXI4 slave of the DMA proof sets AWREADY and WREADY freely, answers a burst only after its address and last beat were accepted, and may return any BRESP. Software frees only published slots, the ring size stays fixed while the block runs, and the ring base is one aligned constant. Records arrive in any cycle, and the record data is left out because no property reads it. The level FIFO is popped by at most the values in its prefetch buffer. The issue proof admits a group only when the queue has room and releases a scoreboard entry only for an issued write, and it assumes that the write-back holds at most 64 writes of one beam. The engine checker asserts the scoreboard count below 192 in simulation. Every input of the matched-filter proof is free.

The drop count of the DMA is proved with a bound on the drop debt, the pending drop events. The debt plus the number of outstanding bursts, less one while a burst's beats are still read from the FIFO, plus the number of records above 30 in the record FIFO never exceeds 10, so the 6-bit debt never saturates.

The state-memory proofs run at the chip's read delay of 10, with write buffers of 8 entries and one request stage and one read data stage in every RAM, as on the chip, and with four banks, two beams and one word per stream, which gives two rows in every bank. The bank and slots tasks use the chip's four lanes and the flow task uses two. All three tasks are unbounded. The flow task takes the whole ``ovf_state_mem`` with its banks. The bank task takes one ``ovf_state_bank``, rebuilds the top level's admission, tick and sleep delay around it, and leaves the stall and ready of the other banks free. Its helper invariants follow the tracked read through the read queue, the request stage, the RAM read register, the read data stage and the return tags, and give the tracked word's value as the RAM, the request stage and the write buffer hold it. They also tie every queued read and every return tag to a read accepted on its lane at its age. The proof therefore covers forwarding from the write buffer and the order of reads and writes across the RAM stages.

The slots task takes ``ovf_state_mem`` with every bank replaced by ``ovf_state_bank_stub``, whose outputs are free apart from the return contract of a bank. A bank returns only a read that it accepted on that lane 4 to 9 cycles before and has not yet returned, on the slot given at acceptance, and it returns every such read by its ninth cycle. The data of the tracked read's return is assumed to be the youngest older write of its word. The bank task proves this contract for a real bank under the same admission. Its ownership assertions give the first part. Its tracked read, which can be any read because the lane, word and start are free, returns exactly once within 9 cycles with the youngest older write of its row and beam in that bank. The slots task proves that the address map is invertible, so that this write is the youngest older write of the word. On that contract the slots task shows that no two banks meet on one return slot and that the output register carries the tracked read's data in its due cycle. Its helper invariants tie every read held by a stub to the acceptance history and the tick, keep each lane and age in one bank at most, and keep the tracked read's data in its slot from its return to the cycle before it is due. The slots task also checks that the data valid of every read comes exactly at the read delay, as the flow task does at two lanes, where it also shows that the stall clears. Together the three tasks show without a bound that the state memory loses, duplicates and reorders no read.

These sizes cover the design for the following reasons. The read delay, the write-buffer depth, the RAM stages, the four-bit tick and, in the bank and slots tasks, the four lanes are those of the chip, so every queue depth, risk level and return window in those proofs is the one that is built. The tracked word, lane and start are free, so each property holds for every read. Four banks give each bank both busy and idle neighbours, and the bank task leaves the other banks free, so its result holds for any bank count. Two beams exercise the beam compare of the forwarding and the sleep of one beam beside an awake one, and two rows give a hit and a miss for every row compare. The flow task runs at two lanes, where a bank raises its risk flags above 5 queued reads or 6 buffered writes, against 3 and 4 with four lanes, because an abc pdr run at four lanes was stopped after eight minutes without a result. That the stall clears at four lanes is therefore checked only in simulation, by ``a_stall_bounded``.

The three layout tasks repeat the flow, bank and slots tasks with the two lanes and the write buffers of four entries with which the state memory is laid out (``PNR_PARAMS_ovf_state_mem`` in the Makefile). There a bank raises its risk flags above 5 queued reads or 2 buffered writes, and a stall lasts at most 14 cycles. The channel count, the DM count and the stream size set only the address and data widths and the RAM depth, so they stay at the small size. At the layout's 1,920 rows of 10 bits per bank and beam the RAM wrapper maps to fakeram7_2048x39 macros, whose contents the bank task cannot follow. The stubs of the slots task keep only the return contract, so the slots task of state_mem_layout differs from that of state_mem in its lane count alone.

The properties were shown to fail on faults planted in copies of the RTL. Each copy was run as a bounded check (abc bmc3, 24 cycles) at the size of its task with the helper invariants taken out of the proof wrapper, so that the property itself is reached. The last fault was run at two lanes, because at four lanes the check had not reached step 13 after nine minutes. The write-risk fault was run with smtbmc yices, because abc bmc3 stopped with an error while writing its trace, and its simulation column comes from ``test_state_mem_layout_size``. Most copies also ran ``test_state_mem`` with the bound checker. The table below gives the first step at which the property failed and the first checker assertion that failed in simulation, which stops the test.

========================================================  ===========  ===================================  ====  =======================
Fault                                                     Task         Property that failed                 Step  First checker assertion
========================================================  ===========  ===================================  ====  =======================
``sm_tick`` of ``ovf_state_mem`` held still               slots        no two banks on one return slot      8     not run
each bank's read select compares the low bank bit only    slots        no two banks on one return slot      7     ``a_return_slot_once``
the bank bits of the address map leave out the low group  slots        address map invertible               2     ``a_hash_distinct``
the output reads the slot of the read one cycle younger   slots        youngest older write when due        14    not run
a return tag carries its read's slot plus one             bank         return 4 to 9 cycles after its read  7     ``a_return_owner``
a return tag carries lane 0 for every read                bank         return of a read the bank holds      7     ``a_return_slot_once``
the return-valid stages reset to ones                     bank         no return during reset               2     not run
a bank issues a read only while two are queued            bank         every read returned by cycle 9       9     ``a_forward_window``
a read served from the write buffer is not returned       bank         every read returned by cycle 9       13    ``a_return_deadline``
the write risk level of a bank one entry higher           layout bank  youngest older write at the return   9     ``a_write_buffer``
========================================================  ===========  ===================================  ====  =======================

The bank proof of the matched filter cuts two parts of ``ovf_mf`` to values that are free in every cycle. A free value can take every value of the logic it replaces, so a cut only adds behaviours and a pass holds for the unit as written. The history and statistics macros, the box sums, the statistics update and the S/N stages (``ovf_mf_ram``, ``ovf_mf_box``, ``ovf_mf_stats`` and ``ovf_mf_snr``) are black boxes, because no handshake, valid bit or bank select reads their data. The seeded flags and ages of the streams are cut as well. They are clocked by the gated beam clocks, which the proof's one-clock model would clock on every cycle, and they only decide whether a trial reads a table. The proof script fails if a latch is left after the cuts, so a flop on a gated clock cannot enter the model unnoticed. The reach task shows a bank change after a seed read and a factor read at step 27. The proof was run on three faults planted in copies of ``ovf_mf``, with the small task and with a bounded check (smtbmc yices, 12 cycles). Both failed on every copy. The table below gives the property that failed and the step of the bounded check.

========================================================  ==========================  ====
Fault                                                     Property that failed        Step
========================================================  ==========================  ====
a new epoch enters without waiting for the pipeline       no seed read in flight      4
the drain leaves out stages 0 and 1                       no seed read in flight      4
the drain leaves out stages 4 to 6                        no factor read in flight    8
========================================================  ==========================  ====

Two proofs are bounded at 8 cycles from reset, because their unbounded versions did not finish within ten minutes. The order proof of the level FIFO carries values through the staging slots, the banks and the prefetch buffer, but wrap-around of the bank and prefetch pointers is not shown to be reached. The scoreboard proof covers groups entering the queue, their issue at stage 1 and the release of their writes, and a copy of the unit without the scoreboard check fails it at step 4. The same job proves the ring rule for one ring base, a free constant, and counts a write of that base as open from its issue until every write of its beam has been released, which is stricter than the rule needs. The job runs smtbmc with bitwuzla, because abc bmc3 does not finish step 5 of the ring rule within 15 minutes. A copy of the unit without the ring check fails it at step 3. The three rules are checked without a bound in simulation, by ``a_level_head``, ``a_level_hazard`` and ``a_ring_hazard``. The scoreboard proof turns undefined values of the netlist into free inputs (``setundef -anyseq``), which can only widen the behaviours it checks.

Mutants
=======

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own copy of the tree and runs the row's unit test there. A row gives the file, the line, the old text, the new text and the test. The 30 rows were drawn across the units with shuf, half of them in control logic. A row leaves the table only when it does not build or its line is gone, and later draws only add rows. A row applies to the line nearest its line number that holds its old text, so edits above a drawn line do not lose it. Before any mutant runs, each distinct test command of the selected rows runs on an unmutated copy of the tree. A row whose command fails there or passes no pytest entry is marked "baseline failed" and fails the target, because a renamed test (``COCOTB_TEST_FILTER`` matching nothing) or a test that already fails would otherwise count the mutant as killed. A row whose test fails is killed. A row that does not build, whose text is gone or whose test runs past the time limit is undecided and fails the target. Rows listed in ``dv/mutants/equivalent.tsv`` are checked with eqy against the unmutated module at the test size instead, and at most two rows may be waived with a reason in ``dv/mutants/waivers.tsv``.

The table below gives the outcome of ``make mutants`` in the present ``.ci/run`` (971 s), after every row's test had passed on the unmutated tree. M022 sits on the record's width field, where it gives the width less one.

========================  ====  ============
Outcome                   Rows  Mutants
========================  ====  ============
killed by the unit test   27
proved equivalent by eqy  1     M005
waived with a reason      2     M018, M026
========================  ====  ============

Targeted faults
---------------

Logic added after the draw is reached by no drawn line. Faults written by hand for it are kept apart from the drawn table in ``dv/mutants/targeted.tsv`` and run with ``scripts/run_mutants.py --table dv/mutants/targeted.tsv --all``, which applies each row to its own copy of the tree and runs a baseline of each test command first, as for the drawn rows. Each row names one unit test. Most rows select it with ``COCOTB_TEST_FILTER``, which matches every test whose name contains the filter. The RAM wrapper rows also name one case of ``test_sram_sp`` by its pytest node. The normalizer rows run the ``ovf_norm_stats`` entry of ``test_norm``, which sets its own filter, so all seven of its tests run. A failing test kills the row, and a testbench cycle watchdog counts as a failure. A build error or a run past the wall-clock limit is no kill. The targeted rows are not run in CI.

Rows T01 to T08 cover the record FIFO on its SRAM in ``ovf_ram_fifo``, the issue window, same-word flag and delayed scoreboard add of ``ovf_dd_issue``, and the registered selects and strobes of ``ovf_cluster``. T11 and T12 cover the matched filter's output head and its per-width factor-copy select. T13 to T27 cover the register stages, decode, RAM stages and macro clock gates, and the table names the module of each.

Every row was run on the present RTL, two at a time, after each test command had passed on an unmutated copy. The rows took 1,473 s of wall time together, with T19, T22 and T25 run again alone with the tests named in the table (35 s, 20 s and 62 s). The clusterer's rows T07, T08, T24 and T25 were run again on the present clusterer, two at a time, and failed at the same checks. The table below gives each row's fault, its test and the first check that failed. A failure of the bound checker is given by the assertion's name, or by its subject where the assertion has no name.

===  ==================================  ==================================================  =============================  ========================
Row  Logic                               Fault                                               Test                           First failing check
===  ==================================  ==================================================  =============================  ========================
T01  ``ovf_ram_fifo`` head bypass        push bypasses the RAM with reads still pending      random_traffic                 ``a_bypass_order``
T02  ``ovf_ram_fifo`` read issue         read issued without counting reads in flight        random_traffic                 ``a_head_bound``
T03  ``ovf_ram_fifo`` full flag          full flag set one word late                         random_traffic                 testbench (in_ready)
T04  ``ovf_dd_issue`` window             entry picked by its own index, not its source       bit_exact_full_dm              ``a_head_window``
T05  ``ovf_dd_issue`` level check        scoreboard read without last cycle's writes         one_beam_short_levels          ``a_level_hazard``
T06  ``ovf_dd_issue`` same-word flag     key compared with the tail, not the previous entry  bit_exact_full_dm              ``a_move_word``
T07  ``ovf_cluster`` emit strobe         strobe decoded from the current state               cluster_join_bridge            checker (record strobe)
T08  ``ovf_cluster_view`` select         select without the slot's valid bit                 cluster_join_bridge            checker (view select)
T11  ``ovf_mf`` output head              head loads only when empty                          mf_throughput                  testbench watchdog
T12  ``ovf_mf_tables`` copy select       copy 0 read for both banks                          mf_exact                       testbench (6,620 beats)
T13  ``ovf_ingest_skid`` spare register  spare drops its beat while the output is held       test_random_traffic            testbench watchdog
T14  ``ovf_regs`` decode                 decode loads only in a setup phase                  test_access_without_setup      testbench (PSLVERR)
T15  ``ovf_regs`` decode flag            flag held through the response cycle                test_setup_in_reset            testbench (read data)
T16  ``ovf_rfi`` RAM read latency        latency leaves out the request stage                test_mixed_traffic             testbench (beat 2)
T17  ``ovf_sram_sp`` request copies      macro enables from the group, not the row           [14-6480-True-1-0]             testbench (read data)
T18  ``ovf_sram_sp`` read data stage     row select loads with its own level's valid         [40-1500-True-1-1]             testbench (read data)
T19  ``ovf_sram_macro`` clock gate       64x21 macro clocked by the free clock               [14-6480-True-1-0]             ``a_pin_edge_is_access``
T20  ``ovf_norm_score`` stage 9          stage loads with its own valid                      ``ovf_norm_stats`` entry       ``a_out_spectrum_start``
T21  ``ovf_norm_stats`` update fields    beam taken without the epoch field's offset         ``ovf_norm_stats`` entry       testbench (z)
T22  ``ovf_decimator`` input skid        skid takes beats without the out-of-reset flag      decim_first_cycle_after_reset  testbench (job count)
T23  ``ovf_decim_jobs`` time read        table read at the job queue's tag                   decim_every_resolution         testbench (dec_time)
T24  ``ovf_cluster_view`` copies         view uses the select ahead of its register          cluster_random                 checker (view select)
T25  ``ovf_cluster`` time tag            tag taken from the point FIFO head                  cluster_time_fifo_empty        testbench (trigger time)
T26  ``ovf_mf`` head register            head data loads while the head is held              mf_exact                       checker (output hold)
T27  ``ovf_mf_tables`` bank stage        bank select one stage early                         ``test_mf`` entry              survived (rule proved)
===  ==================================  ==================================================  =============================  ========================

T19 connects the clock pin of one macro size to the free clock. The data is unchanged, and ``ovf_sram_macro_chk`` cannot see a macro wired around its gate, because it counts the edges of the gate's output rather than those at the macro's clock pin. ``ovf_fakeram_chk`` is therefore bound to the macro models in the macro cases of ``test_sram_sp``. From the third edge at a macro's clock pin it asserts that every edge there comes with the macro's chip enable high, which the gate guarantees and a free clock breaks in the first idle cycle. Four of the twelve macro cases of ``test_sram_sp`` have shapes that the wrapper maps to fakeram7_64x28, 256x32, 256x34 and 256x256, so that the cases reach eight of the nine macro sizes. No shape maps to fakeram7_64x256, because ten fakeram7_64x28 macros hold any slice that it would hold (64 words of up to 280 bits) in a footprint of 1,860 um^2 against its 1,892 um^2. ``test_sram_macro_64x256`` therefore drives ``ovf_sram_macro`` at that size directly, through a harness with the wrapper's ports (``dv/tests/unit/common/ovf_sram_macro_tb.sv``), and runs the three tests of ``test_sram_sp`` on it with both clock checkers bound. All twelve macro cases and the direct case pass with the checker on the present RTL, and the same fault applied on a copy to the fakeram7_64x256 instance was killed by ``a_pin_edge_is_access`` in the direct case. The same fault, applied on a copy to the fakeram7_256x34 instance instead, was killed by ``a_pin_edge_is_access`` in case ``[34-256-True-1-1]``.

T22 lets the decimator's input skid buffer take a beat while the out-of-reset flag still holds ``nrq_ready`` low, so a beat offered in the first cycle after reset enters twice. The case arises only at the unit boundary, because at the top level the requantizer's valid is itself a reset flop. ``decim_first_cycle_after_reset`` offers a configuration marker on the sample bus and a round time on ``rtq`` in the cycle in which ``rst_n`` rises, checks that ``nrq_ready`` and ``rtq_ready`` are low in that cycle, holds both until they are taken, and compares 18 rounds of jobs with the model. It then checks that no further job follows. With the fault the marker enters twice and the unit emits 36 jobs against the model's 35.

T25 takes the clusterer's time tag from the head of the point FIFO rather than from the point being processed. The other cluster tests refill the FIFO faster than the clusterer takes points, so the head always holds the same job's next point or its end marker. The bench's time source answers ``clu_time_tag`` one cycle later, as ``dec_time`` does. ``cluster_time_fifo_empty`` wraps the FIFO with a burst of 256 points, then sends 48 jobs of one or two points each. Every such job waits 60 idle cycles before its points and 10 to 24 cycles before its end marker, so the FIFO is empty while its points are processed. Its triggers and records, times included, are compared with the model. With the fault 94 of the 140 triggers and records differ, the first in a trigger's time. At the top level the fault is also killed by ``test_dm0_burst_on_pulse``, whose eight triggers come two or three rounds early with it.

T27 selects the factor copy with the bank one stage early. A new epoch, and with it a new plan bank, enters the matched filter only into an empty pipeline, so the fault is argued to be equivalent at the ports of ``ovf_mf``. eqy cannot decide it at the boundary of the mutated module. It was run between the present ``ovf_mf_tables`` and the mutated copy, at the test size with the sat strategy of the drawn rows, and stopped after 987 of its 10,832 partitions had been proved equivalent. The partition of the bank register, run alone with the SymbiYosys task that eqy wrote for it, fails at step 2, because ``tab_bank`` is a free input at that boundary.

The rule that makes the fault harmless is proved over ``ovf_mf`` instead, and checked in simulation. The tables decode ``tab_bank`` with each read request and register it again for the copy select of the read data, so a seed read needs one bank from stage 1 to stage 4 and a factor read from stage 5 to stage 8. ``ovf_mf_chk`` asserts that ``tab_bank`` changes only while no seed read is in stages 2 to 4 (``a_bank_seed_hold``) and no factor read is in stages 6 to 8 (``a_bank_factor_hold``). Under that rule the early select of T27 sees the same bank as the register that it bypasses. The row runs all seven test-size tests of the ``test_mf`` entry, of which ``mf_exact`` alone swaps the plan bank, while trials of the old epoch are still in the pipeline. All seven pass with these assertions on the present RTL, and all seven pass with the fault, which therefore survives. At the top level ``test_plan_change_in_flight``, which swaps the plan while sweeps are in flight, passes with the assertions both on the present RTL and with the fault. On a copy whose tables take ``cfg_plan_bank`` in place of ``mf_bank_act``, ``a_bank_factor_hold`` fails in ``mf_exact``, so the assertion is reached. The mf_bank job of ``make formal`` proves both assertions without a bound at the layout size and the test size of ``ovf_mf``. That the early select then changes nothing at the ports rests on reading the RTL. The S/N of a trial reaches the output only while its stream is live, and the statistics only on an update step. A live trial of a valid resolution is an update step, and an update step reads its factors in stage 5, so its factors are selected in stage 8 with the bank that the rule holds still. No proof or equivalence check covers that step, so T27 is neither proved equivalent nor waived.

T05 is caught by the engine test ``one_beam_short_levels``, because with every beam enabled no first-of-level operation meets its case.
