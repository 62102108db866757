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
search.py      ideal search of the same data, expected false events            float64
=============  ==============================================================  ==========

Plan compiler
=============

Recursion
---------

Channel c is represented by its centre frequency, channel 0 lowest, and the default band is 0.75 to 1.5 GHz. A node of the FDMT tree covers channels c0 to c1, and its value index d is the delay in samples between the centres of c0 and c1, with time referred to c0. A node with lower child c0 to cm and upper child cm + 1 to c1 computes

  X[d](t) = L[a](t) + U[b](t - lag)

where x = d K(0, N-1) / K(c0, c1) is the full-band delay that d stands for, K(i, j) = f_i^-2 - f_j^-2, and

  a = round(x K(c0, cm) / K(0, N-1)),  lag = round(x K(c0, cm+1) / K(0, N-1)),  b = d - lag.

Rounding is half up. The lag reaches the first channel of the upper child, one channel beyond the lower child's own span, so the lag and the lower index differ, and the delays along a path telescope to exactly round(x) at the top channel. The root is evaluated with x = d D / (N_DM - 1), where D is the plan's largest delay (N_DM - 1 by default, smaller for a short-DM plan). Indices are computed from the root down, so every node produces only the values its parent reads.

Layout
------

Level 0 moves the even channels into the level FIFO and the odd channels into rings. Every node of the next level then pops its lower child's values from the FIFO in ascending index order, with POP set whenever the lower index changes, and reads its upper child from a ring. Each upper-child value index has its own ring, 2^k or 3 x 2^k words long, the smallest that holds its largest lag plus one, and the rings are placed in plan order from word 0 of the stream region. The last level writes trial d with DST = trial in ascending order.

The header holds WARMUP, which is the largest path delay plus one, and LEVEL_END of each level. The fit check rejects a plan with more entries than PLAN_DEPTH, rings beyond STREAM_WORDS, a lag beyond the LAG field, or a level FIFO that would overflow. The FIFO check requires N_BEAM times the FIFO pushes of any two consecutive levels to fit the depth 2 x N_BEAM x N_DM, because the engine may start a level for one beam while later beams still run the level before it.

The table below gives the figures of the default plans.

==============================  =========  ==========  ==========
Figure                          Test size  Test, D=31  Chip size
==============================  =========  ==========  ==========
entries                         786        378         11,276
ring words per stream           5,070      466         319,197
WARMUP                          128        32          1,024
largest path delay error        1.35       1.35        2.13
==============================  =========  ==========  ==========

The path delay error is the largest difference, in samples, between a channel's delay along its path and the inverse-square law at the trial's delay.

Matched-filter tables
---------------------

SEED and FACTOR assume that a requantized sample is q = a - mean(a) + e over the n channels of its spectrum, with a and e independent, e the rounding noise of variance 1/12 and Var(q) the given noise variance (2.25 by default, the reset gain of 1.5 on unit z). Channels of one spectrum are then correlated with covariance -Var(a)/n, and spectra are independent. For each trial the variance of a box of width w follows from the number of channel-samples that meet at each time offset. SEED[d] is the trial variance in Q24.8 and FACTOR[d][w] is round(4096 sqrt(Var(trial) / Var(box))), which equals 1/sqrt(w c) in Q4.12. Trial 0 keeps only the rounding noise, n/12.

The model does not include the slow drift of the normalizer's running mean. That drift adds noise that is correlated over about 2^SHIFT spectra, and it is largest while the normalizer seeds, so wide boxes at low delay see more noise than FACTOR assumes until the normalizer has settled.

Engine model
============

The engine model keeps one ring memory of N_RES x STREAM_WORDS words per beam, one level FIFO, a step counter per stream and the warm-up and gap counters of every stream. Ring words that were never written hold random values, so a warm trial that depends on one differs between two seeds, which the model tests check. A well-formed plan runs level by level with NumPy across the beams of a job. Any other plan runs entry by entry, including the suppressed accesses and empty-FIFO pops of the error rules. T is the number of jobs of the stream since reset. A trial is warm from WARMUP steps after the stream's last blank.

The direct dedispersion sums each channel at its path delay. The model tests check that the engine equals it on every warm step for the full and short plans, that the entry-by-entry and NumPy runs agree, and that warm trials do not depend on the initial memory.

Front end and detection
=======================

Every stage follows the Processing section of the specification in integer arithmetic. The RFI stage holds each spectral-kurtosis block and releases it with its masks when the block ends or a configuration marker arrives. The matched filter computes S/N with the statistics from before the step's update. The clusterer evaluates trigger hold and closing at every job end marker except that of a configuration marker, over the clusters of every beam in the order they were opened. A merged cluster keeps the opening order of its oldest part.

Sensitivity model
=================

A pulse is a top-hat of the given width in base samples, ending at a given fractional time at the centre of channel 0 and arriving earlier at higher channels by the inverse-square law. Its sampled signal is the overlap of the pulse with each sample. The float64 optimum S/N is the matched-filter S/N of that sampled signal in unit white noise after zero-DM subtraction, that is the norm of the signal with each spectrum's channel mean removed. The reported S/N is compared with this optimum.

The expected number of false events comes from ``search.py``. It normalizes the raw samples of each channel, removes each spectrum's mean, sums 2^r spectra for resolution r, dedisperses along the plan's path delays and divides every box by the standard deviation of its own series over the run. Local maxima over DM at or above a threshold are clustered with the block's rules. The threshold at which this search finds a given number of clusters is found by bisection.

Known limits of the design
--------------------------

The runs of the model show three effects that the specification's arithmetic produces and that the tests measure. The table below gives them.

=================================================  ===============================================================================
Effect                                             Size in the model
=================================================  ===============================================================================
matched-filter mean update uses a floor shift      mu settles 0.5 trial units low at MF_CTRL.SHIFT = 8, so a width-w box gains
                                                   0.5 w / sigma_box (about +0.9 S/N at trial 0, +0.23 at trial 60, width 32)
a bright pulse leaves the box history              the trial variance near its DM rises by about min(S^2, 16 w) / 2^SHIFT of itself
                                                   (+140% for width 32 at S/N 20) and decays over 2^SHIFT steps
trial 0 seed                                       the seed assumes rounding noise only, the measured trial-0 variance is 1.6 times
                                                   the seed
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
plan swap                                                  blanks the engine streams only, the normalizer keeps its statistics
since_gap after reset                                      saturated
configuration marker job                                   round index of the next round (the decimator's round count), resolution 0, does not advance the clusterer's newest round
order of records closed at one end marker                  the order in which the clusters were opened, across every beam
opening order of a merged cluster                          that of its oldest part
resolution of an empty job                                 0 (not compared at the observation point)
=========================================================  ===============================================================
