=====================================
Ovalle-FRB design review
=====================================

.. sectnum::

The plan was reviewed against the requirements before design work, by reviewers who had no part in it and who worked concrete cases through it. A second reading of the plan added six cases. Every finding below was shown with a failing case, and the plan was changed as stated. The last column names the test or run that covers the case. A test marked "not yet written" or "not yet passing" is listed among the known issues of the README.

Findings of the first review
============================

The table below lists the findings of the first review.

=====  =========================================================================  ========  ===========================================================================  ===========================================================================
Case   Failing case                                                               Severity  Fix                                                                          Covered by
=====  =========================================================================  ========  ===========================================================================  ===========================================================================
DR-1   The upstream restarts its sequence at 0 after an hour, every packet is     high      Only a step of up to REORDER_WINDOW behind is late; a larger backward step   test_ingest: sequence restart; test_top: sequence restart
       then "backward" and dropped, and all beams stay dark                                 resynchronizes and blanks
DR-2   One lost packet made the following packets of other beams "out of order"   high      Rounds assembled by sequence number, a packet ahead closes the open round t  est_ingest: lost packet, silent beam; test_top: lost packet and silent beam
       and dropped, and one silent beam blinded all four                                    and fills it, a beam absent for GAP_FILL_MAX rounds is marked lost
DR-3   A 20% level step gives z = 12 against a 6-sigma clip, the statistics       high      Update with the sample limited to mean +/- T sigma, seed per beam with       test_norm: level step, random RAM start
       freeze and the channel outputs zeros for good                                        clipping off after reset, enable and resynchronization
DR-4   After a wake from sleep the first steps sum unknown ring words, the        high      No statistics update until the warm-up has passed, seed from the plan, t     est_top: beam re-enabled from sleep; gate-level run from X
       running variance takes them in and X reaches the trigger                             blanking gates unknown data away from control outputs
DR-5   A width-32 pulse at S/N 30 reports 45% of its S/N because the noise        high      Statistics updated from the value leaving the 31-deep history, limited to t  est_mf: bright wide pulse; test_top: sensitivity grid
       estimate absorbs the pulse before its box closes                                     mean +/- T sigma
DR-6   Zero-DM subtraction anti-correlates low-DM trials, so box noise is not     high      Per-trial variance seed and per-trial, per-width noise factor from the t     est_top: low-DM wide pulses, false-alarm count by DM range
       sigma sqrt(w) and low-DM S/N falls to about 60%                                      plan compiler
DR-7   One index for issue and publication lets queued bursts overwrite unread    high      Separate issue pointer for the full test, in-order publication, frozen t     est_dma: ring nearly full, error mid-stream
       slots, and an error followed by OKAY advanced past a stale slot                      published index at the first error
DR-8   A commit with every beam disabled produced no job, stayed pending, and     high      Configuration markers flow with every round and on every commit, with or     test_regs: commit semantics; test_top: commit all beams off
       blocked the commit that would re-enable the beams                                    without input traffic or enabled beams
DR-9   The commit released the shadows before the back end loaded them, so a      medium    Shadows copied into pending copies at once, completion only when the marker  test_top: threshold commit then shadow write
       shadow write leaked an uncommitted threshold into the new epoch                      has passed the clusterer
DR-10  The required tests cannot run in ten minutes with a x16 stream blanked     high      Seeded statistics, short-DM plans, many pulses per run, no Python on idle    make test time, reported in the README
       for 5.9 million cycles and Python on every edge                                      edges
DR-11  The state memory needs about 92.7 Mbit of history per instance             medium    Kept, because it follows from the requirements; ring rounding cut from 43%   make synth memory report
                                                                                            to 20% with 2^j and 3 x 2^j rings
DR-12  A one-point-per-cycle clusterer loop of 3.5 to 4.4 ns cannot meet 1,667    medium    One point every four cycles through a point FIFO, only local maxima in DM m  ake synth timing; test_cluster: burst
       ps                                                                                   forwarded
DR-13  The engine needs about 3.1 of its 4 lanes at full rate, so overheads       medium    Beams interleaved, merges packed across lanes, ENGINE_LANES kept a           test_engine: throughput; test_top: full rate with DMA backpressure
       above 20% back up the input                                                          parameter
=====  =========================================================================  ========  ===========================================================================  ===========================================================================

Findings of the second reading
==============================

The table below lists the cases of the second reading of the plan. Each held for the plan as it then stood.

=====  =========================================================================  ========  ===========================================================================  ==========================================================================
Case   Failing case                                                               Severity  Fix                                                                          Covered by
=====  =========================================================================  ========  ===========================================================================  ==========================================================================
SR-1   A bright wide pulse triggers on an early side lobe 320 trials low and 288  high      Trigger from the cluster's peak once it has stood unbeaten for TRIG_HOLD     test_cluster: side lobe then peak; test_top: bright pulse
       samples early, and the true peak cannot trigger                                      rounds, or at close; one trigger per cluster
SR-2   Blanking ends after the longest single lag while high-DM trials still      high      WARMUP from the plan compiler is the largest sum of lags along any path      test_engine: warm flag; test_top: beam re-enabled from sleep
       hold sums built from unwritten ring words                                            through the plan plus one
SR-3   After a commit the host rewrites the old plan bank while old-epoch jobs    high      Both plan copies locked from a plan-swap commit until it completes; writes   test_regs: locked windows; test_top: plan write while pending
       still run from it, mixing two plans                                                  meanwhile fail with PSLVERR
SR-4   A channel constant during seeding gets variance zero, the limited update   medium    Variance floors (NORM_VAR_MIN, RFI_SPEC.VMIN, MF_VAR_MIN) applied in         test_norm: constant channel then live
       never moves, and the channel is lost until re-enabled                                seeding and in every update
SR-5   A commit that changes only a threshold also swaps in the other DM plan     high      PLAN_SWAP bit in COMMIT; banks swap and streams blank only when it is set    test_regs: commit without swap; test_top: threshold commit keeps detection
SR-6   After an error is cleared, an old OKAY response for slot 11 publishes the  high      After the clear, issuing waits until every burst outstanding at the clear    test_dma: clear with responses outstanding
       new record of slot 10 before it is written                                           has returned its discarded response, then reloads from the published index
=====  =========================================================================  ========  ===========================================================================  ==========================================================================

Findings of the review of the revised plan
==========================================

The plan was revised after the first two readings (configuration markers, the round time queue, job tags, the trigger hold, the swap bits, the warm-up rule, the variance floors, the DMA drain and the rounding rule) and reviewed again in the same way. The table below lists the faults shown and the outcomes that the plan had left open.

=====  =========================================================================  ========  ===========================================================================  ============================================================
Case   Failing case                                                               Severity  Fix                                                                          Covered by
=====  =========================================================================  ========  ===========================================================================  ============================================================
RV-1   After reset, a commit that enables beams without a plan swap runs plan     high      A plan copy runs only once its header has been written since reset; mask     test_engine: unloaded plan (not yet written)
       and mask copies that were never written                                              words not written read as zero
RV-2   A forward step of 30 rounds fills 30 rounds at once and delays later       medium    GAP_FILL_MAX lowered to 12, so the catch-up stays inside the spare latency   test_ingest: forward jump
       triggers past the 64-round bound                                                     budget
RV-3   A lag-0 read of a word written at the end of the previous level could      medium    The read waits for the write through the engine's level scoreboard; a plan   test_engine: full-DM plan, one beam
       return the previous step's value                                                     never writes one word twice in a step
RV-4   A slot filled by a disabled beam's packet is emitted with stale data when  medium    Such a slot holds no data and is emitted as a gap                            test_ingest: commit markers
       the beam is enabled by a commit while its round is open
RV-5   Malformed plans (DST 3, missing trials, long rings, FIFO overflow) had no  medium    Each case defined: discarded, zero, error or dropped with ERR_STATUS.PLAN,   test_engine: out-of-region plan
       stated outcome                                                                       and never a hang
RV-6   32 clusters closing at one marker overflow a 16-record FIFO                medium    RECORD_FIFO_DEPTH raised to 32                                               test_dma: record FIFO overflow
RV-7   Merging a triggered cluster with an untriggered one could trigger twice    medium    The merged cluster has triggered if either had, keeps the higher peak and    test_cluster: merge of triggered clusters
                                                                                            the earlier opening
RV-8   A wrong-length packet with a far sequence number could resynchronize       medium    Round actions take effect only at the end of a packet of the right length    test_ingest: bad packets
RV-9   Records in the FIFO when an error sets, and OKAY responses of later        medium    Records reaching the head while ERR or a drain is set are dropped; late      test_dma: error mid-stream, clear with responses outstanding
       bursts, had no stated outcome                                                        responses publish and count nothing
RV-10  Several events of one counter in one cycle are counted once                ow        ounters count cycles with the event; CNT_PLAN_ERR counts every access        est_regs: counters
       l                                                                          C         t
RV-11  A ring length code above 2^10 addresses differently from the model         ow        uch codes are plan errors                                                    est_engine: out-of-region plan
       l                                                                          S         t
RV-12  A hold evaluated when a point arrives ahead of the newest round wraps      ow        he hold is evaluated at job end markers as a signed difference               st_cluster: trigger hold
       l and triggers at once                                                     T         te
RV-13  The open round after a complete close, and the epoch of closed rounds at   low       Round R + 1 opens empty; rounds closed before a commit keep the old epoch    test_ingest: commit markers
       a commit, were not stated
RV-14  The trial variance can wrap at 2^32 under saturated broadband input        low       The update saturates at 2^32 - 1                                             test_mf (not yet written)
RV-15  A beam disabled within a decimation period is missing from that period's   low       Stated as an exception to the once-per-resolution invariant                  test_top: invariant monitor
       coarse sample
RV-16  Cluster round indices wrap at 2^24 and early close had no tie-break        low       Signed differences, a cluster must close within 2^23 rounds, early close     not yet written
                                                                                            takes the cluster opened first
RV-17  Ring-full equality, DMA register writes in flight, COMMIT with GO clear,   low       Full when the difference is 2^LOG2 or more; the other outcomes stated in     test_regs, test_dma
       window holes and a write in the completing cycle were open                           the interface specification
RV-18  A bad packet of a disabled beam had two possible counters                  ow        t counts only in CNT_BAD_PACKET                                              est_ingest: bad packets
       l                                                                          I         t
=====  =========================================================================  ========  ===========================================================================  ============================================================
