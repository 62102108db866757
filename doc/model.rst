==================================
Ovalle-FRB reference model
==================================

.. sectnum::

The reference model is a Python package (``dv/model/ovfmodel``) written from the interface specification. It is bit-exact for the integer path, from the input packets to the candidate records, and float64 for the sensitivity figures. The testbench compares the RTL with it at the ports and at the observation points, and the plan compiler in it produces the plans that the host loads.

Modules
=======

The table below lists the modules of the package.

=============  ==============================================================  ==========
Module         Contents                                                        Arithmetic
=============  ==============================================================  ==========
consts.py      constants read from the RTL include files, build sizes          
plan.py        plan compiler, ring layout, fit check, SEED and FACTOR tables   float64 in, integer out
fdmt.py        plan-driven engine, direct dedispersion                         bit-exact
frontend.py    ingest, normalizer, RFI, requantizer, decimator, rsqrt          bit-exact
detect.py      matched filter, peak finder, clusterer, records, sensitivity    bit-exact, float64
dma.py         host-ring protocol checker                                      bit-exact
top.py         whole block from packets to triggers and records                bit-exact
stimulus.py    Gaussian noise spectra with dispersed pulses                    float64
search.py      float64 pulse optimum, expected false events                    float64
loss.py        one beam's search chain with any stage made exact               float64
=============  ==============================================================  ==========

Plan compiler
=============

Recursion
---------

Channel c is represented by its centre frequency, channel 0 lowest, and the default band is 0.75 to 1.5 GHz. Its share of the full-band delay is s(c) = K(0, c) / K(0, N-1) with K(i, j) = f_i^-2 - f_j^-2. A node of the FDMT tree covers channels c0 to c1, and each of its values is one sum of those channels along a set of integer path delays, referred to c0. A value with lower child value a and upper child value b computes

  X(t) = L[a](t) + U[b](t - lag).

Values are built bottom-up. Each aims at a target full-band delay x, for which channel c should lie x (s(c) - s(c0)) samples behind c0. For each target the compiler takes, among the children's values whose targets lie near x, the lower value with the smallest worst-case error over its channels, and the upper value and integer lag with the smallest worst-case error once the lag is added. Every merge therefore corrects the rounding that its children left, instead of adding its own. Node targets step by one sample of the node's own delay span, and by half a sample for lower children, whose values pass through the level FIFO and need no ring. Targets that give the same operation share one value. The root takes x = d D / (N_DM - 1) for trial d as its targets, where D is the plan's largest delay (N_DM - 1 by default, smaller for a short-DM plan), and the values that no trial reaches are then dropped from the root down.

Layout
------

Level 0 moves the even channels into the level FIFO and the odd channels into rings. Every node of the next level then pops its lower child's values from the FIFO in the order they were pushed, with POP set whenever the lower value changes, and reads its upper child from a ring. The compiler keeps the lower value non-decreasing along each node's operations and rejects a plan where it is not. Each upper-child value index has its own ring, 2^k or 3 x 2^k words long, the smallest that holds its largest lag plus one, and the rings are placed in plan order from word 0 of the stream region. The last level writes trial d with DST = trial in ascending order.

The header holds WARMUP, which is the largest path delay plus one, and LEVEL_END of each level. The fit check rejects a plan with more entries than PLAN_DEPTH, rings beyond STREAM_WORDS, a lag beyond the LAG field, or a level FIFO that would overflow. The FIFO check requires N_BEAM times the FIFO pushes of any two consecutive levels to fit the depth 2 x N_BEAM x N_DM, because the engine may start a level for one beam while later beams still run the level before it.

The table below gives the figures of the default plans. The path delay error is the difference, in samples, between a channel's path delay and its exact delay at the trial, over every trial and channel. The engine load counts every entry once per stream step, for four beams and the 1.9375 stream steps per round of the five resolutions, at ENGINE_LANES = 4 operations per cycle.

=====================================  ==========  ==========  ==========
Figure                                 Test size   Test, D=31  Chip size
=====================================  ==========  ==========  ==========
entries                                907         417         13,443
ring words per stream                  5,144       507         320,208
WARMUP                                 128         32          1,024
largest path delay error               0.99        1.04        1.49
mean path delay error                  0.28        0.29        0.35
engine cycles per round                1,757                   26,046
cycles per round at full rate          2,289                   36,621
=====================================  ==========  ==========  ==========

With one target per sample for every node (lower_steps = 1) the plans keep the entry counts of a plain FDMT (786 and 11,253) and reach largest errors of 1.13 and 1.76 samples. The float64 reference of the sensitivity target rounds the exact delays to the nearest sample, which gives at most 0.5.

Matched-filter tables
---------------------

SEED and FACTOR assume that a requantized sample is q = a - mean(a) + m + e over the n channels of its spectrum, with a, m and e independent. e is the rounding of q, of variance 1/12. m is the rounding of the Q7.4 zero-DM mean, which every channel of the spectrum shares, of variance (G/16)^2/12 for the gain G, that is Var(q)/3072 on unit z. Var(q) is the given noise variance (2.25 by default, the reset gain of 1.5 on unit z). Channels of one spectrum are then correlated with covariance Var(m) - Var(a)/n, and spectra are independent. For each trial the variance of a box of width w follows from the number of channel-samples that meet at each time offset. SEED[d] is the trial variance in Q24.8 and FACTOR[d][w] is round(4096 sqrt(Var(trial) / Var(box))), which equals 1/sqrt(w c) in Q4.12. Trial 0 keeps only the two roundings, n/12 + n^2 Var(m), which is 8.33 at the test size and matches the variance measured on the model's trials within 3%.

The tables leave out the error of the normalizer's running mean. It is independent between channels and changes over about 2^SHIFT spectra, so in a trial sum the zero-DM subtraction almost cancels it. For NORM_CTRL.SHIFT = 8 it adds less than 1% to the variance of a width-32 box.

Engine model
============

The engine model keeps one ring memory of N_RES x STREAM_WORDS words per beam, one level FIFO, a step counter per stream and the warm-up and gap counters of every stream. Ring words that were never written hold random values, so a warm trial that depends on one differs between two seeds, which the model tests check. A well-formed plan runs level by level with NumPy across the beams of a job. Any other plan runs entry by entry, including the suppressed accesses and empty-FIFO pops of the error rules. T is the number of jobs of the stream since reset. A trial is warm from WARMUP steps after the stream's last blank.

The direct dedispersion sums each channel at its path delay. The model tests check that the engine equals it on every warm step for the full and short plans, that the entry-by-entry and NumPy runs agree, and that warm trials do not depend on the initial memory.

Front end and detection
=======================

Every stage follows the Processing section of the specification in integer arithmetic. The ingest learns idle input from its caller as the number of idle cycles since the last packet, and closes the rounds that are due by then. The RFI stage holds each spectral-kurtosis block and releases it with its masks when the block ends or a configuration marker arrives. The matched filter computes S/N with the statistics from before the step's update. The clusterer evaluates trigger hold and closing at every job end marker except that of a configuration marker, over the clusters of every beam in the order they were opened. A merged cluster keeps the opening order of its oldest part.

The matched filter forwards each trial's amplitude with its S/N. The peak finder takes each point's run ends and centre trial from the same stream step, over the S/N of the trials or, for a point at or above AMP_GATE, over their amplitudes, and a run cut by trial 0 or N_DM - 1 keeps the point's own trial as its centre. The reported trial of a cluster is the centre of its ridge around the estimate point's own trial. The clusterer marks a cluster triggered at the end marker that raises its trigger, so a point of a later job sees it. Each cluster carries a follower flag, set when a point that is late for a triggered cluster opens or joins it and kept through merges. When a point below AMP_GATE becomes the estimate, it takes the own runs of the joined clusters' estimates beside it, as those clusters held them before the point arrived, and an estimate at or above AMP_GATE keeps its own run. Both ends of the delay window widen by the shorter of the point's box and the cluster's widest box, in base rounds, and the upper end also by the rounds since the cluster's last member. The trigger takes its trial from the ridge ends as they stand at its end marker, and the record from those at closing. The model tests check each case of these rules against values worked out from the specification (``test_estimate.py``, ``test_cluster_link.py``, ``test_cluster_ridge.py``, ``test_amplitude.py``), and ``test_estimate_review.py``, ``test_rule_review.py`` and ``test_amplitude_review.py`` keep the cases of the reviews, with an expected-failure mark on each that the rules do not yet meet.

Scenario runs on the model
--------------------------

Because the block's triggers and records equal the model's, the detection figures of a top-level scenario can be measured on the model alone. ``dv/tests/top/model_scenarios.py`` feeds every pulse scenario's packets, drops, sequence numbers and commits to the model with the bench's model seed, and prints for each judged pulse the reported point, its DM and time errors, its ratio to the float64 optimum, the first matching trigger and the scenario's verdict. The pulses of a scenario of ``test_top_rules.py`` are also judged by that test's own functions, which count the triggers and records near each pulse and apply the accuracy target and the scenario's own rule. It takes about two minutes for the short scenarios with two processes and two minutes for the two sensitivity grids. The script and the tests take each scenario's stimulus from the same recipes (``dv/tests/top/ovf_top_scenarios.py`` and the table of pulse scenarios in ``test_top_rules.py``).

Sensitivity model
=================

A pulse is a top-hat of the given width in base samples, ending at a given fractional time at the centre of channel 0 and arriving earlier at higher channels by the inverse-square law. Its sampled signal is the overlap of the pulse with each sample, and its amplitude is set so that a matched filter with the exact template of every channel, after zero-DM subtraction, gives the requested S/N. That template S/N is kept for information only.

The reference of the sensitivity target is ``search.pulse_optimum``, which runs the float64 search of the interface specification (section Sensitivity reference) on the same raw input. It normalizes with the generator's mean and sigma, removes each spectrum's channel mean, averages 2^r spectra for each enabled resolution, shifts every channel by its exact delay at each trial of the plan rounded to the nearest sample, forms the ten boxes and divides each by its exact sigma. A box that takes count_k channel-samples from spectrum k has the variance sum_k (count_k - count_k^2 / n) in units of the channel variance, because zero-DM subtraction leaves the channels of a spectrum with the covariance -1/n. The optimum is the largest S/N over box ends from 48 base samples before the pulse's last round to 48 plus its width after, with the resolution, trial, width and end at which it occurs.

The expected number of false events also comes from ``search.py``. It normalizes the raw samples of each channel, removes each spectrum's mean, sums 2^r spectra for resolution r, dedisperses along the plan's path delays and divides every box by the standard deviation of its own series over the run. Local maxima over DM at or above a threshold are clustered with the block's rules. The threshold at which this search finds a given number of clusters is found by bisection.

Known limits of the design
--------------------------

The table below gives the effects that the model runs show and that the tests measure.

=================================================  ===============================================================================
Effect                                             Size in the model
=================================================  ===============================================================================
FDMT path delays                                   a noise-free pulse of width 1 or 2 keeps 0.97 of the S/N that nearest-sample
                                                   delays give on average over 60 random pulses, and 0.88 at worst
ridge in DM and time                               a box wider than the pulse gives S/N within a few percent along a diagonal of
                                                   trials and rounds at one resolution, so the clusterer's estimate point reports
                                                   the coarsest resolution within the margin
=================================================  ===============================================================================


Choices where the specification is open
=======================================

The table below lists the rules that the model chose where the specification leaves a choice.

=========================================================  ===============================================================
Case                                                       Model rule
=========================================================  ===============================================================
spectrum-clip sigma, D in Q.16 against sigma in Q.8        sigma_S = (V_S x y) >> (7 + k), so that both are in Q.16
S/N and the statistics update in one step                   S/N uses the statistics from before the update
packet of wrong length or beam                             no effect on round assembly
packet of wrong length or beam after an idle close         ends the idle stretch, and the next good packet is still the
                                                           first after the idle close
S < R for the first packet after an idle close             R - S modulo 2^48 between 1 and 2^47 - 1
plan swap                                                  blanks the engine streams only, the normalizer keeps its statistics
since_gap after reset                                      saturated
configuration marker job                                   round index of the next round (the decimator's round count), resolution 0, does not advance the clusterer's newest round
order of records closed at one end marker                  the order in which the clusters were opened, across every beam
opening order of a merged cluster                          that of its oldest part
resolution of an empty job                                 0 (not compared at the observation point)
=========================================================  ===============================================================
