# ----------------------------------------------------------------------------
# detect.py: matched filter, peak finder, clusterer and sensitivity
# ----------------------------------------------------------------------------
"""Detection models.

MatchedFilter, PeakFinder and Clusterer are bit-exact to the Processing
section of the specification and work on one TrialBlock (one beam of one
job) at a time. Sensitivity is a float64 model of the best S/N that a
pulse can give after zero-DM subtraction.
"""
from dataclasses import dataclass, field

import numpy as np

from .consts import BOX_MAX, BOX_WIDTHS, HIST_DEPTH, N_RES, P, R
from .frontend import round_away, rsqrt, sat

WIDTHS = np.array(BOX_WIDTHS, dtype=np.int64)
FLAG_GAP = 1 << P["REC_FLAG_GAP"]
FLAG_EARLY = 1 << P["REC_FLAG_EARLY"]
FLAG_TRIGGERED = 1 << P["REC_FLAG_TRIGGERED"]
RES_LAG = (1 << (N_RES - 1)) - 1
EST_SHIFT = P["EST_SHIFT"]
RUN_SHIFT = P["RUN_SHIFT"]
RUN_REACH = P["RUN_REACH"]
AMP_MAX = (1 << P["AMP_W"]) - 1
AMP_SHIFT = P["AMP_SHIFT"]
AMP_GATE = P["AMP_GATE"]


# ============================================================================
# Matched filter
# ============================================================================
@dataclass
class MfOutput:
    snr: np.ndarray        # best S/N per trial, Q8.8
    box: np.ndarray        # width index of the best box
    live: bool
    seeded_steps: int
    previous: np.ndarray = None    # S/N per trial at the stream's previous step, zero if not live
    amp: np.ndarray = None         # best product per trial without the measured noise


class MatchedFilter:
    """History, statistics and box S/N of every stream."""

    def __init__(self, sizes, seed=3):
        self.sizes = sizes
        rng = np.random.default_rng(seed)
        half = 1 << (sizes.state_w - 1)
        shape = (sizes.n_beam, N_RES, sizes.n_dm)
        self.hist = rng.integers(-half, half, size=shape + (HIST_DEPTH,))
        self.mean = np.zeros(shape, dtype=np.int64)
        self.var = np.zeros(shape, dtype=np.int64)
        self.hold = np.zeros(shape, dtype=np.int64)
        self.since_seed = np.full(shape[:2], -1, dtype=np.int64)
        self.last_snr = np.zeros(shape, dtype=np.int64)
        self.last_live = np.zeros(shape[:2], dtype=bool)

    def sleep_beam(self, beam, rng=None):
        rng = rng or np.random.default_rng(beam)
        half = 1 << (self.sizes.state_w - 1)
        self.hist[beam] = rng.integers(-half, half, size=self.hist[beam].shape)

    def process(self, block, config, seeds, factors):
        """Box S/N of one TrialBlock; updates the stream's history and statistics."""
        beam, res = block.beam, block.res
        values = np.zeros(self.sizes.n_dm, dtype=np.int64)
        values[block.trials] = block.values
        if not block.warm:
            self.since_seed[beam, res] = -1
        elif self.since_seed[beam, res] < 0:
            self.since_seed[beam, res] = 0
            self.mean[beam, res] = 0
            self.var[beam, res] = np.asarray(seeds, dtype=np.int64)
            self.hold[beam, res] = 0
        else:
            self.since_seed[beam, res] += 1
        since = int(self.since_seed[beam, res])
        hist = self.hist[beam, res]                      # [trial, 31], column 0 newest
        mean = self.mean[beam, res]
        var = self.var[beam, res]

        # box sums, incoming value first
        window = np.concatenate([values[:, None], hist], axis=1)
        cumulative = np.cumsum(window, axis=1)
        boxes = cumulative[:, WIDTHS - 1]                 # [trial, width]

        # S/N from the statistics before this step's update
        y, k = rsqrt(var)
        factor = np.asarray(factors, dtype=np.int64)
        num = (boxes << 8) - WIDTHS[None, :] * mean[:, None]
        products = np.maximum(num, 0) * factor
        best = np.argmax(products, axis=1)
        peak = products[np.arange(len(best)), best]
        snr = sat((peak * y) >> (23 + k), 0, 65535)
        amp = np.minimum(peak >> AMP_SHIFT, AMP_MAX)

        # statistics from the departing value, held off around crossings
        if since >= HIST_DEPTH:
            shift = config.reg_field("MF_CTRL", R["MF_SHIFT_LSB"], 4)
            clip = config.reg_field("MF_CTRL", R["MF_CLIP_LSB"], 8)
            vmin = config.regs["MF_VAR_MIN"]
            cand = config.reg_field("THRESH", R["THR_CAND_LSB"], 16)
            hold = self.hold[beam, res]
            hot = snr >= cand
            take = (hold == 0) & ~hot
            leaving = hist[:, HIST_DEPTH - 1]
            sigma = (var * y) >> (11 + k)
            limit = (clip * sigma) >> 4
            diff = sat((leaving << 8) - mean, -limit, limit)
            new_mean = mean + round_away(diff, shift)
            new_var = np.clip(var + ((((diff * diff) >> 8) - var) >> shift), vmin, (1 << 32) - 1)
            self.mean[beam, res] = np.where(take, new_mean, mean)
            self.var[beam, res] = np.where(take, new_var, var)
            self.hold[beam, res] = np.where(hot, BOX_MAX, np.maximum(hold - 1, 0))

        self.hist[beam, res] = np.concatenate([values[:, None], hist[:, :-1]], axis=1)
        settle = config.reg_field("MF_CTRL", R["MF_SETTLE_LSB"], 12)
        live = block.warm and since >= BOX_MAX + settle
        previous = self.last_snr[beam, res].copy() if self.last_live[beam, res] else \
            np.zeros(self.sizes.n_dm, dtype=np.int64)
        self.last_snr[beam, res] = snr
        self.last_live[beam, res] = live
        return MfOutput(snr=snr, box=best, live=live, seeded_steps=since, previous=previous,
                        amp=amp)


# ============================================================================
# Peak finder
# ============================================================================
@dataclass
class Point:
    beam: int
    res: int
    trial: int
    box: int
    snr: int
    gap: bool
    rnd: int
    epoch: int
    time: int
    centre: int = None
    run_lo: int = None
    run_hi: int = None
    amp: int = 0

    # points of the float64 search carry no run and no amplitude

    def __post_init__(self):
        if self.centre is None:
            self.centre = self.trial
        if self.run_lo is None:
            self.run_lo = self.trial
        if self.run_hi is None:
            self.run_hi = self.trial

    @property
    def width(self):
        return int(BOX_WIDTHS[self.box])

    @property
    def delay(self):
        return self.trial << self.res

    @property
    def span(self):
        """Box length in base rounds."""
        return self.width << self.res


def find_peaks(block, mf, config, time=0):
    """Points of one TrialBlock: local maxima over DM at or above THRESH.CAND."""
    if not mf.live:
        return []
    cand = config.reg_field("THRESH", R["THR_CAND_LSB"], 16)
    snr = mf.snr
    below = np.concatenate([[0], snr[:-1]])
    above = np.concatenate([snr[1:], [0]])
    previous = mf.previous if mf.previous is not None else np.zeros_like(snr)
    hits = np.nonzero((snr >= cand) & (snr > below) & (snr >= above) & (snr >= previous))[0]
    amp = mf.amp if mf.amp is not None else np.zeros_like(snr)
    points = []
    for trial in hits:
        width = int(BOX_WIDTHS[mf.box[trial]])
        gap = block.since_gap <= trial + width - 1
        # a bright point's run follows the amplitude, free of each trial's own noise estimate
        low, high = run_ends(amp if snr[trial] >= AMP_GATE else snr, int(trial))
        points.append(Point(beam=block.beam, res=block.res, trial=int(trial),
                            box=int(mf.box[trial]), snr=int(snr[trial]), gap=bool(gap),
                            rnd=block.rnd, epoch=block.epoch, time=time,
                            centre=middle_trial(low, high, len(snr) - 1, int(trial)),
                            run_lo=low, run_hi=high, amp=int(amp[trial])))
    return points


def run_ends(values, trial):
    """First and last trial of the run within 2^-RUN_SHIFT of the point's value."""
    floor = values[trial] - (values[trial] >> RUN_SHIFT)
    last = len(values) - 1
    low = high = trial
    while low > 0 and trial - low < RUN_REACH and values[low - 1] >= floor:
        low -= 1
    while high < last and high - trial < RUN_REACH and values[high + 1] >= floor:
        high += 1
    return low, high


def middle_trial(low, high, last, own):
    """Middle of a run or ridge around trial own, which is kept where it reaches a range end."""
    if low == 0 or high == last:
        return own
    return (low + high) >> 1


# ============================================================================
# Clusterer
# ============================================================================
@dataclass
class Cluster:
    order: int
    first: int
    last: int
    delay_min: int
    delay_max: int
    peak: Point
    est: Point
    members: int = 1
    gap: bool = False
    triggered: bool = False
    early: bool = False
    follower: bool = False
    ridge_lo: int = 0
    ridge_hi: int = 0
    widest: int = 1


@dataclass
class Trigger:
    beam: int
    res: int
    trial: int
    width: int
    snr: int
    time: int
    rnd: int
    peak_time: int = 0


@dataclass
class Record:
    time: int
    snr: int
    trial: int
    res: int
    width: int
    beam: int
    flags: int
    delay_min: int
    delay_max: int
    t_before: int
    t_after: int
    members: int
    epoch: int
    seq: int = 0

    def words(self):
        return [
            self.time & ((1 << 64) - 1),
            self.snr | (self.trial << 16) | (self.res << 32) | (self.width << 40)
            | (self.beam << 48) | (self.flags << 56),
            self.delay_min | (self.delay_max << 16) | (min(self.t_before, 0xFFFF) << 32)
            | (min(self.t_after, 0xFFFF) << 48),
            min(self.members, 0xFFFFFFFF) | (self.epoch << 32) | ((self.seq & 0xFFFF) << 48),
        ]

    @classmethod
    def from_words(cls, words):
        w0, w1, w2, w3 = words
        return cls(time=w0, snr=w1 & 0xFFFF, trial=(w1 >> 16) & 0xFFFF, res=(w1 >> 32) & 0xFF,
                   width=(w1 >> 40) & 0xFF, beam=(w1 >> 48) & 0xFF, flags=(w1 >> 56) & 0xFF,
                   delay_min=w2 & 0xFFFF, delay_max=(w2 >> 16) & 0xFFFF,
                   t_before=(w2 >> 32) & 0xFFFF, t_after=(w2 >> 48) & 0xFFFF,
                   members=w3 & 0xFFFFFFFF, epoch=(w3 >> 32) & 0xFF, seq=(w3 >> 48) & 0xFFFF)


class Clusterer:
    """Friends-of-friends clusters per beam, trigger hold and records."""

    def __init__(self, sizes):
        self.sizes = sizes
        # The float search's sizes give no trial count. Its points carry no run, so the
        # top end of the range changes none of its reported trials.
        self.last_trial = getattr(sizes, "n_dm", 0) - 1
        self.slots = [[] for _ in range(sizes.n_beam)]
        self.newest = None
        self.order = 0
        self.record_seq = 0
        self.triggers = []
        self.records = []
        self.counts = {"POINTS": 0, "CLUSTERS": 0, "EARLY_CLOSE": 0, "TRIGGERS": 0}

    def point(self, point, config):
        link_t = config.reg_field("CLUSTER_CTRL", R["CLU_LINK_T_LSB"], 8)
        link_d = config.reg_field("CLUSTER_CTRL", R["CLU_LINK_DM_LSB"], 8)
        self.counts["POINTS"] += 1
        table = self.slots[point.beam]
        rnd, delay, span = point.rnd, point.delay, point.span
        # The narrower box of point and cluster widens the delay window, so only a wide
        # point and a wide cluster link across a wide delay gap. The window also grows
        # upwards by the rounds since the last member.
        near = [c for c in table
                if c.first - link_t <= rnd <= c.last + link_t
                and c.delay_min - link_d - min(span, c.widest) <= delay
                <= c.delay_max + link_d + min(span, c.widest) + max(0, rnd - c.last)]

        # a box that starts after a triggered peak could have reached holds a later event
        start = rnd - span + 1
        late = any(c.triggered and start > c.peak.rnd + max(0, delay - c.peak.delay)
                   for c in near)
        waiting = [c for c in near if not c.triggered]
        fired = [c for c in near if c.triggered
                 and start <= c.peak.rnd + max(0, delay - c.peak.delay)]
        joined = list(waiting)
        if fired and not any(c.follower for c in waiting):
            joined.append(min(fired, key=lambda c: c.order))
        joined.sort(key=lambda c: c.order)

        if not joined:
            if len(table) >= P["CLUSTER_SLOTS"]:
                oldest = min(table, key=lambda c: (c.first, c.order))
                oldest.early = True
                self.counts["EARLY_CLOSE"] += 1
                self._close(oldest, config)
            table.append(Cluster(order=self.order, first=rnd, last=rnd, delay_min=delay,
                                 delay_max=delay, peak=point, est=point, gap=point.gap,
                                 follower=late, ridge_lo=point.run_lo,
                                 ridge_hi=point.run_hi, widest=span))
            self.order += 1
            return
        ridges = [(c.est, c.ridge_lo, c.ridge_hi) for c in joined]
        keep = min(joined, key=lambda c: c.order)
        for other in joined:
            if other is keep:
                continue
            keep.first = min(keep.first, other.first)
            keep.last = max(keep.last, other.last)
            keep.delay_min = min(keep.delay_min, other.delay_min)
            keep.delay_max = max(keep.delay_max, other.delay_max)
            keep.members += other.members
            keep.gap |= other.gap
            keep.triggered |= other.triggered
            keep.follower |= other.follower
            keep.widest = max(keep.widest, other.widest)
            if other.peak.snr > keep.peak.snr or (
                    other.peak.snr == keep.peak.snr and _earlier(other.peak, keep.peak)):
                keep.peak = other.peak
            table.remove(other)
        keep.first = min(keep.first, rnd)
        keep.last = max(keep.last, rnd)
        keep.delay_min = min(keep.delay_min, delay)
        keep.delay_max = max(keep.delay_max, delay)
        keep.members += 1
        keep.gap |= point.gap
        keep.follower |= late
        keep.widest = max(keep.widest, span)
        if point.snr > keep.peak.snr:
            keep.peak = point
        keep.est = _estimate(keep.peak, [est for est, _, _ in ridges] + [point])
        keep.ridge_lo, keep.ridge_hi = _ridge(keep.est, ridges, point)

    def end_of_job(self, rnd, config):
        """Job end marker: advance the newest round, trigger held peaks, close old clusters."""
        link_t = config.reg_field("CLUSTER_CTRL", R["CLU_LINK_T_LSB"], 8)
        hold = config.reg_field("CLUSTER_CTRL", R["CLU_HOLD_LSB"], 8)
        self.newest = rnd if self.newest is None else max(self.newest, rnd)
        opened = sorted((c for table in self.slots for c in table), key=lambda c: c.order)
        for cluster in opened:
            if self.newest - cluster.peak.rnd >= hold:
                self._trigger(cluster, config)

        # clusters of every beam leave in the order they were opened
        for cluster in opened:
            if self.newest - cluster.last > link_t + RES_LAG:
                self._close(cluster, config)

    def _trigger(self, cluster, config):
        thresh = config.reg_field("THRESH", R["THR_TRIG_LSB"], 16)
        if cluster.triggered or cluster.peak.snr < thresh:
            return
        cluster.triggered = True
        est = cluster.est
        self.counts["TRIGGERS"] += 1
        self.triggers.append(Trigger(beam=est.beam, res=est.res, trial=self._trial(cluster),
                                     width=est.width, snr=cluster.peak.snr, time=est.time,
                                     rnd=est.rnd, peak_time=cluster.peak.time))

    def _close(self, cluster, config):
        self._trigger(cluster, config)
        self.slots[cluster.peak.beam].remove(cluster)
        est = cluster.est
        flags = ((FLAG_GAP if cluster.gap else 0) | (FLAG_EARLY if cluster.early else 0)
                 | (FLAG_TRIGGERED if cluster.triggered else 0))
        self.records.append(Record(
            time=est.time, snr=cluster.peak.snr, trial=self._trial(cluster), res=est.res,
            width=est.width, beam=est.beam, flags=flags, delay_min=cluster.delay_min,
            delay_max=cluster.delay_max, t_before=est.rnd - cluster.first,
            t_after=cluster.last - est.rnd, members=cluster.members, epoch=est.epoch,
            seq=self.record_seq))
        self.record_seq = (self.record_seq + 1) & 0xFFFF
        self.counts["CLUSTERS"] += 1

    def _trial(self, cluster):
        return middle_trial(cluster.ridge_lo, cluster.ridge_hi, self.last_trial,
                            cluster.est.trial)


def _earlier(first, second):
    return (first.rnd, first.res) < (second.rnd, second.res)


def _estimate(peak, candidates):
    """The coarsest-resolution candidate within the margin of the peak's S/N.

    The peak is taken first and every later candidate only when strictly
    better on (resolution, rank), so ties keep the earlier one. Within one
    resolution two points at or above AMP_GATE are ranked by amplitude and
    any other pair by S/N.
    """
    floor = peak.snr - (peak.snr >> EST_SHIFT)
    best = peak
    for candidate in candidates:
        if candidate.snr >= floor and _ahead(candidate, best):
            best = candidate
    return best


def _ahead(candidate, best):
    if candidate.res != best.res:
        return candidate.res > best.res
    if candidate.snr >= AMP_GATE and best.snr >= AMP_GATE:
        return candidate.amp > best.amp
    return candidate.snr > best.snr


def _beside(candidate, est):
    """Same resolution, within one of its samples and 2^-5 of the estimate's S/N."""
    return (candidate.res == est.res and abs(candidate.rnd - est.rnd) <= 1 << est.res
            and candidate.snr >= est.snr - (est.snr >> 5))


def _ridge(est, ridges, point):
    """Ridge ends of the new estimate from (estimate, RLO, RHI) of each joined cluster.

    A new estimate point takes the own runs of the joined estimates beside it,
    not their ridge ends, so that ends are never handed on from estimate to
    estimate. A bright estimate keeps its own run alone.
    """
    if est.snr >= AMP_GATE:
        return est.run_lo, est.run_hi
    if est is point:
        low, high = point.run_lo, point.run_hi
        for joined_est, _, _ in ridges:
            if _beside(joined_est, est):
                low = min(low, joined_est.run_lo)
                high = max(high, joined_est.run_hi)
        return low, high
    owner = [(low, high) for joined_est, low, high in ridges if joined_est is est]
    if not owner:
        raise AssertionError("estimate is neither the point nor a joined cluster's estimate")
    low, high = owner[0]
    if _beside(point, est):
        low = min(low, point.run_lo)
        high = max(high, point.run_hi)
    return low, high


# ============================================================================
# Sensitivity (float64)
# ============================================================================
def pulse_signal(freqs, dm_delay, width, t_end, amplitude, n_time):
    """Noise-free pulse in sigma units, [time, channel].

    The top-hat pulse of the given width (base samples) ends at t_end
    (fractional, base samples) at the lowest channel and arrives dm_delay
    samples earlier at the highest one, with the inverse-square law.
    """
    inv_sq = np.asarray(freqs, dtype=np.float64) ** -2.0
    shape = (inv_sq[0] - inv_sq) / (inv_sq[0] - inv_sq[-1])
    ends = t_end - dm_delay * shape
    starts = ends - width
    grid = np.arange(n_time, dtype=np.float64)
    lo = np.maximum(grid[:, None], starts[None, :])
    hi = np.minimum(grid[:, None] + 1.0, ends[None, :])
    return amplitude * np.clip(hi - lo, 0.0, None)


def optimum_snr(signal, zero_dm=True):
    """Matched-filter S/N of a pulse in unit white noise after zero-DM subtraction."""
    s = np.asarray(signal, dtype=np.float64)
    if zero_dm:
        s = s - s.mean(axis=1, keepdims=True)
    return float(np.sqrt(np.sum(s * s)))


def amplitude_for(freqs, dm_delay, width, snr, zero_dm=True, t_end=200.5):
    """Amplitude that gives the requested optimum S/N."""
    n_time = int(t_end + 2)
    unit = pulse_signal(freqs, dm_delay, width, t_end, 1.0, n_time)
    return snr / optimum_snr(unit, zero_dm)
