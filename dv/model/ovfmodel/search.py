# ----------------------------------------------------------------------------
# search.py: float64 searches, pulse optimum and false-event expectation
# ----------------------------------------------------------------------------
"""Float64 single-pulse searches over raw spectra.

pulse_optimum is the sensitivity reference. It runs the block's search in
float64 on the same input: exact normalization with the generator's mean and
sigma, zero-DM subtraction, no RFI excision, resolutions by exact averaging,
every trial of the plan dedispersed along the exact dispersion delays rounded
to the nearest sample of the resolution, the ten boxcars each divided by its
exact noise sigma, and the maximum over resolutions, trials, widths and end
times near the pulse.

snr_planes and count_events give the false-event expectation. They follow
the block's algorithm without its integer formats: the raw samples are
normalized per channel, the spectrum mean is removed, resolutions are formed
by summing 2^r spectra, every trial sums the channels along the plan's path
delays, and every box is divided by the standard deviation of its own series
over the run. Local maxima over DM at or above a threshold are clustered
with the block's rules.
"""
from dataclasses import dataclass

import numpy as np

from .consts import BOX_WIDTHS
from .detect import Clusterer, Point
from .plan import ideal_delays
from .stimulus import MEAN, SIGMA

WIDTHS = np.array(BOX_WIDTHS)


@dataclass
class Crossing:
    beam: int
    res: int
    rnd: int
    trial: int
    box: int
    snr: float


# ============================================================================
# Pulse optimum
# ============================================================================
EVENT_SLACK = 48


def nearest_delays(plan):
    """Exact dispersion delay of every trial and channel, rounded to the nearest sample."""
    return np.floor(ideal_delays(plan) + 0.5).astype(np.int64)


def box_sigmas(delays, zero_dm=True):
    """Noise sigma of every box, [trial, width], for unit white noise per channel-sample.

    Zero-DM subtraction gives channels of one spectrum the covariance -1/n,
    so a box that takes count_k channel-samples from spectrum k has the
    variance sum_k count_k - count_k^2 / n. Trial 0 has none left, and its
    boxes count as zero S/N.
    """
    n_trial, n_chan = delays.shape
    sigmas = np.zeros((n_trial, len(WIDTHS)))
    for trial in range(n_trial):
        for index, width in enumerate(WIDTHS):
            offsets = (delays[trial][None, :] + np.arange(width)[:, None]).ravel()
            counts = np.bincount(offsets - offsets.min()).astype(np.float64)
            cross = counts * counts / n_chan if zero_dm else 0.0
            sigmas[trial, index] = np.sqrt(np.sum(counts - cross))
    return sigmas


def pulse_optimum(raw, plan, pulse, resolutions=(0,), zero_dm=True, slack=EVENT_SLACK):
    """Best float64 S/N of the block's search for one pulse, with its position.

    raw is [round, beam, channel]. Box ends from slack base samples before
    the pulse's last round to slack plus its width after are searched.
    Returns (snr, res, trial, width, end round).
    """
    z = (np.asarray(raw[:, pulse.beam, :], dtype=np.float64) - MEAN) / SIGMA
    if zero_dm:
        z = z - z.mean(axis=1, keepdims=True)
    delays = nearest_delays(plan)
    sigmas = box_sigmas(delays, zero_dm)
    n_trial, n_chan = delays.shape
    channels = np.arange(n_chan)
    first_end = pulse.last_round - slack
    last_end = pulse.last_round + int(np.ceil(pulse.width)) + slack
    best = (0.0, 0, 0, 0, 0)
    for res in resolutions:
        span = 1 << res
        n_steps = z.shape[0] // span
        own = z[:n_steps * span].reshape(n_steps, span, n_chan).sum(axis=1) / np.sqrt(span)
        ends = np.arange(n_steps) * span + span - 1
        steps = np.nonzero((ends >= first_end) & (ends <= last_end))[0]
        if len(steps) == 0:
            continue
        history = int(delays.max()) + int(WIDTHS[-1])
        if steps[0] < history:
            steps = steps[steps >= history]
            if len(steps) == 0:
                continue
        window = np.arange(steps[0] - WIDTHS[-1] + 1, steps[-1] + 1)
        rows = window[None, :, None] - delays[:, None, :]
        series = own[rows, channels[None, None, :]].sum(axis=2)       # [trial, step]
        cumulative = np.concatenate([np.zeros((n_trial, 1)), np.cumsum(series, axis=1)], axis=1)
        last = len(window)
        first = last - len(steps)
        for index, width in enumerate(WIDTHS):
            boxes = cumulative[:, first + 1:last + 1] - cumulative[:, first + 1 - width:last + 1 - width]
            sigma = sigmas[:, index][:, None]
            snr = np.where(sigma > 1e-6, boxes / np.where(sigma > 1e-6, sigma, 1.0), 0.0)
            trial, step = np.unravel_index(np.argmax(snr), snr.shape)
            if snr[trial, step] > best[0]:
                best = (float(snr[trial, step]), res, int(trial), int(width),
                        int(ends[steps[step]]))
    return best


# ============================================================================
# S/N planes
# ============================================================================
def snr_planes(raw, delays, res, first_round):
    """Best S/N and width index per [beam, step, trial] at one resolution.

    raw is [round, beam, channel]. Steps end at rounds R with
    R mod 2^res = 2^res - 1 and R >= first_round.
    """
    data = np.asarray(raw, dtype=np.float64)
    z = (data - data.mean(axis=0)) / data.std(axis=0)
    z -= z.mean(axis=2, keepdims=True)
    span = 1 << res
    n_steps = z.shape[0] // span
    z = z[:n_steps * span].reshape(n_steps, span, *z.shape[1:]).sum(axis=1) / np.sqrt(span)
    n_trial, n_chan = delays.shape
    longest = int(delays.max())
    steps = np.arange(longest, n_steps)
    channels = np.arange(n_chan)

    # dedispersion along the plan's path delays, [beam, step, trial]
    by_beam = z.transpose(1, 0, 2)
    trials = np.zeros((z.shape[1], len(steps), n_trial))
    for trial in range(n_trial):
        rows = steps[:, None] - delays[trial][None, :]
        trials[:, :, trial] = by_beam[:, rows, channels[None, :]].sum(axis=2)

    # boxes normalized by their own spread
    cumulative = np.concatenate([np.zeros((z.shape[1], 1, n_trial)),
                                 np.cumsum(trials, axis=1)], axis=1)
    best = np.zeros_like(trials)
    best_box = np.zeros(trials.shape, dtype=np.int64)
    for index, width in enumerate(WIDTHS):
        box = np.full_like(trials, np.nan)
        box[:, width - 1:] = cumulative[:, width:] - cumulative[:, :-width]
        spread = np.nanstd(box, axis=1, keepdims=True)
        snr = np.where(spread > 1e-9, box / np.where(spread > 1e-9, spread, 1.0), 0.0)
        snr = np.nan_to_num(snr, nan=0.0)
        better = snr > best
        best = np.where(better, snr, best)
        best_box = np.where(better, index, best_box)
    rounds = (steps * span + span - 1)
    keep = rounds >= first_round
    return best[:, keep], best_box[:, keep], rounds[keep]


def crossings(planes, threshold):
    """Local maxima over DM at or above threshold, as Crossings."""
    found = []
    for res, (snr, box, rounds) in planes.items():
        below = np.concatenate([np.zeros_like(snr[..., :1]), snr[..., :-1]], axis=-1)
        above = np.concatenate([snr[..., 1:], np.zeros_like(snr[..., :1])], axis=-1)
        hits = np.argwhere((snr >= threshold) & (snr > below) & (snr >= above))
        for beam, step, trial in hits:
            found.append(Crossing(int(beam), res, int(rounds[step]), int(trial),
                                  int(box[beam, step, trial]), float(snr[beam, step, trial])))
    return found


# ============================================================================
# Events
# ============================================================================
def count_events(found, config, n_beam):
    """Cluster crossings with the block's rules; return the peak of every cluster."""
    clusterer = Clusterer(_Sizes(n_beam))
    by_round = {}
    for crossing in sorted(found, key=lambda c: (c.rnd, c.res, c.beam, c.trial)):
        by_round.setdefault(crossing.rnd, []).append(crossing)
    if by_round:
        for rnd in range(min(by_round), max(by_round) + (1 << 10)):
            for crossing in by_round.get(rnd, ()):
                clusterer.point(Point(beam=crossing.beam, res=crossing.res,
                                      trial=crossing.trial, box=crossing.box,
                                      snr=int(round(crossing.snr * 256)), gap=False,
                                      rnd=crossing.rnd, epoch=0, time=crossing.rnd), config)
            clusterer.end_of_job(rnd, config)
    return clusterer.records


def threshold_for(planes, config, n_beam, target, low=4.0, high=12.0):
    """Threshold (S/N) at which the search expects about target events."""
    for _ in range(24):
        middle = 0.5 * (low + high)
        events = len(count_events(crossings(planes, middle), config, n_beam))
        if events > target:
            low = middle
        else:
            high = middle
    return high


@dataclass(frozen=True)
class _Sizes:
    n_beam: int

