# ----------------------------------------------------------------------------
# search.py: float64 search for false-event expectations
# ----------------------------------------------------------------------------
"""Float64 single-pulse search over raw spectra.

The search follows the block's algorithm without its integer formats: the
raw samples are normalized per channel, the spectrum mean is removed,
resolutions are formed by summing 2^r spectra, every trial sums the channels
along the plan's path delays, and every box is divided by the standard
deviation of its own series over the run. Local maxima over DM at or above
a threshold are clustered with the block's rules, so the count of clusters
is the number of events that an ideal search expects from the same data.
"""
from dataclasses import dataclass

import numpy as np

from .consts import BOX_WIDTHS
from .detect import Clusterer, Point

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

