=====================================
Ovalle-FRB design review
=====================================

.. sectnum::

The plan was reviewed against the requirements before design work, by reviewers who had no part in it and who worked concrete cases through it. A second reading of the plan added six cases, and the revised plan was reviewed again in the same way. Every finding below was shown with a failing case, and the plan was changed as stated. The last column names the test or run that covers the case, as module.test. A case marked failing is listed among the known issues of the README.

Findings of the first review
============================

The table below lists the findings of the first review.

=====  ============================================================  ========  ============================================================  ====================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ====================================================
DR-1   The upstream restarts its sequence at 0 after an hour, every  high      Only a step of up to REORDER_WINDOW behind is late, and a     test_ingest.test_sequence_restart;
       packet is then "backward" and dropped, and all beams stay               larger backward step resynchronizes and blanks                test_top.test_gaps_and_restart
       dark
DR-2   One lost packet made the following packets of other beams     high      Rounds are assembled by sequence number, a packet ahead       test_ingest.test_lost_packet_and_silent_beam;
       "out of order" and dropped, and one silent beam blinded all             closes and fills the open round, and a beam absent for        test_top.test_gaps_and_restart
       four                                                                    GAP_FILL_MAX rounds is marked lost
DR-3   A 20% level step gives z = 12 against a 6-sigma clip, the     high      Update with the sample limited to mean +/- T sigma, and seed  test_norm.stats_level_step;
       statistics freeze and the channel outputs zeros for good                per beam with clipping off after reset, enable and            test_norm.stats_reset_mid_traffic (random RAM start)
                                                                               resynchronization
DR-4   After a wake from sleep the first steps sum unknown ring      high      No statistics update before the warm-up has passed, seed      test_mf.mf_sleep_wake;
       words, the running variance takes them in and X reaches the             from the plan, and blanking keeps unknown data away from      test_top.test_beam_sleep_and_wake; make gls
       trigger                                                                 control outputs
DR-5   A width-32 pulse at S/N 30 reports 45% of its S/N because     high      Statistics are updated from the value leaving the 31-deep     test_mf.mf_bright_pulse;
       the noise estimate absorbs the pulse before its box closes              history, limited to mean +/- T sigma                          test_top_detect.test_sensitivity_grid (make
                                                                                                                                             test-long)
DR-6   Zero-DM subtraction anti-correlates low-DM trials, so box     high      Per-trial variance seed and per-trial, per-width noise        test_plan (model);
       noise is not sigma sqrt(w) and low-DM S/N falls to about 60%            factor from the plan compiler                                 test_top_detect.test_sensitivity_grid and
                                                                                                                                             test_false_alarm_rate (make test-long)
DR-7   One index for issue and publication lets queued bursts        high      Separate issue pointer for the full test, in-order            test_dma.ring_nearly_full; test_dma.error_mid_stream
       overwrite unread slots, and an error followed by OKAY                   publication, and a frozen published index at the first error
       advanced past a stale slot
DR-8   A commit with every beam disabled produced no job, stayed     high      Configuration markers flow on every commit, with or without   test_ingest.test_commit_markers;
       pending, and blocked the commit that would re-enable the                input traffic or enabled beams                                test_top.test_commit_rules
       beams
DR-9   The commit released the shadows before the back end loaded    medium    Shadows are copied into pending copies at once, and the       test_regs.test_commit; test_top.test_commit_rules
       them, so a shadow write leaked an uncommitted threshold into            commit completes only when the marker has passed the
       the new epoch                                                           clusterer
DR-10  The required tests cannot run in ten minutes with a x16       high      Seeded statistics, short-DM plans, many pulses per run and    make test time in the README; every scenario but the
       stream blanked for 5.9 million cycles and Python on every               no Python on idle edges                                       grid and false events runs in make test
       edge
DR-11  The state memory needs about 92.7 Mbit of history per         medium    Kept, because it follows from the requirements, and ring      test_plan (ring words); make synth memory report
       instance                                                                rounding is cut from 43% to 20% with 2^j and 3 x 2^j rings
DR-12  A one-point-per-cycle clusterer loop of 3.5 to 4.4 ns cannot  medium    One point every four cycles through a point FIFO, with only   test_cluster.cluster_burst; unit synthesis timing in
       meet 1,667 ps                                                           local maxima in DM forwarded                                  the README
DR-13  The engine needs about 3.1 of its 4 lanes at full rate, so    medium    Beams interleaved, merges packed across lanes, ENGINE_LANES   test_engine.throughput_full_rate;
       overheads above 20% back up the input                                   kept a parameter                                              test_top.test_pulses_full_rate
=====  ============================================================  ========  ============================================================  ====================================================

Findings of the second reading
==============================

The table below lists the cases of the second reading of the plan. Each held for the plan as it then stood.

=====  ============================================================  ========  ============================================================  ====================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ====================================================
SR-1   A bright wide pulse triggers on an early side lobe 320        high      Trigger from the cluster's peak once it has stood unbeaten    test_cluster.cluster_trigger_hold
       trials low and 288 samples early, and the true peak cannot              for TRIG_HOLD rounds, or at close, once per cluster
       trigger
SR-2   Blanking ends after the longest single lag while high-DM      high      WARMUP from the plan compiler is the largest sum of lags      test_fdmt (model, warm trials independent of RAM);
       trials still hold sums built from unwritten ring words                  along any path through the plan plus one                      test_engine.plan_change_queued
SR-3   After a commit the host rewrites the old plan bank while      high      Both plan copies are locked from a plan-swap commit until it  test_regs.test_windows; test_top.test_commit_rules
       old-epoch jobs still run from it, mixing two plans                      completes, and writes meanwhile fail with PSLVERR
SR-4   A channel constant during seeding gets variance zero, the     medium    Variance floors (NORM_VAR_MIN, RFI_SPEC.VMIN, MF_VAR_MIN)     test_norm.stats_constant_then_live
       limited update never moves, and the channel is lost until               apply in seeding and in every update
       re-enabled
SR-5   A commit that changes only a threshold also swaps in the      high      PLAN_SWAP bit in COMMIT, so banks swap and streams blank      test_regs.test_commit;
       other DM plan                                                           only when it is set                                           test_engine.plan_change_queued
SR-6   After an error is cleared, an old OKAY response for slot 11   high      After the clear, issuing waits until every burst outstanding  test_dma.clear_with_outstanding;
       publishes the new record of slot 10 before it is written                at the clear has returned its discarded response, then        test_dma.clear_with_new_error
                                                                               reloads from the published index
=====  ============================================================  ========  ============================================================  ====================================================

Findings of the review of the revised plan
==========================================

The plan was revised after the first two readings (configuration markers, the round time queue, job tags, the trigger hold, the swap bits, the warm-up rule, the variance floors, the DMA drain and the rounding rule) and reviewed again. The table below lists the faults shown and the outcomes that the plan had left open.

=====  ============================================================  ========  ============================================================  ====================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ====================================================
RV-1   After reset, a commit that enables beams without a plan swap  high      A plan copy runs only once its header has been written since  test_top.test_beams_without_plan
       runs plan and mask copies that were never written                       reset, and mask words not written read as zero
RV-2   A forward step of 30 rounds fills 30 rounds at once and       medium    GAP_FILL_MAX lowered to 12, so the catch-up stays inside the  test_ingest.test_forward_jump (fill limit); latency
       delays later triggers past the 64-round bound                           spare latency budget                                          after a fill not yet measured
RV-3   A lag-0 read of a word written at the end of the previous     medium    The read waits for the write through the engine's level       test_engine.beams_disabled_and_empty_jobs (one
       level could return the previous step's value                            scoreboard, and a plan never writes one word twice in a step  beam); test_engine.bit_exact_full_dm
RV-4   A slot filled by a disabled beam's packet is emitted with     medium    Such a slot holds no data and is emitted as a gap             test_ingest.test_commit_markers
       stale data when the beam is enabled by a commit while its
       round is open
RV-5   Malformed plans (DST 3, missing trials, long rings, FIFO      medium    Each case is defined as discarded, zero, error or dropped     test_engine.out_of_region_plan (other cases not yet
       overflow) had no stated outcome                                         with ERR_STATUS.PLAN, and never a hang                        written)
RV-6   32 clusters closing at one marker overflow a 16-record FIFO   medium    RECORD_FIFO_DEPTH raised to 32                                test_dma.fifo_overflow
RV-7   Merging a triggered cluster with an untriggered one could     medium    The merged cluster has triggered if either had, and keeps     test_cluster.cluster_random (compared with the
       trigger twice                                                           the higher peak and the earlier opening                       model)
RV-8   A wrong-length packet with a far sequence number could        medium    Round actions take effect only at the end of a packet of the  test_ingest.test_late_duplicate_wrong_length
       resynchronize                                                           right length
RV-9   Records in the FIFO when an error sets, and OKAY responses    medium    Records reaching the head while ERR or a drain is set are     test_dma.error_mid_stream;
       of later bursts, had no stated outcome                                  dropped, and late responses publish and count nothing         test_dma.clear_with_outstanding
RV-10  Several events of one counter in one cycle are counted once   low       Counters count cycles with the event, and CNT_PLAN_ERR        test_regs.test_counters;
                                                                               counts every access                                           test_engine.out_of_region_plan
RV-11  A ring length code above 2^10 addresses differently from the  low       Such codes are plan errors                                    test_engine.long_ring_code
       model
RV-12  A hold evaluated when a point arrives ahead of the newest     low       The hold is evaluated at job end markers                      test_cluster.cluster_trigger_hold
       round wraps and triggers at once
RV-13  The open round after a complete close, and the epoch of       low       Round R + 1 opens empty, and rounds closed before a commit    test_ingest.test_commit_markers
       closed rounds at a commit, were not stated                              keep the old epoch
RV-14  The trial variance can wrap at 2^32 under saturated           low       The update saturates at 2^32 - 1                              test_mf.mf_var_saturation
       broadband input
RV-15  A beam disabled within a decimation period is missing from    low       Stated as an exception to the once-per-resolution invariant   test_top job monitor
       that period's coarse sample
RV-16  Cluster round indices wrap at 2^24 and early close had no     low       Signed differences, a cluster must close within 2^23 rounds,  test_cluster.cluster_round_wrap;
       tie-break                                                               and early close takes the cluster opened first                test_cluster.cluster_early_close
RV-17  Ring-full equality, DMA register writes in flight, COMMIT     low       Full when the difference is 2^LOG2 or more, and the other     test_regs.test_access_types;
       with GO clear, window holes and a write in the completing               outcomes are stated in the interface specification            test_dma.ring_nearly_full
       cycle were open
RV-18  A bad packet of a disabled beam had two possible counters     low       It counts only in CNT_BAD_PACKET                              test_ingest.test_late_duplicate_wrong_length
=====  ============================================================  ========  ============================================================  ====================================================

Findings on later changes
=========================

Eight changes were made after the reviews above: the matched-filter hold-off, the estimate rule of the clusterer, the out-of-reset flags of the ready outputs, the centre trial of the peak finder, its maximum over time, the delay reach of the clusterer's linking test, the ridge ends that a new estimate takes and the delay reach of wide boxes. Each was then worked through with concrete cases against the interface specification as it now stands. The table below gives the case that led to each change and the cases found against the changed rules. A case marked open has no fix yet.

=====  ============================================================  ========  ============================================================  ====================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ====================================================
LC-1   A bright pulse raises V and moves mu near its DM as it        medium    Each trial keeps a 6-bit hold-off count, loaded with BOX_MAX  test_mf.mf_repeat_pulse; test_mf.mf_exact (against
       leaves the 31-deep history, so a second burst at the same DM            at every step whose best S/N reaches THRESH.CAND, and mu and  the model); test_top.test_repeat_pulse (failing)
       within about 2^MF_CTRL.SHIFT steps reports less S/N than the            V change only at a step that does not cross and finds the
       first                                                                   count at zero
LC-2   A box wider than the pulse gives nearly equal S/N along a     medium    The trigger and the record report the coarsest member within  test_cluster.cluster_estimate;
       ridge of trials and rounds at a fine resolution, so noise               a quarter of the peak S/N (EST_SHIFT = 2), chosen by the      test_cluster.cluster_random (against the model);
       picks the reported point and DM or time is off by more than             ordered rule of the interface specification, and carry the    test_top.test_pulses_full_rate (records against the
       one trial or sample                                                     peak's S/N                                                    model, accuracy failing on two of 16 pulses)
LC-3   The estimate keeps one candidate, so a coarser member that    low       Open, and still open under the centre trial (ER-7)            test_cluster.cluster_estimate_open_cases (the
       was passed over is lost. Members at x1 with S/N 12.0, x2                                                                              specified outcome)
       with 11.0 and x4 with 10.0 leave the x4 point as the
       estimate. An x1 point at 14.0 then lifts the floor to 10.5,
       the x4 estimate drops out, and the event is reported at x1
       although the x2 member still qualifies
LC-4   A cluster that links two events reports the position of one   low       Open, and still open under the centre trial (ER-6). The       test_cluster.cluster_estimate_open_cases (the
       with the S/N of the other. An x1 point at delay 40, round               interface specification states the source of every field of   specified outcome)
       300 and S/N 20.0 and an x2 point of another burst at delay              the trigger and the record
       44, round 311 and S/N 16.0 form one cluster with LINK_T = 16
       and LINK_DELAY = 8, and its trigger and record give the
       second burst's position with S/N 20.0
LC-5   Seven units held their ready outputs low with the             high      Each of them gates its ready outputs with its own             test_ingest.test_reset_mid_packet;
       synchronized reset itself, so the reset net (7,647 loads)               out-of-reset flag, a flop cleared by the reset and set by     test_rfi.test_reset_mid_block (refused in the first
       fed data paths, and the whole-chip make synth timed it into             the first clock edge after it, so the reset net reaches       cycle, taken in the second); test_top.test_reset_release;
       u_decimator.u_job_fifo.fifo_full at a worst slack of -43,258            reset pins only. The gated inputs then accept from the        test_top.test_reset_in_traffic; make synth of ten
       ps before placement                                                     second cycle after the internal reset ends                    units finds no path from rst_n to a data pin, and none
                                                                                                                                             of the whole chip's 3,000 worst paths starts at the reset
LC-6   At x1 only, a width-2 pulse at 20 samples of delay (trial     medium    Each point carries the centre of its run of adjacent trials   test_peak.peak_runs; test_peak.peak_random (against
       81.9 of a 31-sample plan) is reported at trial 87 or 77,                at or above its S/N less a thirty-second (RUN_SHIFT = 5), at  the model); test_cluster.cluster_centre_trial;
       because its S/N is flat within noise over several adjacent              most RUN_REACH = 8 trials on each side, and the trigger and   test_top.test_dma_ring_and_errors
       trials and the local maximum falls near either end                      the record report the estimate point's centre trial
       (test_dma_ring_and_errors, 1.2 samples of delay off)
LC-7   A bright wide pulse keeps crossing THRESH.CAND at some local  medium    A point must also reach its trial's S/N at the stream's       test_peak.peak_time_maximum; test_peak.peak_random
       maximum over DM at every step while its widest coarse box               previous step, kept in two RAMs of the peak finder (even and  (against the model);
       still holds it, up to BOX_MAX samples of that resolution, so            odd trials). The requirements ask for maxima over time as     test_top_detect.test_sensitivity_grid (both pulse
       its cluster stays open and swallows the next pulses of the              well as DM and width                                          orders)
       beam (delay 90, width 32, S/N 40 in the grid: one record 240
       rounds long)
LC-8   At x1 with the reset LINK_T, LINK_DELAY and TRIG_HOLD, an     high      Fixed. The delay window of the linking test reaches           test_cluster_link, delay reach cases (model);
       isolated pulse at trial 59 (width 7, S/N 19.4) gives a                  LINK_DELAY + max(0, R - L) above the cluster's delay span, L  test_cluster.cluster_delay_reach
       triggered record with delays 37 to 60, and five rounds later            being its last round, because a pulse reaches a larger delay
       a second triggered record with delays 69 to 85 and a trigger            at most one round per sample of delay later
       of its own, which freezes the voltage buffer again. The
       wider boxes of the pulse at larger trials end a few rounds
       after its peak and more than LINK_DELAY above the cluster's
       delays
LC-9   A bright 32-sample x1 pulse at trial 116 that ends at round   high      Fixed. Ridge rule 2 takes the own run ends of each joined     test_cluster_ridge, own-run cases and
       420 (S/N 55) is reported at trial 98. Its peak climbed from             estimate beside the new one, not its ridge ends, and each     test_bright_wide_pulse_through_the_model (model);
       side lobes at low trials about 30 rounds earlier by less                cluster keeps its estimate's run ends. ER-2's diagonal ridge  test_cluster.cluster_rising_ridge
       than 1/32 a round, so every new estimate lay beside the one             is not affected
       before and took over its RLO, and the RLO of 73 from the
       side lobes reached the final ridge 73 to 124
LC-10  A 96-sample pulse along x4 trial 75 of a plan with one trial  high      Fixed. Each cluster keeps its widest box W_C in base rounds,  test_cluster_link, wide-box reach cases (model);
       per sample of delay, at x4 alone, ends at round 800. In                 and both ends of the delay window widen by K = min(b, W_C),   test_cluster.cluster_widest_box;
       round 707 its local maxima lie at x4 trials 50, 59 and 66               the smaller of W_C and the point's own box. The maxima of     test_top_rules.test_one_record_per_pulse (narrow x1
       (delays 200, 236 and 264, boxes of 24, 12 and 6 samples).               one wide pulse all carry wide boxes and link, while a narrow  pulses); test_top_rules.test_wide_pulses_x4 and
       The delay window of LINK_DELAY, two x4 trials, keeps them               x1 point keeps a reach of at most LINK_DELAY plus its own     test_wide_pulses_x1_to_x8 (one record per event)
       apart, so they open three clusters, two of which trigger,               box of a few samples
       and the pulse gives three records
LC-11  LC-10 joins the ridge of a faint wide pulse. A 96-sample      medium    Open. The peak of a flat diagonal ridge is a choice of        test_top.test_decimation_boundary (accuracy,
       pulse at 12 samples of delay on the short plan (four trials             noise, as in ER-2                                             failing)
       per sample) ends at round 550 with S/N 7.9, below
       THRESH.TRIG. Its x4 maxima at trials 15, 18 and 26 in rounds
       551, 555 and 559 form one cluster, and noise makes trial 18
       the peak. The record reports it, 1.4 x4 samples of delay
       from the pulse
LC-12  LC-10 lets a cluster take the coarse boxes that still hold    medium    Open                                                          test_top_detect.test_sensitivity_grid_shuffled
       its pulse long after it ends. In the shuffled sensitivity                                                                             (accuracy, failing, make test-long)
       grid an x1 pulse at delay 30, width 8 and S/N 18.8 ends at
       round 1993 in beam 2. Its cluster takes x4 boxes of 32
       samples, so its W_C is 128, and x8 boxes of 24 samples
       (b = 192) reach LINK_DELAY + min(b, W_C) = 136 base units
       past its span. It joins such x8 boxes that end up to 54
       rounds after the pulse. The estimate rule prefers the
       coarsest member within the floor, so the record reports x8
       trial 11 at round 2047, 6 samples late
LC-13  Bright 32-sample x1 pulses at trials 96 to 127 (S/N 54 to     high      Fixed. The scatter between points is that of each trial's     test_amplitude (model);
       64, NORM_CTRL.SHIFT 8) are reported 2 to 5 trials off. The              own noise estimate, about 3% at MF_CTRL.SHIFT 8, which        test_top_rules.test_bright_wide_pulses,
       peak's round along the diagonal ridge is a choice of noise,             exceeds the ridge's fall of about 1.5% a round. Points at     test_bright_wide_pulses_x1_to_x8 and
       and ridge rule 3 follows the ridge to larger trials in later            or above AMP_GATE take their runs over the amplitude, and     test_wide_pulse_position (position and accuracy)
       rounds. On the model 123 of 192 such pulses (48 seeds) are              two such estimates rank by amplitude and keep their own run.
       in place                                                                On the model 156 of 160 such pulses (40 seeds) are in place
LC-14  LC-10 with K = max(b, W_C) let a wide cluster take the        high      Fixed. The delay window widens by K = min(b, W_C), so a       test_cluster_link, narrow event beside a wide
       narrow events beside it. In test_early_close_in_pulse eight             point and a cluster link across a wide delay gap only when    cluster (model);
       narrow pulses of beam 0 at delays 4 to 58 end while the                 both carry wide boxes                                         test_top_review.test_early_close_in_pulse
       cluster of a pulse at delay 110 is open. Through that
       cluster's widest box they link into it, which gives one
       record covering delays 2 to 126 with 160 members, and the
       eight events lose their own records
=====  ============================================================  ========  ============================================================  ====================================================

Review of the link rule
=======================

The link rule with the widest box was reviewed from the requirements and the interface specification alone, in its first form with K = max(b, W_C), and the table below lists the faults shown.

=====  ============================================================  ========  ============================================================  ====================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ====================================================
LR-1   With K = max(b, W_C), a narrow pulse beside a wide one lost   high      Fixed. K = min(b, W_C) gives the narrow point K = 4 and the   test_link_review, both LR-1 cases (model)
       its trigger and record. An x4 point at trial 75 (D 300, box             window top 316, so both pulses trigger and give records
       of 24 samples, b 96, S/N 15.0) in round 800 opens a cluster,
       and a narrow x4 point at trial 100 (D 400, b 4, S/N 12.0) in
       round 804 reaches the window top 300 + 8 + 96 + 4 = 408, so
       it joins and only trial 75 triggers
LR-2   With K = max(b, W_C), a DM-0 burst found at x16 (trial 0,     medium    Fixed. K = min(b, W_C) = 2 gives the window top 16, so the    test_link_review, LR-2 case (model)
       box of 2 samples, b 32) in round 1008 takes a narrow x1                 pulse keeps its own trigger and record
       pulse at trial 30 in round 1014 (window top 0 + 8 + 32 + 6 =
       46). The one trigger and record report x16 trial 0, which a
       host's DM-0 cut discards
LR-3   With K = max(b, W_C), one x16 box of 32 samples (b 512)       high      Fixed. K = min(b, W_C) keeps a narrow point's reach to        test_link_review, both LR-3 cases (model)
       widened its cluster by 520 base units on both sides, which              LINK_DELAY plus its own box
       covers every x1 to x4 trial of the test size. Narrow x1
       pulses at trials 5 and 120 joined an x16 point at trial 20,
       and the pulse at trial 5 had no trigger and no record
LR-4   Beam 2 of the shuffled sensitivity grid, reduced to 33        high      Fixed for the 33 points by K = min(b, W_C). The whole grid    test_link_review, LR-4 case (model);
       points. The pulse at delay 30 opens a follower of the bright            still reports this pulse late (LC-12)                         test_top_detect.test_sensitivity_grid_shuffled (make
       pulse at delay 90, and that pulse's x4 and x8 tail boxes                                                                              test-long)
       link to the follower through its widened window, so its
       record was 46 rounds late
=====  ============================================================  ========  ============================================================  ====================================================

Review of the DM estimate rule
==============================

The centre trial and the estimate rule were reviewed again from the requirements and the interface specification alone, and the table below lists the faults shown.

=====  ============================================================  ========  ============================================================  ========================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ========================================================
ER-1   At x1, a plateau on trials 40 to 48 (true centre 44) with     high      Fixed. The run floor is S - (S >> 4) with a reach of 12       test_estimate_review.test_noisy_flat_ridge (model)
       S/N 10.4, 10.0, 9.9, 10.0, 9.9, 10.0, 10.2, 9.9 and 10.0                trials, and the cluster reports the middle of the ridge ends
       makes trial 40 the peak. Its run floor of 10.07 ends the run            of the runs beside its estimate (section Clustering of the
       at once, so trial 40 is reported, four trials off, while the            interface specification), which gives 44 here
       point at 43 would have given 44
ER-2   A 20-sample pulse in a 24-sample box at x1 is flat along a    high      Partly fixed. Each cluster merges the run ends of the         test_estimate_review.test_diagonal_ridge (model; failing
       diagonal of trials and rounds, trials 40 + k to 44 + k in               estimate candidates of its resolution within one step and     with the peak in the first or last round);
       round R + k for k = 0 to 4 (true trial 44). The run looks               within 1/32 of the estimate's S/N, and reports their middle,  test_cluster_ridge (model);
       within one step, so the round that noise makes the peak                 which gives 44 with the peak in rounds R + 1 to R + 3. With   test_cluster.cluster_ridge_ends
       gives a centre of 42 to 46, up to two trials and two samples            the peak in the first or last round the ridge still gives 42
       off                                                                     or 46, and on a ridge flat within noise the step remains a
                                                                               choice of noise (test_repeat_pulse)
ER-3   The run ends at trial 0 and at N_DM - 1, so the centre moves  high      Fixed. A run or ridge that reaches trial 0 or N_DM - 1        test_estimate_review.test_pulse_at_top_of_dm_range;
       inward. A pulse at trial 127 of the test size, flat over                reports the own trial of its point or estimate, which is the  test_estimate_review.test_zero_dm_burst_at_x16 (model)
       four trials on each side, is reported at 125. A radar burst             end trial for a plateau cut by the range
       at DM 0 that is flat over x16 trials 0 to 8 is reported at
       trial 4, a delay of 64 samples that passes a host's DM-0 cut
ER-4   On equal S/N (saturation, or equal integer box sums) the      medium    Fixed. With a reach of 12 trials the run takes 94 to 106 and  test_estimate_review.test_equal_plateau (model);
       local-maximum test places the point at the left end, so its             its centre is 100                                             test_peak.peak_runs
       run reaches RUN_REACH trials to the right only. Thirteen
       equal trials on 94 to 106 (centre 100) are reported at 98
ER-5   A second burst at one DM within LINK_T of a cluster that has  high      Fixed. A point whose box starts after a triggered cluster's   test_estimate_review.test_second_burst_at_one_dm and
       triggered joins it and cannot trigger. A burst at x1 trial              peak round P plus max(0, D - D_P) is late and opens or joins  test_cluster_link (model);
       50, round 100 and S/N 9.0 triggers at round 116, and a burst            a follower cluster, which triggers on its own                 test_cluster.cluster_second_burst
       at round 125 and S/N 20.0 raises no trigger, leaves the
       voltage buffer frozen on the first, and gives a record
       flagged TRIGGERED that describes the second
ER-6   LC-4 stays open under the centre trial. An x8 point at trial  high      Open. An estimate candidate is taken only within LINK_T       test_estimate_review.test_two_events_in_one_cluster
       15 (delay 120), round 100 and S/N 9.0 and an x1 point of                rounds and LINK_DELAY of the peak point itself, and the       (model, failing)
       another event at trial 123, round 110 and S/N 11.0 form one             record carries the estimate's own S/N
       cluster at the reset LINK_T and LINK_DELAY. The x8 point
       stays the estimate, so the trigger and the record give S/N
       11.0 with RES 3, TRIAL 15 and round 100
ER-7   LC-3 stays open under the centre trial. Members at x1 with    high      Open. Each cluster keeps its best member per resolution and   test_estimate_review.test_passed_over_coarse_member
       S/N 10.0, x8 with 8.0 and x16 with 7.6 make the x16 point               reports the highest resolution whose best S/N is at or above  (model, failing)
       the estimate. An x1 point at 10.4 then lifts the floor to               the floor
       7.80, the x16 estimate drops out, and the x8 member that
       still qualifies is lost. The x1 point is reported, whose run
       on a ridge is picked by noise (trial 76 for a pulse at delay
       80)
ER-8   The record was not self-consistent in its wording. A single   low       The record format states that TRIAL may differ from the own   test_estimate.test_trigger_and_record_report_the_centre
       x1 point at trial 100 with the run 100 to 108 reports TRIAL             trial d by up to RUN_REACH/2, and that WIDTH and the delays   (model, delays of the own trial)
       104 with DELAY_MIN = DELAY_MAX = 100, and the record format             are those of trial d
       did not say which trial the delays and WIDTH belong to
ER-9   When every resolution completes in one round, once in 16      low       The latency budget gives the matched filter, peak finder and  None. A worst-case point rate at the chip size is a
       rounds, the clusterer can receive 4 x 5 x N_DM/2 = 10,240               clusterer two rounds, so the total is 54 rounds, still        budget figure that no model test drives
       points at four cycles each. That is 40,960 cycles against               within 64
       36,621 per round at the chip size, or 1.12 rounds, where the
       latency budget gave one round
=====  ============================================================  ========  ============================================================  ========================================================

Review of the run floor, ridge ends and joining rules
=====================================================

The sixteenth run floor, the range-end rule, the ridge ends and the joining rules for triggered clusters were reviewed from the requirements and the interface specification alone, and the table below lists the faults and ambiguities shown.

=====  ============================================================  ========  ============================================================  ========================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ========================================================
R-1    At x1 and the test size, S/N 2800, 2900, 2950, 3000, 3050,    medium    Fixed. A run or ridge that reaches trial 0 or N_DM - 1        test_estimate.test_run_to_the_last_trial_keeps_the_point
       3072, 3050, 3000 and 2950 (Q8.8) on trials 119 to 127 make              reports the own trial of its point or estimate (124 here)     and
       trial 124 the point with the run 120 to 127. The run touches                                                                          test_cluster_ridge.test_ridge_to_the_last_trial_keeps_the_estimate_trial
       trial 127, so the range-end rule reported 127 for a peak                                                                              (model); test_cluster.cluster_ridge_ends
       centred on 124
R-2    Two maxima in one step merge their runs. S/N 4992, 4950,      medium    Open. A run of the estimate's own round is to be merged only  test_rule_review.test_two_maxima_in_one_step (model,
       4900, 4000, 4900, 5120, 4900 and 4000 on trials 40 to 47                when it overlaps or touches RLO to RHI. Applied to every      failing);
       give the points 40 (run 40 to 42) and 45 (run 44 to 46).                round on the model, the same test costs                       test_rule_review.test_zero_dm_burst_beside_a_pulse
       Point 40 lies within 1/32 of the estimate 45, so the ridge              test_gaps_and_restart its pass                                (model)
       is 40 to 46 and trial 43 is reported, which is neither
       maximum
R-3    A weak second burst at the DM of a bright one gets no         medium    Open. The matched filter forwards one best width per trial,   test_rule_review.test_weak_burst_after_a_bright_one
       trigger of its own when the best box of its trial still                 so the clusterer cannot separate the bursts. A fix forwards   (model, failing)
       holds the first burst. One sample of 100 sigma at round 1000            the best box that starts after the trial's previous point
       and one of 9 sigma at round 1020 give at step 1020 a box of
       width 24 with S/N 22.2 that starts at 997, before the peak
       round, so the point joins the triggered cluster
R-4    A burst with a long scattering tail (decay 100 rounds, peak   medium    Open. Testing the box start against the cluster's newest      None
       S/N 50) keeps tail boxes of about S/N 11 above THRESH.TRIG              member round instead of the peak round, as proposed, brings
       after every box that holds the head has passed. Noise makes             back the merging of later pulses in the shuffled grid on the
       local maxima among them, which start after the peak round               model (mean 0.878, lowest 0.000)
       and so open a follower with a second trigger and record
R-5    Bursts at rounds 1000, 1015, 1030, 1045 and 1060 with S/N 20  medium    Open. The hold should run from the first round at which the   test_rule_review.test_rising_bursts_within_the_hold
       to 60 at one DM each become the peak within TRIG_HOLD of the            cluster's peak reached THRESH.TRIG                            (model, failing)
       last, so the hold restarts and the only trigger comes at
       round 1076, 76 rounds after the first crossing
R-6    S/N saturated at 65535 over trials 30 to 60 makes trial 30    medium    Open. The S/N should be carried unsaturated from the matched  test_rule_review.test_saturated_plateau (model, failing)
       the only point, and its run ends at the reach (29 to 42), so            filter through the peak finder and the clusterer and
       trial 35 is reported for a plateau centred on 45. The                   saturated only in trig_snr and SNR
       earliest saturated point also stays the peak, so later boxes
       of the same pulse start after it and open a follower with a
       second trigger and record
R-7    The note under the field table said that a cluster which      low       Open, with ER-6                                               test_estimate_review.test_two_events_in_one_cluster
       links two events reports the position of the one with the                                                                             (model, failing)
       larger S/N. An x1 event of S/N 20 and an x4 event of S/N 16
       within LINK_DELAY give the x4 event's position with the x1
       event's S/N
R-8    For a merged peak, "the earlier on a tie" can mean the        low       Fixed in the text. A joining point does not take a tied       None
       earlier point or the earlier-opened cluster, and the two                peak, and of merging clusters the peak of the earlier round
       readings trigger at different rounds                                    is kept, then that of the lower resolution index, then that
                                                                               of the cluster opened first
R-9    Ridge rule 2 did not say whether other joined clusters whose  low       Fixed in the text. Only the ridge of the cluster that owns    test_cluster_ridge.test_merge_keeps_only_the_estimate_owner_ridge
       estimates lie beside a joined estimate widen its ridge                  the estimate is kept, widened by the point when the point     (model)
                                                                               lies beside it
R-10   The cluster's trial for RLO = 0 and RHI = N_DM - 1 could be   low       Fixed with R-1. Either end gives the estimate's own trial     test_cluster_ridge.test_ridge_to_trial_zero_keeps_the_estimate_trial
       read as 0 or as N_DM - 1                                                                                                              (model)
R-11   For a cluster that closes early because the table is full,    low       Open. The text is to state the order that the RTL has         None
       the text does not say whether its trigger and record leave
       at once or at the next end marker
=====  ============================================================  ========  ============================================================  ========================================================

Findings of the review of the footprint estimate
================================================

A proposed estimate and trigger hold of the clusterer were reviewed in the same way from the requirements and the specification. Three of the findings apply to the rules in force, and the table below lists them. FR-8 is open, FR-10 is fixed in the ingest and FR-13 in the specification.

=====  ============================================================  ========  ============================================================  ====================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ====================================================
FR-8   A full table closes the cluster opened earliest in the        high      Open. A cluster closed early could be kept as a closed tag    test_top_review.test_early_close_in_pulse
       middle of its pulse. It triggers at its close, and the rest             that later points join without a second trigger               (failing)
       of the pulse links to no open cluster and opens a new one,
       which triggers and is recorded again
FR-10  The input stops after a pulse (end of a scan). No round       medium    Fixed. After IDLE_ROUNDS round times of idle input the open   test_top_input.test_input_stops_after_pulse,
       closes, so no job end marker advances the newest processed              round closes, and one more closes every round time, so the    test_top_input.test_input_stops_at_end_of_scan,
       round, and the pulse's trigger and record never come                    RFI block, the coarse samples and the clusterer's holds and   test_ingest.test_idle_close
                                                                               closes run on without input
FR-13  The 64-spectrum bound assumes that the engine keeps up with   medium    Fixed. The specification states full rate (16,384 spectra     every top-level scenario with a latency check
       the input. A source faster than full rate stalls the input,             per second for each beam) as the condition of the bound, and  (Bench.check_pulses, crossing_failures,
       and the latency then grows with the job queue                           that above it the input stalls (CNT_STALL) and the latency    check_trigger_latency); both sensitivity grids run
                                                                               has no bound. Every top-level latency check requires          at full rate with CNT_STALL = 0 (make test-long)
                                                                               CNT_STALL = 0
=====  ============================================================  ========  ============================================================  ====================================================

Review of placement by amplitude
================================

Placement by amplitude (the amplitude run of a point at or above AMP_GATE, the rank of two estimate candidates at or above it and the own run of such an estimate) was reviewed from the requirements, the interface specification and the reference model. The rank is an order, so the estimate does not depend on the order of its candidates, and the amplitudes change no link, peak, trigger round or record count. The pulses counted below are 32-sample x1 pulses along trials 96 to 127 of the test-size plan, four per run on noise of mean 100 and sigma 10 with NORM_CTRL 0x608 and MF_CTRL.SHIFT 8, judged within one trial and one sample. The table below lists the faults shown.

=====  ============================================================  ========  ============================================================  ====================================================================
Case   Failing case                                                  Severity  Fix                                                           Covered by
=====  ============================================================  ========  ============================================================  ====================================================================
AR-1   Below AMP_GATE the noise estimates still pick the position.   high      Open. With AMP_GATE at S/N 16 the model places 70 of 75 and   test_amplitude_review.test_wide_pulse_below_the_gate (model,
       A 32-sample x1 pulse along trial 123 in beam 3 ends at round            109 of 120, the 160 pulses of S/N 54 to 64 keep 151 in        failing)
       500 (MF_CTRL.SHIFT 8, peak S/N 28.9). The measured sigma of             place, and of the short scenarios on the model
       trial 115 is 11% below that of trial 123, so its point at               test_gaps_and_restart and test_beam_sleep_and_wake lose one
       round 495 (S/N 28.88, amplitude 86,043, run 115 to 117) is              pulse each and test_repeat_pulse gains one. Placing by
       the estimate, and trial 116 at round 495 is reported. The               amplitude at every S/N loses four pulses of
       amplitudes peak at trial 123, round 500 (S/N 28.07,                     test_gaps_and_restart near THRESH.CAND, so a lower gate is
       amplitude 93,338, run 121 to 126). On the model 35 of 75                still needed
       such pulses of S/N 25 to 32 and 59 of 120 of S/N 16 to 27
       are in place
AR-2   A bright cluster's member of highest amplitude can lie below  medium    Open. Two candidates are to rank by amplitude whenever the    test_amplitude_review.test_bright_cluster_top_below_the_gate (model,
       AMP_GATE, and it then ranks behind every member at or above             merged peak's S/N is at or above AMP_GATE. On the model this  failing)
       it. A 32-sample x1 pulse along trial 114 in beam 0 ends at              reports trial 114 at round 380 here and changes none of the
       round 380. Its points at trial 112, round 378 (S/N 32.31,               160 pulses of S/N 54 to 64
       amplitude 97,845), trial 116, round 381 (32.31, 98,473) and
       trial 116, round 382 (32.32, 98,525, run 115 to 119) rank by
       amplitude, and the point at trial 114, round 380 (S/N 31.37,
       amplitude 100,792, run 110 to 117) by S/N. Trial 117 at
       round 382 is reported, 3 trials and 2 samples off
AR-3   The note under the field table says that a cluster which      low       Open, with ER-6, whose fix takes no estimate candidate        test_amplitude_review.test_two_bright_events_report_the_larger_snr
       links two events reports the position of the one with the               beyond LINK_DELAY of the peak point                           (model, failing)
       larger S/N, which now fails at one resolution as well. x1
       points at trial 100, round 300 (S/N 35.0, amplitude 104,800)
       and trial 110, round 310 (S/N 34.0, amplitude 107,000) form
       one cluster at the reset LINK_T and LINK_DELAY, and the
       trigger and the record give trial 110 and round 310 with S/N
       35.0
=====  ============================================================  ========  ============================================================  ====================================================================

