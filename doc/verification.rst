==================================
Ovalle-FRB verification plan
==================================

.. sectnum::

The block is verified against one transaction-level reference model, described in the model document and written from the interface specification. The model tests run in seconds with pytest in ``dv/model/tests``. The top-level tests in ``dv/tests/top`` drive ``ovf_top`` at the test size with cocotb on Verilator, from random initial state with assertions on, and compare it with the model at the ports and at the observation points ``dec_job_*``, ``dec_jb_*`` and ``eng_tr_*``. Expected values come from the model only.

Bus models
==========

The bus models in ``dv/bfm`` wake Python on the clock only while a transfer is pending. Idle stretches pass with a timer. The table below lists them.

=====================  ==========================================================================
Model                  Behaviour
=====================  ==========================================================================
AxisSource             spectra from prepared beat lists, random source gaps, full-rate pacing
ApbMaster              APB4 reads and writes, PSLVERR returned and checked
AxiWriteSlave          host memory, random AWREADY, WREADY and BVALID, response delays and errors,
                       address and response times for the ring checker, reset with the block
TriggerMonitor         every ``trig_valid`` cycle with its payload
HandshakeMonitor       accepted beats of a valid/ready bus (``dec_job``, and ``eng_tr`` in a window)
WriteMonitor           every write of the job buffer (``dec_jb``)
=====================  ==========================================================================

Top-level tests
===============

Every test below is its own pytest entry, and all of them share one Verilator build (about 85 s), so that a failing scenario does not hide the others. The table below gives each test with its traffic, its simulated length and its last measured wall time. Up to three simulations shared the machine during these runs, and a blank time means the test has not yet finished a run on the RTL.

==========================  ====================================================================  ==========  ==========
Test                        Traffic                                                               Rounds      Wall time
==========================  ====================================================================  ==========  ==========
test_register_reset_and...  APB only                                                              0           0.1 s
test_commit_rules           commits with no beam, threshold commit, 8 rounds                      8           11 s
test_reset_in_traffic       reset with packets, APB and AXI bursts in flight, then 200 rounds     360         131 s
test_dma_ring_and_errors    noise and 32 pulses at S/N 3 thresholds, ring of 8, SLVERR on burst   360         172 s
test_every_trial_crosses    candidate threshold 0 for 12 rounds at x1, x2 and x4                  300         215 s
test_dm0_burst_on_pulse     flat and sloped bursts of 3 and 12 sigma inside pulse sweeps          700         254 s
test_decimation_boundary    pulses whose edges fall inside x2 and x4 samples                      440         512 s
test_gaps_and_restart       lost packet, silent beam, sequence restart at 0                       1,100       756 s
test_plan_change_in_flight  plan swap with sweeps in flight                                       700         474 s
test_beam_sleep_and_wake    beam 2 asleep for 200 rounds                                          900
test_pulses_full_rate       four beams, five resolutions, random DMA backpressure                 1,100       see README
test_sensitivity_grid       40 pulses over DM, width and phase, bright and low-DM wide            2,070       see README
test_false_alarm_rate       pure noise at the threshold for 100 expected events                   1,200       see README
==========================  ====================================================================  ==========  ==========

The top level simulates at about 5,000 cycles per second with the cocotb build (100,000 idle cycles take 19 s with no Python activity), so a run of 1,000 rounds at full rate takes about eight minutes. The suite therefore takes well over its aim of five minutes.

Checks
======

The table below maps each requirement and corner case to the test that covers it and gives its state. "Model" means the check runs against the reference model only. "Written" means the top-level test exists but has not yet finished a run on the RTL. Where a test fails on a target while the RTL equals the model bit for bit, the state says so.

=========================================================  ====================================================  ==================
Requirement or case                                        Test                                                  State
=========================================================  ====================================================  ==================
plan compiler equals direct dedispersion                   test_fdmt.py test_engine_equals_direct                passing
warm trials independent of unwritten ring words            test_fdmt.py test_warm_trials_ignore_initial_memory   passing
ring lengths, fit check, plan fields, APB list             test_plan.py                                          passing
SEED and FACTOR against simulated zero-DM noise            test_plan.py test_seed_matches_simulated_noise        passing
rsqrt error bound                                          test_frontend.py test_rsqrt_error_bound               passing
every spectrum enters dedispersion once per resolution     Bench.check_jobs (descriptors and samples), all       passing in seven
                                                           traffic tests                                         tests
the integer transform equals the model's                   Bench.check_trials in a window of warm steps          passing (56 blocks,
                                                                                                                 decimation test)
a trigger follows each crossing within its bound           Bench.check_triggers and check_pulses                 written
four beams at full rate, random DMA backpressure,          test_pulses_full_rate                                 written
no spectrum dropped
trigger within 64 spectra of the completing spectrum       test_pulses_full_rate, test_dm0_burst_on_pulse,       written, fails in
                                                           test_decimation_boundary                              the model (5.2)
arrival time to one sample and DM to one trial at the      check_pulses, full-range plan in                      written, fails in
resolution of the peak                                     test_pulses_full_rate                                 the model (5.2)
sensitivity grid, mean 90% and floor 75% of the optimum    test_sensitivity_grid                                 written, fails in
                                                                                                                 the model (5.1)
bright wide and low-DM wide pulses at 75%                  test_sensitivity_grid                                 written, fails in
                                                                                                                 the model (5.1)
false events on Gaussian noise within a factor of two      test_false_alarm_rate                                 written, total
                                                                                                                 passes and lowest
                                                                                                                 DM range fails in
                                                                                                                 the model (5.3)
pulse straddling a decimation boundary                     test_decimation_boundary                              failing on S/N and
                                                                                                                 DM (5.1), RTL
                                                                                                                 equals the model
broadband burst at DM 0 on a real pulse                    test_dm0_burst_on_pulse                               failing, one DM
                                                                                                                 miss, RTL equals
                                                                                                                 the model
input gap in a sweep, GAP flag in records                  test_gaps_and_restart                                 passing
DM-plan change with sweeps in flight                       test_plan_change_in_flight                            passing
beam re-enabled from sleep                                 test_beam_sleep_and_wake                              written
commit with every beam disabled                            test_commit_rules                                     passing
committed threshold against a later shadow write           test_commit_rules                                     passing
second commit while pending, plan write while pending      test_commit_rules                                     passing
register reset values and access types                     test_register_reset_and_access                        passing
counter saturation                                         not reachable in a test run (2^32 events)             not covered
reset in mid-traffic, access on every port in the first    test_reset_in_traffic                                 passing
cycle after it
DMA ring nearly full, four bursts outstanding, error       test_dma_ring_and_errors                              failing, at most
                                                                                                                 two outstanding
response in mid-stream, random backpressure
every trial above the candidate threshold                  test_every_trial_crosses                              passing
lost packet, long-silent beam, sequence restart at 0       test_gaps_and_restart                                 passing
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
DR-4   test_beam_sleep_and_wake                                    written
DR-5   test_sensitivity_grid, bright wide pulses                   written, fails in the model (5.1)
DR-6   test_sensitivity_grid low-DM wide pulses,                   written, fails in the model
       test_false_alarm_rate by DM range                           (5.1, 5.3)
DR-7   test_dma_ring_and_errors                                    failing, four outstanding not seen
DR-8   test_commit_rules                                           passing
DR-9   test_commit_rules                                           passing
DR-10  wall time of each top test                                  fails (section 2)
DR-11  synthesis report                                            outside this plan
DR-12  test_every_trial_crosses                                    passing
DR-13  test_pulses_full_rate, longest TREADY stall logged          written
SR-1   test_pulses_full_rate (trigger from the held peak)          written
SR-2   test_beam_sleep_and_wake (warm flag at the trial bus)       written
SR-3   test_commit_rules                                           passing
SR-4   unit test of the normalizer                                 outside this plan
SR-5   test_commit_rules, threshold commit without swap            passing
SR-6   unit test of the DMA                                        outside this plan
=====  ==========================================================  ==================================

Findings of the model runs
==========================

Sensitivity
-----------

The grid of ``test_sensitivity_grid`` run through the model gives a mean ratio of about 0.78 of the float64 optimum, with about ten of forty pulses below 0.75. Narrow pulses lose 15 to 25% to the plan's integer path delays (the largest path delay error is 1.35 samples) and to 4-bit requantization. Wide pulses lose more when an earlier pulse of the same beam has passed through the matched filter's history less than about 2^MF_SHIFT steps before, because its clipped values raise the trial variance and shift the mean near its DM. Low-DM wide pulses keep only the edges of the pulse after zero-DM subtraction, which a boxcar matches poorly. The straddling pulses of ``test_decimation_boundary`` reach 0.72 to 0.80 when narrow and 0.48 to 0.80 when wide.

Accuracy
--------

With the full-range plan and the reset matched-filter settings, the full-rate scenario misses 2 of 16 pulses in the model, each by 1.4 to 1.5 trials (and one also by two samples in time, for a pulse whose last sample holds only 3% of a sample). The plan's path delay error of up to 1.35 samples and the flat top of the S/N over DM for a box wider than the pulse account for both. The first verifier's scenario missed about half of 24 pulses because its short-DM plan spaced trials 0.24 samples apart and its matched-filter shift of 4 let noise in the running mean inflate wide boxes.

False events
------------

At 1,200 rounds of noise and the threshold at which the float64 search expects 100 events (3.74), the model reports about 146 events, within a factor of two. The split by delay (below 16, 16 to 63, 64 and above) is 37, 32 and 77 against 16, 20 and 64, so the lowest range fails. The floor shift in the matched filter's mean update accounts for most of the excess, because replacing it with rounding gives 23 events in that range.

Cover points
============

The cover points below are planned. The TREADY stall figures, the most outstanding bursts, the record counts and the resolution of every reported peak are logged by the tests, and none is yet checked for a hit.

* triggers at every resolution;
* records with each of the GAP, EARLY and TRIGGERED flags;
* TREADY stall cycles and the longest stall;
* AXI bursts with OKAY and with SLVERR responses, four bursts outstanding;
* commits with and without PLAN_SWAP, and a commit with every beam disabled.
