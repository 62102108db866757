==================================
Ovalle-FRB verification plan
==================================

.. sectnum::

The block is verified against one transaction-level reference model, described in the model document and written from the interface specification. The model tests run in seconds with pytest in ``dv/model/tests``. The top-level tests in ``dv/tests/top`` drive ``ovf_top`` at the test size with cocotb on Verilator, from random initial state with assertions on, and compare it with the model at the ports and at the observation points ``dec_job_*``, ``dec_jb_*`` and ``eng_tr_*``. Expected values come from the model only.

Bus models
==========

The bus models in ``dv/bfm`` wake Python on the clock only while a transfer is pending. Idle stretches pass with a timer. The table below lists them.

=====================  =====================================================================
Model                  Behaviour
=====================  =====================================================================
AxisSource             spectra from prepared beat lists, random source gaps, full-rate pacing
ApbMaster              APB4 reads and writes, PSLVERR returned and checked
AxiWriteSlave          host memory, random AWREADY, WREADY and BVALID, response delays and errors
TriggerMonitor         every ``trig_valid`` cycle with its payload
HandshakeMonitor       accepted beats of a valid/ready bus (``dec_job``, ``eng_tr``)
WriteMonitor           every write of the job buffer (``dec_jb``)
=====================  =====================================================================

Checks
======

The table below maps each requirement to the test that covers it and gives its state. "Model" means the check runs against the reference model only, "written" means the top-level test exists but has not yet run against the RTL, because ``ovf_top`` does not build yet.

=========================================================  ====================================================  ==============
Requirement or case                                        Test                                                  State
=========================================================  ====================================================  ==============
plan compiler equals direct dedispersion                   test_fdmt.py test_engine_equals_direct                passing
warm trials independent of unwritten ring words            test_fdmt.py test_warm_trials_ignore_initial_memory   passing
ring lengths, fit check, plan fields, APB list             test_plan.py                                          passing
SEED and FACTOR against simulated zero-DM noise            test_plan.py test_seed_matches_simulated_noise        passing
rsqrt error bound                                          test_frontend.py test_rsqrt_error_bound               passing
every spectrum enters dedispersion once per resolution     test_top.py, Bench.check_jobs in every traffic test   written
every warm trial equals the model                          Bench.check_trials in every traffic test              written
trigger follows each crossing within its bound             Bench.check_triggers, check_pulses                    written
four beams at full rate, random DMA backpressure           test_pulses_full_rate                                 written
DM within one trial, time within one sample                test_pulses_full_rate (check_pulses)                  written
no spectrum dropped (CNT_SPECTRA, CNT_DROPPED)             test_pulses_full_rate                                 written
sensitivity grid, 90% mean and 75% floor                   not written                                           open
bright wide and low-DM wide pulses at 75%                  not written                                           open
false events on Gaussian noise within a factor of two      not written                                           open
pulse straddling a decimation boundary                     pulse_scenario places pulses at every phase           written
broadband burst at DM 0 on a real pulse                    not written                                           open
input gap in a sweep, GAP flag in records                  test_gaps_and_restart                                 written
DM-plan change with sweeps in flight                       test_plan_change_in_flight                            written
beam re-enabled from sleep                                 test_beam_sleep_and_wake                              written
commit with every beam disabled                            test_commit_rules                                     written
committed threshold against a later shadow write           test_commit_rules                                     written
second commit while pending, plan write while pending      test_commit_rules                                     written
register reset values and access types                     test_register_reset_and_access                        written
counter saturation                                         not reachable in a test run (2^32 events)             not covered
reset in mid-traffic, access in the first cycle after it   test_reset_in_traffic (APB only)                      written, partial
lost packet, long-silent beam, sequence restart at 0       test_gaps_and_restart                                 written
=========================================================  ====================================================  ==============

Design review items
===================

The table below maps the design-review findings to their tests.

=====  ==========================================================  ==================================
Item   Test                                                        State
=====  ==========================================================  ==================================
DR-1   test_gaps_and_restart, restart at 0                         written
DR-2   test_gaps_and_restart, lost packet and silent beam          written
DR-3   test_frontend.py test_normalizer_follows_level_step         passing (model)
DR-4   test_beam_sleep_and_wake                                    written
DR-5   sensitivity grid, bright wide pulses                        open
DR-6   sensitivity grid, low-DM wide pulses                        open
DR-7   AXI error and nearly full ring under backpressure           open (model checker in dma.py)
DR-8   test_commit_rules                                           written
DR-9   test_commit_rules                                           written
DR-10  wall time of each top test, logged                          written
DR-11  synthesis report                                            outside this plan
DR-12  burst with every trial above threshold                      open
DR-13  test_pulses_full_rate, longest TREADY stall logged          written
=====  ==========================================================  ==================================

Cover points
============

The cover points below are planned. Only the TREADY stall figures are collected so far, and none is yet checked for a hit.

* triggers at every resolution;
* records with each of the GAP, EARLY and TRIGGERED flags;
* TREADY stall cycles and the longest stall;
* AXI bursts with OKAY and with SLVERR responses;
* commits with and without PLAN_SWAP, and a commit with every beam disabled.
