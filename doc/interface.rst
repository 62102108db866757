==========================================
Ovalle-FRB interface specification
==========================================

.. sectnum::

Ovalle-FRB searches four beams of total-power spectra for dispersed pulses. Spectra arrive on a 64-bit AXI4-Stream port, are timestamped, normalized, cleaned of RFI, requantized to 4 bits and decimated into five time resolutions. A shared FDMT engine dedisperses every beam and resolution, a matched filter turns every DM trial into boxcar S/N values, and a peak finder and clusterer reduce the threshold crossings to one record per event. The block raises a trigger for each event on a dedicated port and writes the closed record into a host ring over an AXI4 write master. An APB4 port holds the configuration, the DM plan, counters and interrupts.

Parameters
==========

The block is built from one RTL at two sizes. The chip size is the product. The test size is used by every simulation, formal and layout run (``make test``, ``make formal``, ``make pnr``). ``make synth`` uses the chip size. The table below lists the top-level parameters.

============  =======================================  ========  ======
Parameter     Meaning                                  Chip      Test
============  =======================================  ========  ======
N_BEAM        beams                                    4         4
N_CHAN        channels per spectrum                    1,024     64
N_DM          DM trials per resolution                 1,024     128
STREAM_WORDS  state-memory words per stream            331,776   6,144
============  =======================================  ========  ======

The sizes below are fixed for both builds.

=================  =====  ==================================================
Constant           Value  Meaning
=================  =====  ==================================================
N_RES              5      resolutions, x1, x2, x4, x8 and x16 the base time
BOX_MAX            32     widest boxcar, in samples of its resolution
N_BOX              10     boxcar widths 1, 2, 3, 4, 6, 8, 12, 16, 24, 32
ENGINE_LANES       4      additions per cycle in the engine
STATE_BANKS        16     single-port banks in the state memory
STATE_READ_DELAY   10     cycles from read acceptance to read data
CLUSTER_SLOTS      8      open clusters per beam
EST_SHIFT          2      estimate margin, S/N x 2^-EST_SHIFT below the peak
RUN_SHIFT          4      run floor of a point, S/N x 2^-RUN_SHIFT below the point
RUN_REACH          12     trials on each side of a point that its run can take
AMP_W              24     bits of a trial's amplitude
AMP_SHIFT          12     amplitude scale, the best product x 2^-AMP_SHIFT
AMP_GATE           8192   S/N 32 in Q8.8, from which points are placed by amplitude
REORDER_WINDOW     4      rounds behind the open round that count as late
GAP_FILL_MAX       12     largest forward step that is filled, in rounds
IDLE_ROUNDS        8      round times of idle input before the open round closes
IDLE_FILL_MAX      320    most rounds that one stretch of idle input closes
RFI_BLOCK_MAX      16     largest spectral-kurtosis block, in spectra
DMA_OUTSTANDING    4      AXI write bursts in flight
=================  =====  ==================================================

A round at full rate (section `Latency`_) takes ROUND_CYCLES = 36,621 x N_BEAM x N_CHAN / 4,096 cycles, rounded up, which is 36,621 at the chip size and 2,289 at the test size.

Ports
=====

Every port is synchronous to ``clk``. The table below lists the ports of ``ovf_top``. Widths use BEAM_W = log2(N_BEAM), DM_W = log2(N_DM) and APB_ADDR_W = 18.

=================  ===  ==========  ==========================================
Port               Dir  Width       Description
=================  ===  ==========  ==========================================
clk                in   1           clock, 600 MHz
rst_n              in   1           asynchronous reset, active low
test_en            in   1           forces the clock gates open for scan,
                                    except the SRAM macros' gates, which
                                    follow their own accesses. It is held
                                    low in mission mode, where the function
                                    with it high is not defined.
s_axis_tdata       in   64          spectrum stream data
s_axis_tvalid      in   1           spectrum stream valid
s_axis_tready      out  1           spectrum stream ready
s_axis_tlast       in   1           last beat of a spectrum
paddr              in   18          APB4 address (bytes)
psel               in   1           APB4 select
penable            in   1           APB4 enable
pwrite             in   1           APB4 write
pwdata             in   32          APB4 write data
pstrb              in   4           APB4 byte strobes
pprot              in   3           APB4 protection (ignored)
prdata             out  32          APB4 read data
pready             out  1           APB4 ready
pslverr            out  1           APB4 error
m_axi_awid         out  4           write address ID, always 0
m_axi_awaddr       out  64          write address
m_axi_awlen        out  8           burst length, always 3
m_axi_awsize       out  3           beat size, always 3 (8 bytes)
m_axi_awburst      out  2           burst type, always INCR (1)
m_axi_awlock       out  1           always 0
m_axi_awcache      out  4           always 4'b0011
m_axi_awprot       out  3           always 3'b000
m_axi_awqos        out  4           always 0
m_axi_awvalid      out  1           write address valid
m_axi_awready      in   1           write address ready
m_axi_wdata        out  64          write data
m_axi_wstrb        out  8           always 8'hFF
m_axi_wlast        out  1           last beat of a burst
m_axi_wvalid       out  1           write data valid
m_axi_wready       in   1           write data ready
m_axi_bid          in   4           response ID (ignored)
m_axi_bresp        in   2           write response
m_axi_bvalid       in   1           response valid
m_axi_bready       out  1           response ready
trig_valid         out  1           trigger, one cycle per event
trig_beam          out  BEAM_W      beam of the event
trig_res           out  3           resolution index, 0 to 4
trig_trial         out  DM_W        DM trial at that resolution
trig_width         out  6           boxcar width in samples of that resolution
trig_snr           out  16          S/N, unsigned Q8.8
trig_time          out  64          time of the box's last sample
irq                out  1           level interrupt
=================  ===  ==========  ==========================================

The AXI4 master has no read channels. Its write responses are taken in order, because every burst uses ID 0.

Clock and reset
===============

The block has one clock and one reset domain. ``rst_n`` is asserted asynchronously and released through a two-stage synchronizer, so the logic leaves reset on the second rising edge after ``rst_n`` rises. Reset clears every control register, counter, FIFO pointer and pipeline valid bit, and puts every register of the map at its reset value. RAM contents are not reset. Every value held in a RAM becomes defined before it can reach an output or a running statistic, as section `Blanking and seeding`_ states.

While the internal reset is asserted, ``s_axis_tready``, ``pready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and ``trig_valid`` are low and ``irq`` is low, so no port accepts or offers a transfer. In the first cycle after the internal reset ends, ``s_axis_tready`` and ``m_axi_bready`` are still low, and an APB transfer whose access phase falls in that cycle completes as usual. From the second cycle every port can accept a transfer. A reset in mid-traffic discards every spectrum, job, candidate and outstanding AXI burst in flight. The AXI4 interconnect must be reset together with the block, because bursts outstanding at reset are never completed.

Input stream
============

Each spectrum is one packet of N_CHAN/8 + 1 beats. The first beat is a header, and ``s_axis_tlast`` is set on the last data beat. The header fields are given below.

=========  ======  ==========================================================
Bits       Field   Meaning
=========  ======  ==========================================================
47:0       SEQ     sequence number, shared by the four beams of one instant
55:48      BEAM    beam number, below N_BEAM
63:56      -       ignored
=========  ======  ==========================================================

Data beat n carries channels 8n to 8n+7, channel 8n+k in bits 8k+7:8k, as 8-bit unsigned total power. Channel 0 is the lowest frequency.

Round assembly
--------------

A round is the set of spectra with one sequence number. The block keeps one open round with sequence number R and assembles rounds by sequence number, never by arrival order. A packet with sequence number S is handled as follows.

==============================================  =========================================================================
Case                                            Action
==============================================  =========================================================================
first packet after reset                        R = S, every stream is blanked, the packet fills its slot
S = R, slot empty                               the packet fills its beam's slot
S = R, slot already filled                      dropped as late (CNT_LATE)
R - REORDER_WINDOW <= S < R                     dropped as late (CNT_LATE)
R < S <= R + GAP_FILL_MAX                       round R closes, rounds R+1 to S-1 are emitted filled, R = S
S < R - REORDER_WINDOW or S > R + GAP_FILL_MAX  round R closes, R = S, every stream is blanked (CNT_RESYNC, IRQ_INGEST)
BEAM >= N_BEAM or wrong length                  dropped to TLAST (CNT_BAD_PACKET, IRQ_INGEST), its slot counts as empty
beam disabled                                   the slot counts as filled, the data is discarded (CNT_DISABLED)
==============================================  =========================================================================

A packet has the wrong length when TLAST comes before data beat N_CHAN/8 or is missing on it. Beats after a missing TLAST are dropped up to and including the next TLAST. The open round also closes as soon as every beam's slot is filled, so a complete round never waits for the next one, and round R + 1 then opens with no slot filled. A beam that sends nothing fills no slot, so while one does, rounds close when the next round's first packet arrives. Sequence arithmetic is modulo 2^48.

The round actions of a packet take effect when it ends with the right length. A packet of the wrong length or with BEAM >= N_BEAM takes no round action and fills no slot, so a corrupt header can neither fill nor resynchronize. Its data is written into the round store's second buffer while its length is unknown, which is why the store holds two rounds. A bad packet of a disabled beam counts only in CNT_BAD_PACKET, and a late or duplicate packet of a disabled beam only in CNT_LATE.

A closed round is emitted for the beams enabled in the configuration of that round, in beam order. Every enabled beam with an empty slot is emitted as a gap spectrum (CNT_GAP_FILLED): its samples take the running mean, which is zero after normalization, and it is flagged as a gap through to every record it touches. A beam whose slot stays empty for GAP_FILL_MAX closed rounds in a row is marked lost (CNT_LOST, IRQ_INGEST, STATUS.LOST). A lost beam keeps being emitted as gap spectra and its streams stay blanked until a packet for it arrives, whose spectrum starts blanking of its streams as after an enable. Absence counts only while the beam is enabled, and disabling a beam clears its lost state. Packets of disabled beams advance the rounds like any other. A slot filled by a packet of a beam that was disabled holds no data, so if the beam is enabled by the time its round is emitted, that spectrum is emitted as a gap. Each round is counted in CNT_ROUNDS and each packet that fills a slot in CNT_SPECTRA.

The 64-bit time of a round is SEQ x SPP + TIME_EPOCH modulo 2^64, with SPP and TIME_EPOCH from the configuration of the round. Filled rounds take the time of their own sequence number.

``s_axis_tready`` is paced to one channel-sample per cycle of emitted output. It is never held low waiting for a missing beam. It is held low while the block cannot take more work (the engine's job queue full), and each such cycle with ``s_axis_tvalid`` high counts in CNT_STALL. Cycles held for pacing or header classification are not stalls.

``s_axis_tready`` is driven by a register and does not depend on ``s_axis_tvalid`` in the same cycle. A two-beat register stage at the port takes every beat before the parser sees it, so the port can accept up to two beats beyond the point where the parser stops, and ``s_axis_tready`` falls one cycle after the stage fills. The stage adds one cycle to the path from the port to the sample bus.

The open round also closes when the input falls idle, so that the rounds already taken run through the pipeline when a source stops, as at the end of a scan. Idle cycles are those between packets with ``s_axis_tvalid`` low. After IDLE_ROUNDS x ROUND_CYCLES idle cycles in a row the open round R closes as if a packet of round R + 1 had arrived, and R = R + 1. While the input stays idle, a further round closes after every ROUND_CYCLES idle cycles, so the k-th idle close of a stretch is due after (IDLE_ROUNDS + k - 1) x ROUND_CYCLES idle cycles, up to IDLE_FILL_MAX closes in one stretch. A due close waits for room in the round store like any other. The closed rounds are emitted as usual, with the empty slots of enabled beams as gap spectra, so silent beams are marked lost after GAP_FILL_MAX of them. No idle close happens before the first packet after reset. The first packet after an idle close that takes a round action resynchronizes when S < R, whatever the step (CNT_RESYNC, IRQ_INGEST), because the idle closes have already taken the time of its round. Any other packet follows the table.

A forward step fills up to GAP_FILL_MAX = 12 rounds at once. The engine works off the filled rounds at its spare capacity, so the rounds after a fill reach the clusterer up to about 0.87 x GAP_FILL_MAX rounds later than usual, which the latency budget of section `Latency`_ absorbs. A larger step resynchronizes.

Trigger port
============

``trig_valid`` is high for one cycle per triggered event, with the payload on the other ``trig_*`` outputs in the same cycle. It has no ready, so the latency is bounded by the pipeline alone. ``trig_snr`` is the S/N of the cluster's peak point, and ``trig_res``, ``trig_trial``, ``trig_width`` and ``trig_time`` give the position of its estimate point (section `Clustering`_). ``trig_time`` is the 64-bit time of the round whose spectrum completed the estimate point's box at the lowest frequency, that is the time of the last base spectrum of the job that produced the point. ``trig_width`` is the box width in samples of the point's resolution, so the pulse spans ``trig_width`` x 2^``trig_res`` base spectra ending at ``trig_time``.

An event triggers when its cluster's peak point has S/N at or above the trigger threshold and has stood unbeaten for TRIG_HOLD base rounds, or when the cluster closes, whichever comes first. The hold is evaluated at each job end marker, when the newest processed round is at least the peak's round, as newest - peak >= TRIG_HOLD. When clusters merge, the merged cluster has triggered if either had, keeps the higher peak (ties as section `Clustering`_ gives), the earlier opening and the union of the extents, member counts and flags, so a merge never triggers twice. Each cluster triggers at most once. The trigger then reports the cluster's peak S/N and estimate point as they stand at that moment, and the record written later carries the final ones with the TRIGGERED flag. The hold keeps an early side lobe at a wrong DM from triggering ahead of the true peak. The worst-case latency from the round that completes the pulse at its widest box to ``trig_valid`` is the pipeline delay of section `Latency`_ plus TRIG_HOLD.

Candidate records and the host ring
===================================

Record format
-------------

Each closed cluster produces one 32-byte record, written as four 64-bit words in one AXI4 INCR burst of four beats (word 0 first). The fields are given below.

====  ======  ============  =================================================================
Word  Bits    Field         Meaning
====  ======  ============  =================================================================
0     63:0    TIME          time of the estimate point (as ``trig_time``)
1     15:0    SNR           peak S/N, unsigned Q8.8
1     31:16   TRIAL         reported trial at the estimate's resolution, formed from the
                            cluster's ridge ends (section `Clustering`_)
1     39:32   RES           estimate resolution index
1     47:40   WIDTH         box width of the estimate point's own trial d, in samples of its
                            resolution
1     55:48   BEAM          beam
1     63:56   FLAGS         bit 0 GAP, bit 1 EARLY, bit 2 TRIGGERED, bit 3 BLANKED
2     15:0    DELAY_MIN     smallest member delay d x 2^res, in base-resolution trials
2     31:16   DELAY_MAX     largest member delay d x 2^res, in base-resolution trials
2     47:32   T_BEFORE      estimate round minus first member round, saturating
2     63:48   T_AFTER       last member round minus estimate round, saturating
3     31:0    MEMBERS       points merged into the cluster, saturating
3     39:32   EPOCH         configuration epoch of the estimate point, zero-extended
3     47:40   -             zero
3     63:48   RECORD_SEQ    sequence number of closed records, counting dropped ones
====  ======  ============  =================================================================

GAP is set when any member point's sweep or box touched a gap spectrum. EARLY is set when the cluster was closed because its beam's table was full. TRIGGERED is set when the cluster raised a trigger. BLANKED is set when a member came from a stream whose matched-filter statistics had been reseeded within the last BOX_MAX steps (not used by the current matched filter, reserved).

Ring protocol
-------------

The ring holds 2^LOG2 records at DMA_BASE, which must be aligned to 32 x 2^LOG2 bytes. Record slot i is at DMA_BASE + 32 x (i mod 2^LOG2). The block forms this address as DMA_BASE OR 32 x (i mod 2^LOG2), which is the same for an aligned base. DMA_WR_IDX and DMA_RD_IDX are free-running 16-bit indices, and LOG2 is at most 15. The block keeps an issue pointer, which advances when a burst's address is offered (the cycle in which AWVALID rises, because an offered address cannot be withdrawn), and treats the ring as full when the issue pointer minus DMA_RD_IDX (modulo 2^16) equals 2^LOG2. DMA_WR_IDX advances in order as OKAY responses return, so every slot below DMA_WR_IDX holds a complete record. Software reads the records below DMA_WR_IDX and then writes DMA_RD_IDX, only with values from DMA_WR_IDX - 2^LOG2 to DMA_WR_IDX, modulo 2^16.

The record FIFO holds RECORD_FIFO_DEPTH = 32 records, one per cluster slot of every beam, so every cluster can close at one marker without a drop while the AXI port keeps up. A record that finds the record FIFO full, or that reaches the head of the FIFO while the ring is full, the DMA is disabled, ERR is set or a drain is in progress, is dropped (CNT_DROPPED, IRQ_DROP). The ring is full when the issue pointer minus DMA_RD_IDX, modulo 2^16, is 2^LOG2 or more. Each OKAY response that publishes a slot counts in CNT_RECORDS and raises IRQ_RECORD. DMA_CTRL and DMA_BASE act on bursts issued after the write, so software clears DMA_CTRL.EN and waits until DMA_WR_IDX stops moving before it changes the ring, and sets DMA_RD_IDX to DMA_WR_IDX before it makes the ring smaller.

The first response that is not OKAY sets DMA_STATUS.ERR, counts in CNT_AXI_ERR and raises IRQ_AXI_ERR. DMA_WR_IDX then stays at the failed slot. The failed record, the records of bursts outstanding after it and every record that reaches the head of the FIFO while ERR is set count as dropped, and the responses of those bursts, OKAY or not, publish nothing and count nowhere else. Writing one to DMA_STATUS.ERR clears it. Issuing then stays stopped (DMA_STATUS.DRAIN) until every burst outstanding at the clear has returned its response, which is discarded whatever its BRESP, and only then restarts from DMA_WR_IDX. An old response can therefore never publish a slot written after the clear.

Configuration
=============

Shadow, pending and active copies
---------------------------------

Every register marked S in the map is written to a shadow copy, and reads return the shadow. A write of COMMIT with GO set copies every shadow register into a pending copy in the same cycle, increments the configuration epoch and sets STATUS.COMMIT_PENDING. The epoch is 4 bits and wraps at 16. The shadows are free for new writes at once. The ingest emits a configuration marker carrying the new epoch as soon as it is between rounds, and every round it emits after the marker carries the new epoch, including a round that was still open when the commit was written. Each unit switches to the pending values when the marker reaches it, so every spectrum and every job is processed under exactly one configuration. A job takes the epoch of its last base spectrum. The commit completes when the marker has passed the clusterer, because every job of every resolution queued before it has then been fully processed. STATUS.COMMIT_PENDING then clears and IRQ_COMMIT_DONE is raised. The marker needs no input traffic and no enabled beam, so a commit always completes within the pipeline's drain time.

A write of COMMIT with GO set while a commit is pending fails with PSLVERR and changes nothing. A write of COMMIT with GO clear has no effect. Rounds closed before a commit is written keep the old epoch, including rounds filled by a forward step.

Banked windows
--------------

The plan windows (WIN_PLAN, WIN_PLAN_HDR, WIN_MF_SEED, WIN_MF_FACTOR) form one plan bank, and the channel-mask window (WIN_CHAN_MASK) forms one mask bank. Each has two copies. APB writes to a window go to its inactive copy. A commit with PLAN_SWAP set makes the written plan copy the active one for the epoch it starts, and every stream of every beam and resolution is blanked at that epoch. A commit without PLAN_SWAP keeps the active plan and its history. MASK_SWAP does the same for the channel masks without blanking. From a commit with PLAN_SWAP until it completes, writes to any plan window fail with PSLVERR, because the engine still runs jobs of the old epoch from the old copy. MASK_SWAP locks the mask window in the same way. The windows are write-only and read as zero. A plan copy is loaded once its header word 0 has been written since reset. A job that finds its active plan copy not loaded runs no operation and emits only its end marker, so an unwritten plan never runs. Mask words not written since reset read as zero. Writes to unused words inside a window (factor words 10 to 15 of a trial) are accepted and ignored. The lock of a window ends in the cycle after the commit completes. STATUS.PLAN_BANK and STATUS.MASK_BANK give the copy that is active, or will be once the pending commit completes.

Beam and resolution enables
---------------------------

A beam disabled in the configuration of a round is not emitted in it. Its per-beam registers are clock-gated, its state-memory and matched-filter macros sleep, and its contents are lost. When the beam is enabled again its first spectrum starts blanking of its streams, and its macros are awake before that spectrum's first job. A disabled resolution produces no jobs and its accumulators are clock-gated. When it is enabled again its first job blanks that resolution's stream of every beam.

Blanking and seeding
--------------------

A stream is one beam at one resolution. Its history is not valid after reset, after its beam is enabled, after its resolution is enabled, after a plan swap, after a resynchronization and while its beam is lost. The table below gives the phases that follow. Steps count jobs of the stream.

=======================  ============================================================================================================
Phase                    Behaviour
=======================  ============================================================================================================
warm-up                  the engine runs the stream but marks its trials not warm for WARMUP steps
seed                     the first warm step loads each trial's mean with 0 and variance with its plan seed
box fill                 for HIST_DEPTH = 31 steps the statistics are not updated, because the departing value is older than the seed
live                     from BOX_MAX + MF_SETTLE steps after the seed the peak finder takes the stream's points
=======================  ============================================================================================================

WARMUP is the plan header's warm-up count, which the plan compiler sets to the largest sum of lags along any path through the plan plus one. A stream's history is therefore built only from samples taken after its blanking started before any of its values reaches a statistic or the peak finder. The normalizer and the RFI spectrum statistics seed per beam in the same way (section `Normalizer`_).

Deployed values
---------------

The reset values of the shadowed registers only make the block safe to enable. A search runs with the values below, and every top-level test uses them. Each running statistic gets a time constant several times the widest box searched where the statistic is kept, so that a pulse moves its own noise estimate little. The table below gives the values and their reasons.

=========  =======  ===========  =========================================================================================
Register   Field    Value        Reason
=========  =======  ===========  =========================================================================================
NORM_CTRL  SHIFT    12           4,096 spectra, eight times the widest box at x16 (512 spectra). By the end of a pulse of
                                 96 spectra the mean has taken up 2% of its amplitude, against 31% at SHIFT = 8.
NORM_CTRL  CLIP     6.0 (0x60)   a pulse of S/N 100 spread over a box of 96 spectra and 64 channels stays below 1.3 sigma
                                 per sample, so only RFI is limited
REQ_CTRL   GAIN     1.5 (0x180)  the rounding noise of a 4-bit sample (1/12) is 3.7% of its variance, and the clamp acts
                                 only beyond 5 sigma
REQ_CTRL   ZERO_DM  1            removes broadband RFI and the common gain drift of the spectrum
MF_CTRL    SHIFT    8            256 steps, eight times BOX_MAX at every resolution
MF_CTRL    CLIP     4.0 (0x40)   limits what a missed RFI burst adds to the trial variance
MF_CTRL    SETTLE   16           steps after the box fill before points are taken
=========  =======  ===========  =========================================================================================

SEED and FACTOR are compiled for the requantized noise variance GAIN^2, which is 2.25 at the deployed gain.

The matched filter reaches its time constant at its first warm step, because the seed loads each trial's variance from SEED. The normalizer has no seed. After a blank its shift is floor(log2(n + 1)), so its mean follows the average of every spectrum so far, and it reaches SHIFT after 2^SHIFT spectra (0.25 s at the chip's rate). Until then the clip does not act, so RFI in the first 4,096 spectra after a blank enters the statistics in full. A run that needs the deployed time constant at a pulse therefore sends 2^SHIFT spectra after the blank first.

Processing
==========

This section defines every value that the block computes. The integer path is exact: the reference model reproduces every value below bit for bit. Shifts written >> are arithmetic (floor) on signed values and logical on unsigned ones. sat(v, lo, hi) clamps v to [lo, hi]. rnd(v, F) is v / 2^F rounded to the nearest integer with halves away from zero, that is (v + 2^(F-1)) >> F for v >= 0 and -((-v + 2^(F-1)) >> F) for v < 0. Every rounding of a signed value uses rnd, because rounding halves upwards would leave a DC offset in the requantized noise that grows with the decimation factor and with the box width.

Reciprocal square root
----------------------

The shared reciprocal square root takes an unsigned 32-bit V and returns a mantissa y (16 bits) and a shift k (5 bits) with 1/sqrt(V) approximately y x 2^-(15+k).

1. If V = 0, y = 65535 and k = 0.
2. Otherwise p is the index of the most significant set bit of V and k = p >> 1. M = V << (14 - 2k) when 2k <= 14 and M = V >> (2k - 14) otherwise, so 2^14 <= M < 2^16.
3. i = M >> 10 (16 to 63) and y0 = TABLE[i] = round(2^15 / sqrt((i + 0.5) / 16)), rounding half up.
4. t = (M x y0 x y0) >> 30 and y = min(65535, (y0 x (49152 - t)) >> 15).

The unit takes one input per cycle and returns it RSQRT_LATENCY = 6 cycles later. Over every normalized M the relative error of y x 2^-(15+k) against 1/sqrt(V) is below 3.5e-4, the clamp to 65535 never acts, and 49152 - t is never negative.

Normalizer
----------

The normalizer keeps, per beam and channel, a mean m (unsigned Q8.8, 16 bits) and a variance v (unsigned Q16.8, 24 bits) of the input sample x, and a count n per beam of non-gap spectra since the beam's last blank, saturating at 2^s. The configuration gives the shift s = NORM_CTRL.SHIFT (1 to 15), the clip threshold T = NORM_CTRL.CLIP (unsigned Q4.4) and the variance floor VMIN = NORM_VAR_MIN (Q16.8, at least 1).

A spectrum with the blank flag sets n = 0 before it is processed. A gap spectrum outputs z = 0 for every channel, updates nothing and leaves n unchanged. For every other sample, with X = x << 8:

1. If n = 0 the statistics load directly: m' = X, v' = VMIN, and z = 0.
2. Otherwise D = X - m (signed), (y, k) = rsqrt(v), z = sat((D x y) >> (15 + k), -2048, 2047) in Q7.4, and sigma = (v x y) >> (11 + k) in Q8.8.
3. While n < 2^s the update is not limited and uses the shift a = floor(log2(n + 1)). Otherwise a = s and D is limited to L = (T x sigma) >> 4, D' = sat(D, -L, L).
4. m' = sat(m + (D' >> a), 0, 65535) and v' = sat(v + ((((D' x D') >> 8) - v) >> a), VMIN, 2^24 - 1).

n increments after the spectrum. The z output uses the statistics from before the update.

RFI excision
------------

Every sample leaves the RFI stage with a mask bit. A masked sample becomes z = 0, which is the running mean in normalized units. A sample is masked when any of the following holds.

1. Static mask: bit c of beam b's channel mask in the active mask copy is one.
2. Channel clip (RFI_CTRL.CLIP_EN): abs(z) > RFI_CTRL.CHAN_THR (Q7.4).
3. Spectrum clip (RFI_CTRL.SPEC_EN): the spectrum is flagged, as defined below.
4. Spectral kurtosis (RFI_CTRL.SK_EN): the sample's channel is flagged for the sample's block, as defined below.

Gap samples are never counted as masked (they are zero already). Each masked non-gap sample counts in CNT_MASKED, and each spectrum that the enabled spectrum clip flags counts in CNT_SPEC_CLIP.

The spectrum statistic of beam b is the zero-DM series. It runs whatever RFI_CTRL.SPEC_EN. For each non-gap spectrum, S is the sum of z over the channels not statically masked, and u = S >> (CHAN_W - 4) is its channel mean in Q.8 (16 bits). Per beam the block keeps a mean M_S (signed Q.16, u << 8 scale) and a variance V_S (unsigned Q.16, 32 bits), with a count n_S that is seeded exactly as the normalizer's, using the shift s_S = RFI_SPEC.SHIFT, the threshold T_S = RFI_SPEC.THR (Q4.4) and the floor RFI_SPEC.VMIN. With D = (u << 8) - M_S, (y, k) = rsqrt(V_S) and sigma_S = (V_S x y) >> (7 + k) (in the Q.16 scale of D), the spectrum is flagged when n_S >= 2^s_S and abs(D) > L_S = (T_S x sigma_S) >> 4. The update follows steps 1, 3 and 4 of the normalizer with D limited to L_S, M_S in place of m and V_S in place of v, using (D' x D') >> 16 for the variance term, without the upper clamps of the normalizer and with M_S' = u << 8 on the first spectrum.

Spectral kurtosis works on blocks of M = RFI_CTRL.SK_M + 1 rounds. Blocks start at the first round after reset and after each configuration marker, which also ends the block in progress early. For each beam b and channel c of a block, over its non-gap spectra, S1 is the sum of x, S2 the sum of x^2 and n the number of non-gap spectra of beam b. The channel is flagged for the block when n >= 2, S1 > 0 and either (n x S2) x 4096 > SK_HI x S1^2 or (n x S2) x 4096 < SK_LO x S1^2, with SK_HI and SK_LO from RFI_SK (unsigned Q4.12). Every sample of the block is held back until its flags are known, so the mask applies to the block it was computed on. The RFI stage therefore delays the stream by up to M rounds.

Zero-DM subtraction and requantization
--------------------------------------

For each spectrum, the requantizer takes the sum S of z over unmasked non-gap samples and their count n. When REQ_CTRL.ZERO_DM is set and n > 0, the zero-DM mean is m0 = rnd(S x RECIP[n], 16) in Q7.4, with RECIP[n] = round(2^16 / n) rounding half up. Otherwise m0 = 0. Each sample then becomes a 4-bit signed value, with the gain G = REQ_CTRL.GAIN (unsigned Q8.8):

* masked or gap samples: q = 0;
* other samples: q = sat(rnd((z - m0) x G, 12), -8, 7).

Decimation
----------

The decimator counts rounds from reset in a round index R (24 bits, wrapping). For resolution r (0 to 4) and each beam and channel it forms A_r = the sum of q over rounds R - 2^r + 1 to R, and completes a sample at every round with R mod 2^r = 2^r - 1. The sample is requantized to

  q_r = sat(rnd(A_r x G_r, F_r), -8, 7)

with G_r = 181 for odd r and 128 for even r, and F_r = 8 + floor((r - 1) / 2), so that every resolution keeps the base noise level (q_0 = q). The sample is a gap when any of its spectra was a gap, and it starts blanking when any of its spectra did.

When a round completes samples of enabled resolutions, the decimator queues one job per such resolution in ascending order, each carrying the round's spectra at that resolution for every beam in the round, the round index R, the round's time and its epoch. A round that queues no job, and every configuration marker, queue an empty job so that epoch markers keep flowing. A beam disabled within a decimation period is absent from the completing round and so is left out of that period's coarse sample. The invariant that every spectrum enters dedispersion once per resolution holds for spectra of beams that stay enabled until the sample completes.

Dedispersion
------------

The engine runs the FDMT that the plan describes, on every beam of every job. Every value is a signed integer of STATE_W = 4 + log2(N_CHAN) bits, which cannot overflow because a sum of 2^i samples of at least -8 fits. T is the stream's step, the number of jobs of that stream since reset. Each plan operation works on one beam of one job, in plan order.

* MOVE: its result is the job's sample of channel CH (sign-extended).
* ADD: its current operand is the next value of the level FIFO when POP is set, or the last value taken otherwise. Its delayed operand is ring word RD_BASE + ((T - LAG) mod RD_LEN) of the stream. Its result is their sum.

The result goes to the tail of the level FIFO (DST = FIFO), to ring word WR_BASE + (T mod WR_LEN) (DST = RING), or to the matched filter as trial WR_BASE (DST = TRIAL). A ring read sees every ring write of earlier operations of the same beam and step and of earlier steps. The level FIFO is first in, first out across the beams of a level.

A ring whose base plus length exceeds STREAM_WORDS is outside the stream region. Its writes are suppressed, its reads return zero, ERR_STATUS.PLAN sets, and each suppressed access counts in CNT_PLAN_ERR and raises IRQ_PLAN_ERR. A POP from an empty level FIFO returns zero, and a push to a full level FIFO is dropped, each setting ERR_STATUS.PLAN in the same way. A ring length code above 2^10 or 3 x 2^9 counts as outside the region, because stream steps wrap at 3 x 2^10. DST = 3 discards the result, and a MOVE of a channel at or above N_CHAN moves zero. A bad plan can therefore never hang the engine, although its trials are then meaningless. The plan compiler produces none of these cases, and never writes one ring word twice in one step.

Matched filter
--------------

Per stream and trial d the matched filter keeps the last HIST_DEPTH = 31 trial values, a mean mu (signed, 8 fraction bits) and a variance V (unsigned Q24.8, 32 bits). At each step the incoming value v(T) and the 31 stored values give the box sums B_w = v(T) + ... + v(T - w + 1) for the ten widths w.

With (y, k) = rsqrt(V) and sigma = (V x y) >> (11 + k) (Q.8), width w with noise factor F_w = FACTOR[d][w] (unsigned Q4.12, from the plan) gives the product

  num_w = (B_w << 8) - w x mu,   P_w = max(num_w, 0) x F_w

The best width b is the one with the largest P_w, the smallest width on a tie (b = 0 when every P_w is zero). The matched filter forwards b as the width index with the S/N

  SN = sat((P_b x y) >> (23 + k), 0, 65535)

in Q8.8. Because y x 2^-(15+k) is positive and common to every width of the trial, b is also the width of the largest S/N, and the reciprocal sigma is applied once. The product is truncated only at the end. Rounding y x F_w down to units of 2^-12 per width would report up to 4096 / (y x F_w) relatively less plus one LSB (below 3.5 x 10^-4 with the white-noise factor of the widest box) and could pick the other of two nearly equal boxes. When several widths reach 65535 the width of the largest P_w is reported, not the smallest saturated one.

With each S/N the matched filter forwards the trial's amplitude A = min(P_b >> AMP_SHIFT, 2^AMP_W - 1) (``mf_amp``), the best width's product before the measured noise is applied. The variance V of each trial is estimated from its own values over about 2^MF_CTRL.SHIFT steps, so at a shift of 8 the sigma of neighbouring trials scatters by about 3%, while the noise that the plan expects changes by far less from one trial to the next. The amplitudes of neighbouring trials are therefore compared without that scatter, and the peak finder and the clusterer use them to place bright points (sections `Peak finder`_ and `Clustering`_).

The statistics are updated from the value leaving the history, u = v(T - 31): D = (u << 8) - mu, L = (MF_CTRL.CLIP x sigma) >> 4, D' = sat(D, -L, L), mu' = mu + rnd(D', s) and V' = sat(V + ((((D' x D') >> 8) - V) >> s), MF_VAR_MIN, 2^32 - 1) with s = MF_CTRL.SHIFT, so the noise estimate lags the boxes by the depth of the history. Note that zero-DM subtraction leaves a negative wing on a bright pulse's own trial for up to its full-band delay before the pulse, and that wing enters mu and V, because its steps are not crossings. The seed loads mu = 0 and V = SEED[d] from the plan.

A bright pulse would still raise V near its DM when it leaves the history, so a burst repeating within about 2^s steps would lose S/N. Each trial therefore also keeps a hold-off count H (6 bits), which the seed clears. For the first 30 steps after the seed neither the statistics nor H change. From step 31 after the seed on, a step is a crossing when the trial's SN is at or above THRESH.CAND, whether or not the stream is live. A crossing loads H with BOX_MAX = 32, and any other step decrements a nonzero H. The update above is taken only at a step that is not a crossing and at which H, as it stood before the step, is zero. At every other step mu and V keep their values. A pulse that crosses from within 31 steps of its first sample until its last sample therefore leaves the history without entering the noise estimate.

Peak finder
-----------

A trial's point is forwarded when its stream is live, its S/N is at or above THRESH.CAND, it is a local maximum over DM, strictly greater than trial d - 1 and at least trial d + 1, and it is at least the S/N of trial d at the stream's previous step. A missing or not-live neighbour counts as zero, and so does the previous step's S/N when that step was not live. The test over time is causal, so it adds no step of latency, and it keeps a pulse's box from forwarding points at every step while the S/N falls after the pulse. At most N_DM/2 points leave a stream step. A point is flagged GAP when the stream's last gap spectrum lies within the point's sweep and box, that is when the number of steps since it is at most d + w - 1.

Each point also carries the run of near-equal S/N around it, from which the clusterer forms the reported trial. A box wider than the pulse, or a sweep that the pulse only partly fills, gives nearly equal S/N over several adjacent trials, and noise then decides which of them is the local maximum. The run is taken over the S/N of the trials when the point's S/N S is below AMP_GATE, and over their amplitudes when it is at or above AMP_GATE, because a bright point's S/N differs from its neighbours' by more through the scatter of their noise estimates than through the pulse. X is the point's value, its S/N S in the unsigned Q8.8 of ``mf_snr`` or its amplitude A, and the floor is F = X - (X >> RUN_SHIFT) in integers. From trial d the run takes trials d - 1, d - 2 and so on while their value is at or above F, and likewise d + 1, d + 2 and so on, at most RUN_REACH trials on each side. A trial below 0 or above N_DM - 1 ends the run. The values compared are those of the best width of each trial of the same stream step, whatever that width is. The point also carries its own amplitude (``pk_amp``). With a trials taken on the left and b on the right, the point carries the run ends lo = d - a (``pk_run_lo``) and hi = d + b (``pk_run_hi``).

The centre trial of a run from lo to hi around trial d is d when lo = 0 or hi = N_DM - 1, and (lo + hi) >> 1 otherwise, which is the lower of the two middle trials when the run has an even number of trials. A run that reaches an end of the trial range is cut there, so its middle would move the estimate inward, and the point's own trial is kept instead. A broadband burst at DM 0 that is flat over the lowest trials makes trial 0 its point and is therefore reported at trial 0. For example, equal S/N on trials 94 to 106 between lower neighbours makes trial 94 the point, with the run 94 to 106 and the centre 100. The run is taken within one stream step, and the clusterer joins the runs of neighbouring steps into the ridge whose centre trial it reports (section `Clustering`_).

Points leave in the order of their trials within each beam of a job, and the job's end marker follows the last of them.

Clustering
----------

The clusterer works in base units. A point's time is its job's round index R, and its delay is D = d x 2^r. Its box of w samples covers the b = w x 2^r base rounds that end at R, so the box starts at round B = R - b + 1. Per beam the clusterer keeps up to CLUSTER_SLOTS open clusters. Each cluster keeps its widest box W_C, the largest b of its members (at most 32 x 16 = 512). A new cluster takes the b of its point, a joining point raises W_C to its own b where that is larger, and a merge keeps the largest W_C of the merging clusters.

A point links to an open cluster of its beam when the cluster's round span, widened by LINK_T on each side, contains R, and D lies within the cluster's delay span widened by LINK_DELAY + K below it and by LINK_DELAY + K + max(0, R - L) above it, where K = min(b, W_C) and L is the cluster's last round. With K the smaller of the two boxes, a point and a cluster link across a wide delay gap only when both carry wide boxes, so a narrow event beside a wide pulse keeps its own cluster. A box of b base rounds absorbs a delay error of up to about b, so the local maxima of one wide pulse in one round spread over about that much delay, but all of them carry wide boxes and still link.

For example, one wide pulse has local maxima in round 707 at x4 trials 50, 59 and 66 (delays 200, 236 and 264) with boxes of 24, 12 and 6 samples (b = 96, 48 and 24). The point at delay 200 opens a cluster with W_C = 96, the point at 236 links with K = 48, and the point at 264 links with K = 24 to the span 200 to 236, so the pulse forms one cluster.

A narrow point (b of 1 to 32 at x1) reaches at most LINK_DELAY plus its own box, whatever the W_C of the cluster. A pulse that ends at delay D_P in round L reaches a larger delay D at most D - D_P rounds later, so the wider boxes of one pulse at larger trials, which end a few rounds after its other members, still link to its cluster. Points arrive in round order, so R is never before L.

D and LINK_DELAY count x1 trials while K and R - L count base rounds, so the two agree only for a plan with one trial per sample of delay, for which the reset LINK_DELAY of 8 is chosen. A plan with k trials per sample of delay needs a LINK_DELAY of about 8k (32 for 128 trials over a largest delay of 31 samples), because its box and round terms reach only 1/k of the delay over which one pulse spreads, and the wider boxes of a pulse at larger trials would otherwise open a second cluster.

A cluster that has triggered takes one more test. With P the round and D_P the delay of its peak point, the point links to it only when B <= P + max(0, D - D_P). A pulse that ends at round P at delay D_P reaches a trial of larger delay D at most D - D_P rounds later, so a box that starts after that round holds a later event. A point that passes the round and delay tests of a triggered cluster but fails this one is late, and every cluster that a late point opens or joins becomes a follower. The point then joins clusters by these rules:

1. If it links to a follower that has not triggered, it joins every cluster it links to that has not triggered, and no triggered one.
2. Otherwise it joins every cluster it links to that has not triggered, and of the triggered ones only the one opened earliest.
3. A point that joins no cluster opens a new one.

When a point joins more than one cluster, they merge into one, which is a follower if any of them was. The test against the peak lets a second burst at the same DM open its own cluster and raise its own trigger, while the wider boxes that still hold the triggered event join that event. The first rule keeps a box that holds both events from merging the later event's cluster into the earlier one, which would suppress its trigger and its record, and the second rule does the same for two events that have both triggered. A cluster has triggered once it has raised its trigger at an earlier end marker, or once it has merged with one that had.

When a new cluster finds the table full, the cluster opened earliest closes early with the EARLY flag (CNT_EARLY_CLOSE, IRQ_EARLY_CLOSE). A cluster's peak is its member with the highest S/N. On a tie a joining point does not take the peak, and of merging clusters the peak of the earlier round is kept, then that of the lower resolution index, then that of the cluster opened first. Round indices are compared as signed differences modulo 2^24, so a cluster must close within 2^23 rounds (about 8.5 minutes at the chip's rate), which the early close on a full table ensures in practice.

Each cluster also keeps an estimate point, whose resolution, width, round, time and epoch are the position that the trigger and the record report, together with the trial formed from its ridge ends below. A new cluster's estimate is its first point. When a point joins, the estimate is chosen after the merge and the peak update, from these candidates in this order: the merged peak, the estimates of the joined clusters in the order in which the clusters were opened, and the point. The floor is S - (S >> EST_SHIFT), where S is the merged peak's S/N. The choice starts at the peak, and each later candidate at or above the floor replaces the current choice when it has a higher resolution index than that choice, or the same index and a strictly higher rank. Two points whose S/N are both at or above AMP_GATE rank by amplitude, and any other pair by S/N. The result is the new estimate, so an estimate that falls below the floor when the peak rises is dropped. The rule is needed because a box wider than the pulse gives nearly equal S/N along a ridge of trials and rounds at a fine resolution, where noise would pick the reported position, while at a coarser resolution the same ridge lies within one trial and one sample.

A bright wide pulse at a fine resolution has such a ridge, on which the S/N falls by about 1.5% a round on each side of the pulse's end, and the scatter of about 3% between the noise estimates of its trials at MF_CTRL.SHIFT 8 would decide its highest point. Its amplitudes keep the ridge's shape, so among the points of one resolution at or above AMP_GATE the estimate is the one of highest amplitude. Below AMP_GATE the S/N order and the ridge rules below are kept, because the amplitude order placed no more pulses of the top-level scenarios there, although the same scatter still moves the estimate of some pulses between S/N 16 and 32 (design review, AR-1).

A candidate's S/N in this choice is its own, not that of its run. The linking test, the delay span and the peak use a point's own trial d, and only the reported trial comes from the runs.

A ridge that moves across trials from one step to the next makes the estimate's own step a choice of noise, so the reported trial is taken over the runs of the steps beside the estimate as well. Beside its estimate point E, each cluster keeps two trials of E's resolution r, the ridge ends RLO and RHI, and every point carries its run ends lo and hi (section `Peak finder`_). A candidate lies beside E when it has resolution r, its round differs from E's by at most 2^r, and its S/N is at least S_E - (S_E >> 5), where S_E is E's S/N. After each point the ridge ends are set as follows, except that an estimate whose S/N is at or above AMP_GATE always takes its own lo and hi as RLO and RHI, and rules 2 and 3 do not apply to it:

1. A new cluster takes the lo and hi of its point.
2. When E is the estimate of a joined cluster, RLO and RHI start from that cluster's. When E is the point, they start from the point's lo and hi, and each joined cluster whose estimate lies beside E lowers RLO to that estimate's own lo and raises RHI to its own hi where those reach further.
3. When E is not the point and the point lies beside E, RLO becomes the lower of RLO and the point's lo, and RHI the higher of RHI and its hi.

In rules 2 and 3 E is always either the point or the estimate of a joined cluster, because an estimate is never below its cluster's peak in resolution and never below the floor of its peak. In rule 2 the estimates of the joined clusters are those held before the point. Rule 2 takes the own run of each estimate beside E, not its ridge ends, so that ridge ends are never handed on from estimate to estimate. A bright wide pulse whose peak climbs along its ridge by less than 1/32 a round would otherwise carry the run ends of its side lobes, many trials away, into the ridge of its final estimate. Each cluster therefore also keeps the lo and hi of its estimate point. The reported trial is the centre trial (section `Peak finder`_) of the run from RLO to RHI around E's own trial d, so a ridge that reaches an end of the trial range reports d. The table below gives the source of every field of the trigger and the record.

=====================================  ==============================================================
Field                                  Source
=====================================  ==============================================================
``trig_snr``, SNR                      the cluster's peak point
``trig_res``, RES                      the estimate point
``trig_trial``, TRIAL                  the cluster's ridge ends RLO and RHI
``trig_width``, WIDTH                  the estimate point's box width
``trig_time``, TIME                    the time of the estimate point's job
EPOCH                                  the estimate point's epoch
T_BEFORE, T_AFTER                      the estimate point's round against the cluster's round span
``trig_beam``, BEAM                    the cluster's beam
DELAY_MIN, DELAY_MAX, MEMBERS, FLAGS   the cluster's members
=====================================  ==============================================================

Note that the S/N therefore comes from another member than the position whenever the estimate is not the peak, and that a cluster which links two events reports the larger S/N of the two with the position of either (design review, ER-6 and AR-3).

A cluster closes when the newest processed round passes its last round by more than LINK_T + 15, where 15 is the x16 resolution's lag in base rounds. The newest processed round is the round index of the latest job end marker, and a configuration marker's job does not advance it. Each closed cluster is counted in CNT_CLUSTERS and sent to the DMA as a record. At each end marker the triggers of held peaks are sent first and then the closed clusters, each group in the order in which the clusters were opened, across every beam. The first end marker of a new epoch belongs to the configuration marker's job, so it switches the clusterer's configuration and retires its tag without advancing the newest processed round. The clusterer takes one point every four cycles through a point FIFO, which backpressures the matched filter when full.

Latency
-------

The bound on trigger latency is 64 rounds from the round that completes the pulse at its widest box. It assumes that the input stays within full rate, which is 16,384 spectra per second for each beam. At 600 MHz that is one round every 36,621 cycles at the chip size, or 8.94 cycles per channel-sample. The test size keeps the same cycles per channel-sample, so its full rate is one round every 2,289 cycles. Within full rate the engine keeps up with every beam and resolution enabled, so in normal operation its job queue does not fill and CNT_STALL stays at zero. The table below gives the budget at the chip's full rate, with M = 16 and TRIG_HOLD = 16.

===========================================  =====================
Stage                                        Rounds, worst case
===========================================  =====================
ingest and normalizer                        1
RFI block and spectrum decisions             17
completing a x16 sample                      15
engine job queue and processing              3
matched filter, peak finder, clusterer       2
trigger hold (TRIG_HOLD)                     16
total                                        54
===========================================  =====================

The first line covers the register stages of the front end. The input stage at the port, the normalizer's pipeline and the RFI stage's buffer reads together delay a sample by a few tens of cycles, against about 4,100 cycles of a round at the chip size.

The clusterer line allows for the round in which every resolution completes a step, once in 16 rounds. Up to N_BEAM x N_RES x N_DM/2 points (10,240 at the chip size) then arrive at four cycles each, which takes 1.12 rounds at 600 MHz.

The hold is counted from the peak point's round by the newest round that the clusterer has processed, so it runs in parallel with the stages behind it only in part. Software that needs a shorter bound lowers TRIG_HOLD or the SK block.

When the input stops, the idle closes of section `Round assembly`_ stand in for the missing rounds from IDLE_ROUNDS round times on, so a pulse in the last rounds before the stop raises its trigger within 54 + IDLE_ROUNDS = 62 round times at full rate of the round that completes it, and its record is written when its cluster closes. IDLE_FILL_MAX covers the largest LINK_T and TRIG_HOLD, so every open cluster closes within one idle stretch.

A source faster than full rate fills the job queue, and so can a long backpressure from the point FIFO at any rate. The block then holds ``s_axis_tready`` low and counts every held cycle with ``s_axis_tvalid`` high in CNT_STALL, as section `Input stream`_ states. No spectrum is dropped, but rounds wait at the input for as long as the source stays ahead, so the latency grows with the backlog and has no bound. The 64-round bound therefore holds only over an interval in which CNT_STALL does not advance.

Plan format
===========

The plan is a list of operations, at most PLAN_DEPTH = 16 x N_DM, written to WIN_PLAN, entry e as two words at WIN_PLAN + 8e (bits 31:0) and WIN_PLAN + 8e + 4 (bits 63:32). Level 0 holds one MOVE per channel, and level i (1 to log2(N_CHAN)) holds the ADDs of that FDMT level. The operations of each level are contiguous and in level order. Every trial 0 to N_DM - 1 is produced exactly once, in ascending order, by the last level. The fields of an entry are given below.

======  ========  ===============================================================
Bits    Field     Meaning
======  ========  ===============================================================
0       KIND      0 MOVE, 1 ADD
1       POP       ADD: take the next level-FIFO value as the current operand
3:2     DST       0 level FIFO, 1 ring, 2 trial
22:4    RD_BASE   ADD: delayed operand's ring base; MOVE: channel CH in bits 13:4
27:23   RD_LEN    ADD: delayed operand's ring length code
37:28   LAG       ADD: delayed operand's lag in steps
56:38   WR_BASE   DST ring: ring base; DST trial: trial index
61:57   WR_LEN    DST ring: ring length code
63:62   -         zero
======  ========  ===============================================================

A ring length code has bit 4 set for 3 x 2^k words and clear for 2^k words, with k in bits 3:0. Every ring holds one value index of one merge and is at least its largest lag plus one, so lengths up to 2^10 and 3 x 2^9 are enough, and longer codes are errors. Rings of one stream lie within its STREAM_WORDS words and do not overlap, and the plan compiler rejects a plan that does not fit. The engine tells a ring apart by its base, so with overlapping rings a read at LAG 0 may return a word's value from before a same-step write of another ring.

The plan header window holds the words below.

===============================  ==========================================================
Address                          Content
===============================  ==========================================================
WIN_PLAN_HDR + 0                 WARMUP, steps of warm-up after blanking (bits 15:0)
WIN_PLAN_HDR + 4 + 4l            LEVEL_END[l], index of the last entry of level l
===============================  ==========================================================

The matched-filter tables are part of the plan bank. SEED[d] is written at WIN_MF_SEED + 4d (unsigned Q24.8 variance). FACTOR[d][w] for width index w (0 to 9) is written at WIN_MF_FACTOR + 64d + 4w (bits 15:0, unsigned Q4.12). The plan compiler computes SEED[d] as the expected trial variance, including the rounding of the zero-DM mean that every channel of a spectrum shares, and FACTOR[d][w] as 1/sqrt(w x c) where c is the variance of the width-w box divided by w times the trial variance, which corrects the box noise for the anti-correlation that zero-DM subtraction leaves in low-DM trials.

Sensitivity reference
=====================

Trial d of a plan with largest delay D stands for the full-band delay x_d = d x D / (N_DM - 1) in samples of its resolution. The exact delay of channel c at that trial is x_d x (f_0^-2 - f_c^-2) / (f_0^-2 - f_(N_CHAN-1)^-2), where f_c is the centre frequency of channel c, and the FDMT approximates it by the integer path delay of the plan.

The detection targets compare the reported S/N with the float64 optimum of the pulse. This is the largest S/N that a float64 model of the same search finds on the same input, over the enabled resolutions, every trial of the loaded plan, the ten box widths and the box end times near the pulse. The table below gives how that model differs from the block. It leaves out the block's own approximations, which are 4-bit requantization, the FDMT path delays, fixed-point normalization and the running noise estimates.

=========================  ==============================================  =================================================================
Step                       Block                                           Float64 model
=========================  ==============================================  =================================================================
normalization              running mean and variance per channel           the true mean and sigma of the input
zero-DM subtraction        Q7.4 mean of the unmasked channels              exact mean of every channel
RFI excision               as configured                                   off
requantization             4 bits at every resolution                      none
resolution r               sums of 2^r spectra, requantized                exact averages of 2^r spectra
dedispersion               path delays of the plan                         exact delay of every channel, rounded to the nearest sample
boxcars                    widths 1 to 32                                  the same ten widths
noise                      running mean and variance, SEED and FACTOR      exact sigma of every box, including the zero-DM correlation
=========================  ==============================================  =================================================================

Trial 0 carries no noise after exact zero-DM subtraction, so the model gives its boxes zero S/N. A matched filter with the exact template of every channel is no reference for a boxcar search, because after zero-DM subtraction a wide pulse at low DM keeps little more than its edges. Its S/N is reported for information only. DM and arrival time are judged against the injected pulse at the resolution r of the reported event. The reported trial must lie within one trial of the pulse's full-band delay expressed in trials of resolution r, or within one sample of delay where a plan spaces its trials closer than a sample. The reported time must lie within 2^r base spectra of the last round of the resolution-r sample that holds the pulse's end.

Registers
=========

Every register is 32 bits at a word-aligned byte address. Accesses with PSTRB other than 4'hF write only the enabled bytes of a register, while window writes need PSTRB = 4'hF and fail with PSLVERR otherwise. An access to an unaligned address or an address outside the map, including window words beyond the sizes of the build, fails with PSLVERR, and a failed write changes nothing. Every transfer completes with one wait state and takes effect in its first access cycle, which is the cycle that the contention rules below refer to. The address is decoded in the setup phase, so ``paddr`` must hold from the setup phase to the end of the transfer, as APB4 requires. A setup phase in the last cycle of reset serves an access in the first cycle after it. An access phase that is not preceded by a setup phase takes a second wait state, in whose first cycle the address is decoded, and then acts as above. Reserved bits read as zero and ignore writes. The access types are RO (read only, writes fail with PSLVERR), RW, S (shadowed RW, section `Configuration`_), W1C (write one to clear), WO (write only, reads as zero) and RC (read, any write clears the whole counter, whatever PSTRB). The table below lists the registers.

=======  ================  ====  ===========  ===================================================================================
Offset   Name              Type  Reset        Fields
=======  ================  ====  ===========  ===================================================================================
0x0000   ID                RO    0x4F465242   identifier
0x0004   PARAMS            RO    build        [7:0] N_BEAM, [15:8] log2 N_CHAN, [23:16] log2 N_DM, [31:24] N_RES
0x0008   STATUS            RO    0            [0] COMMIT_PENDING, [1] PLAN_BANK, [2] MASK_BANK, [7:4] EPOCH, [8+b] LOST of beam b
0x000C   COMMIT            WO    0            [0] GO, [1] PLAN_SWAP, [2] MASK_SWAP
0x0010   BEAM_EN           S     0x0          [N_BEAM-1:0] beam enables
0x0014   RES_EN            S     0x0          [4:0] resolution enables, bit r for x2^r
0x0018   NORM_CTRL         S     0x00000608   [3:0] SHIFT, [11:4] CLIP (Q4.4)
0x001C   NORM_VAR_MIN      S     0x00000100   [23:0] VMIN (Q16.8)
0x0020   REQ_CTRL          S     0x00010180   [15:0] GAIN (Q8.8), [16] ZERO_DM
0x0024   RFI_CTRL          S     0x000060F7   [0] CLIP_EN, [1] SPEC_EN, [2] SK_EN, [7:4] SK_M, [19:8] CHAN_THR (Q7.4)
0x0028   RFI_SPEC          S     0x00010660   [7:0] THR (Q4.4), [11:8] SHIFT, [31:16] VMIN
0x002C   RFI_SK            S     0x18000000   [15:0] SK_LO (Q4.12), [31:16] SK_HI (Q4.12)
0x0030   MF_CTRL           S     0x00400408   [3:0] SHIFT, [11:4] CLIP (Q4.4), [27:16] SETTLE
0x0034   MF_VAR_MIN        S     0x00000100   [31:0] floor of the trial variance (Q24.8)
0x0038   THRESH            S     0x08000600   [15:0] CAND (Q8.8), [31:16] TRIG (Q8.8)
0x003C   CLUSTER_CTRL      S     0x00100820   [7:0] LINK_T, [15:8] LINK_DELAY, [23:16] TRIG_HOLD
0x0040   SPP               S     0x00000001   samples of the sample clock per spectrum
0x0044   TIME_EPOCH_LO     S     0x0          bits 31:0 of TIME_EPOCH
0x0048   TIME_EPOCH_HI     S     0x0          bits 63:32 of TIME_EPOCH
0x0060   IRQ_STATUS        W1C   0x0          latched sources, bit per source
0x0064   IRQ_ENABLE        RW    0x0          enable per source
0x0068   ERR_STATUS        W1C   0x0          [0] PLAN (plan address or level FIFO error)
0x0080   DMA_CTRL          RW    0x0          [0] EN, [11:8] LOG2 (ring entries)
0x0084   DMA_BASE_LO       RW    0x0          ring base bits 31:0
0x0088   DMA_BASE_HI       RW    0x0          ring base bits 63:32
0x008C   DMA_WR_IDX        RO    0x0          [15:0] published write index
0x0090   DMA_RD_IDX        RW    0x0          [15:0] software read index
0x0094   DMA_STATUS        W1C   0x0          [0] ERR (W1C), [1] DRAIN (RO)
0x0100   CNT_*             RC    0x0          counters, index i at 0x100 + 4i
0x0800   WIN_PLAN_HDR      WO    -            plan header, plan bank
0x1000   WIN_CHAN_MASK     WO    -            channel masks, mask bank: beam b, word j at 0x1000 + 4(b x N_CHAN/32 + j)
0x8000   WIN_MF_SEED       WO    -            trial variance seeds, plan bank
0x10000  WIN_MF_FACTOR     WO    -            box noise factors, plan bank
0x20000  WIN_PLAN          WO    -            plan entries, plan bank
=======  ================  ====  ===========  ===================================================================================

The interrupt sources, by bit of IRQ_STATUS and IRQ_ENABLE, are 0 COMMIT_DONE, 1 RECORD, 2 DROP, 3 AXI_ERR, 4 PLAN_ERR, 5 INGEST, 6 EARLY_CLOSE and 7 TRIGGER. ``irq`` is the OR of the enabled, latched sources.

The counters are 32 bits and saturate at 2^32 - 1. A counter counts the cycles in which its event occurs, except CNT_PLAN_ERR, which counts every suppressed access. Their indices are given below.

=====  ================  ===========================================================================
Index  Name              Counts
=====  ================  ===========================================================================
0      CNT_SPECTRA       packets that fill a slot, those of disabled beams included
1      CNT_ROUNDS        rounds emitted
2      CNT_GAP_FILLED    gap spectra emitted for enabled beams
3      CNT_LATE          late and duplicate packets dropped
4      CNT_RESYNC        resynchronizations
5      CNT_LOST          beams marked lost
6      CNT_BAD_PACKET    packets of wrong length or beam number
7      CNT_DISABLED      packets of disabled beams
8      CNT_STALL         input cycles held back by a full job queue
9      CNT_MASKED        samples masked by RFI excision
10     CNT_SPEC_CLIP     spectra flagged by the enabled spectrum clip
11     CNT_JOBS          jobs that carry at least one beam, whether or not their plan copy is loaded
12     CNT_POINTS        points taken by the clusterer
13     CNT_CLUSTERS      clusters closed
14     CNT_EARLY_CLOSE   clusters closed early
15     CNT_TRIGGERS      triggers raised
16     CNT_RECORDS       records published with OKAY
17     CNT_DROPPED       records dropped
18     CNT_AXI_ERR       responses other than OKAY
19     CNT_PLAN_ERR      suppressed plan accesses and FIFO errors
=====  ================  ===========================================================================

Concurrent requests
===================

The table below gives the outcome wherever two requests can meet on one register, address or resource.

=========================================================  ============================================================================
Requests                                                   Outcome
=========================================================  ============================================================================
APB clear of a counter in the cycle it increments          the counter becomes the increment, so no event is lost
W1C of an IRQ_STATUS bit in the cycle its source fires     the bit stays set
W1C of DMA_STATUS.ERR in the cycle of a new error          the response belongs to a burst outstanding at the clear and is discarded
response
commit in the cycle a round closes                         the marker is emitted after that round, which keeps the old epoch
commit while a commit is pending                           PSLVERR, nothing changes
plan window write while a PLAN_SWAP commit is pending      PSLVERR, nothing changes
write to DMA_RD_IDX while a burst is issued                the full test uses the new value from the next cycle
window write in the cycle a commit completes               PSLVERR, the lock ends in the next cycle
ring read of a word written earlier in the same step       the read waits for the write and returns its value
state-memory read and write of one word in one cycle       the read returns the value before that cycle's write
two packets for one slot                                   the first fills it, the second is late
trigger and record of one cluster                          the trigger always comes first
=========================================================  ============================================================================

Errors
======

Every error case has a defined outcome, given in the sections above and summarized in the table below.

==========================================================  ================================================================
Case                                                        Outcome
==========================================================  ================================================================
packet ahead of the open round                              close the round, fill missing beams, CNT_GAP_FILLED
input idle for IDLE_ROUNDS round times                      close the open round and one more per round time, fill, CNT_GAP_FILLED
late or duplicate packet                                    drop, CNT_LATE
large backward or forward step                              resynchronize and blank every stream, CNT_RESYNC, IRQ_INGEST
beam absent for GAP_FILL_MAX rounds                         mark lost, fill, blank until it returns, CNT_LOST, IRQ_INGEST
wrong length or beam number                                 drop to TLAST, slot empty, CNT_BAD_PACKET, IRQ_INGEST
packet of a disabled beam                                   advance rounds, discard, CNT_DISABLED
job queue full                                              hold ``s_axis_tready`` low, CNT_STALL
plan ring outside the stream region, or level FIFO empty    suppress, read zero, ERR_STATUS.PLAN, CNT_PLAN_ERR, IRQ_PLAN_ERR
cluster table full                                          close the oldest early with EARLY, CNT_EARLY_CLOSE
point FIFO full                                             backpressure to the matched filter and the engine
record FIFO or ring full, DMA disabled                      drop the record, CNT_DROPPED, IRQ_DROP
AXI write response not OKAY                                 freeze DMA_WR_IDX, drop until cleared, CNT_AXI_ERR, IRQ_AXI_ERR
unmapped address, write to RO, second commit, locked        PSLVERR
window
==========================================================  ================================================================
