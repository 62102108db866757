# ----------------------------------------------------------------------------
# loss.py: S/N loss of each approximation of the block
# ----------------------------------------------------------------------------
"""The block's search on one beam with any of its approximations replaced.

stream_planes runs normalizer, RFI, requantizer, decimator, dedispersion
and matched filter on the raw samples of one beam, and returns the S/N of
every live step and trial. Each name in STAGES, when given in exact, swaps
one approximation for its exact float counterpart:

=========  ============================================  ================================
Name       Block                                         Exact
=========  ============================================  ================================
norm       running mean and variance, Q7.4 z             the generator's mean and sigma
rfi        channel clip                                  off
zero_dm    zero-DM mean rounded to Q7.4                  exact channel mean
requant    4-bit requantization                          no rounding or clamp
decimate   requantized sum of 2^r samples                sum / sqrt(2^r)
delays     path delays of the plan                       nearest-sample exact delays
mf_stats   running mean and variance, hold-off, SEED     true mean and variance per trial
precision  rsqrt, Q4.12 FACTOR, floor shifts, Q8.8 S/N   float
box_sigma  trial variance times the FACTOR noise model   true spread of every box
=========  ============================================  ================================

With every stage at its block setting the S/N equals the bit-exact
matched filter (test_loss.py). True statistics and box spreads are measured
on noise alone through the same chain. carry=True carries each rounding
error of the requantizer and the decimator into the next channel, which is
a candidate change of the block, not its current arithmetic.
"""
import numpy as np

from .consts import BOX_MAX, BOX_WIDTHS, HIST_DEPTH, R, Sizes
from .frontend import (RECIP, RES_GAIN, RES_SHIFT, Normalizer, Spectrum, field_of, round_away,
                       rsqrt)
from .plan import ZERO_DM_STEPS, box_variances
from .search import nearest_delays, pulse_optimum
from .stimulus import MEAN, SIGMA, make_spectra

STAGES = ("norm", "rfi", "zero_dm", "requant", "decimate", "delays", "mf_stats", "precision",
          "box_sigma")
UPSTREAM = frozenset(("norm", "rfi", "zero_dm", "requant", "decimate", "delays"))
WIDTHS = np.array(BOX_WIDTHS, dtype=np.int64)
NOISE_VAR = 2.25
NOISE_ROUNDS = 1 << 13


def _rnd(values, shift):
    """rnd() of the specification, for integer or float arrays."""
    values = np.asarray(values)
    if values.dtype.kind in "iu":
        return round_away(values, shift)
    return np.sign(values) * np.floor(np.abs(values) / (1 << shift) + 0.5)


def _floor_shift(values, shift, exact):
    values = np.asarray(values)
    if exact:
        return values / float(1 << shift)
    if values.dtype.kind in "iu":
        return values >> shift
    return np.floor(values / float(1 << shift))


# ============================================================================
# Front end
# ============================================================================
def normalize(raw, config, exact=False):
    """z in Q7.4 units, [round, channel], for one beam blanked at round 0."""
    if exact:
        return (np.asarray(raw, dtype=np.float64) - MEAN) / SIGMA * 16.0
    norm = Normalizer(Sizes(n_beam=1, n_chan=raw.shape[1]))
    out = np.zeros(raw.shape, dtype=np.int64)
    for index, row in enumerate(raw):
        spectrum = Spectrum(0, np.asarray(row, dtype=np.int64), gap=False, blank=index == 0,
                            epoch=0, seq=index)
        out[index] = norm.process(spectrum, config)
    return out


def excise(z, config, exact=False):
    """Mask of the channel clip; the other RFI rules must be off."""
    ctrl = config.regs["RFI_CTRL"]
    if field_of(ctrl, R["RFI_SPEC_EN"], 1) or field_of(ctrl, R["RFI_SK_EN"], 1) \
            or config.masks is not None:
        raise ValueError("only the channel clip is modelled")
    if exact or not field_of(ctrl, R["RFI_CLIP_EN"], 1):
        return np.zeros(z.shape, dtype=bool)
    return np.abs(z) > field_of(ctrl, R["RFI_CHAN_THR_LSB"], 12)


def _carried(values, shift):
    """sat(rnd(v, shift), -8, 7) along channels, each carrying the last one's rounding error."""
    out = np.zeros(values.shape, dtype=np.int64)
    carry = np.zeros(values.shape[0])
    half = 1 << (shift - 1)
    for channel in range(values.shape[1]):
        wanted = values[:, channel] + carry
        out[:, channel] = np.clip(_rnd(wanted, shift), -8, 7)
        carry = np.clip(wanted - out[:, channel] * float(1 << shift), -half, half)
    return out


def requantize(z, mask, config, exact=False, exact_mean=False, carry=False):
    """Requantized samples, [round, channel]."""
    gain = config.reg_field("REQ_CTRL", R["REQ_GAIN_LSB"], 16)
    zero_dm = config.reg_field("REQ_CTRL", R["REQ_ZERO_DM"], 1)
    keep = ~mask
    count = keep.sum(axis=1)
    total = np.where(keep, z, 0).sum(axis=1)
    if exact_mean:
        m0 = total / np.maximum(count, 1)
    else:
        m0 = _rnd(total * np.array(RECIP)[count], 16)
    m0 = np.where((count > 0) & bool(zero_dm), m0, 0)
    if exact:
        q = (z - m0[:, None]) * gain / 4096.0
    elif carry:
        q = _carried(np.where(keep, (z - m0[:, None]) * gain, 0), 12)
    else:
        q = np.clip(_rnd((z - m0[:, None]) * gain, 12), -8, 7)
    return np.where(keep, q, 0)


def decimate(q, res, exact=False, carry=False):
    """Samples of resolution res, [step, channel], step t ending at round t 2^res + 2^res - 1."""
    span = 1 << res
    steps = q.shape[0] // span
    summed = q[:steps * span].reshape(steps, span, q.shape[1]).sum(axis=1)
    if exact:
        return summed / np.sqrt(span)
    if carry and res > 0:
        return _carried(summed * RES_GAIN[res], RES_SHIFT[res])
    return np.clip(_rnd(summed * RES_GAIN[res], RES_SHIFT[res]), -8, 7)


def dedisperse(samples, delays):
    """Trial series [step, trial]; steps before the largest delay are zero."""
    n_steps, n_chan = samples.shape
    out = np.zeros((n_steps, delays.shape[0]), dtype=samples.dtype)
    first = int(delays.max())
    steps = np.arange(first, n_steps)
    channels = np.arange(n_chan)
    for trial, row in enumerate(delays):
        out[first:, trial] = samples[steps[:, None] - row[None, :], channels[None, :]].sum(axis=1)
    return out


# ============================================================================
# Matched filter
# ============================================================================
def exact_factors(delays):
    """FACTOR of every trial and width before rounding to Q4.12."""
    rows = []
    for row in delays:
        var = box_variances(row, NOISE_VAR, True, common_var=NOISE_VAR / ZERO_DM_STEPS)
        rows.append([4096.0 * np.sqrt(var[0] / v) if v > 0 else 0.0 for v in var])
    return np.array(rows)


def matched_filter(series, plan, config, first_warm, truth=None, exact=frozenset()):
    """S/N in S/N units of every step and trial, and the live steps.

    series is [step, trial] and the stream is seeded at step first_warm.
    truth is (mean, variance, box variance) of the trials on noise alone,
    which the mf_stats and box_sigma substitutes use.
    """
    precise = "precision" in exact
    n_steps, n_dm = series.shape
    cumulative = np.concatenate([np.zeros((1, n_dm)), np.cumsum(series, axis=0)])
    boxes = np.zeros((n_steps, n_dm, len(WIDTHS)))
    for index, width in enumerate(WIDTHS):
        boxes[width - 1:, :, index] = cumulative[width:] - cumulative[:-width]
    shift = config.reg_field("MF_CTRL", R["MF_SHIFT_LSB"], 4)
    clip = config.reg_field("MF_CTRL", R["MF_CLIP_LSB"], 8)
    settle = config.reg_field("MF_CTRL", R["MF_SETTLE_LSB"], 12)
    vmin = config.regs["MF_VAR_MIN"]
    cand = config.reg_field("THRESH", R["THR_CAND_LSB"], 16) / 256.0
    if precise:
        factor = exact_factors(plan.delays)
    else:
        factor = np.array(plan.factor, dtype=np.int64)

    snr = np.zeros((n_steps, n_dm))
    live = np.zeros(n_steps, dtype=bool)
    live[first_warm + BOX_MAX + settle:] = True
    if "box_sigma" in exact:
        true_mean, _, box_var = truth
        centred = boxes - WIDTHS[None, None, :] * true_mean[None, :, None]
        spread = np.sqrt(np.maximum(box_var, 0.0))
        snr[first_warm:] = (centred / np.where(spread > 0, spread, np.inf)[None]).max(axis=2)[
            first_warm:]
        return snr, live

    mean = np.zeros(n_dm)
    var = np.array(plan.seed, dtype=np.float64 if precise else np.int64)
    if "mf_stats" in exact:
        mean = truth[0] * 256.0
        var = truth[1] * 256.0 if precise else np.maximum(np.floor(truth[1] * 256.0), 1).astype(
            np.int64)
    hold = np.zeros(n_dm, dtype=np.int64)
    for step in range(first_warm, n_steps):
        since = step - first_warm
        num = boxes[step] * 256.0 - WIDTHS[None, :] * mean[:, None]
        if precise:
            scale = 1.0 / np.sqrt(np.maximum(var, 1e-12))
            values = num * factor / 4096.0 * scale[:, None] * 16.0 / 256.0
            sigma = np.sqrt(var) * 16.0
        else:
            y, k = rsqrt(var)
            products = np.maximum(num, 0) * factor
            values = np.clip(np.floor(products * y[:, None] / np.exp2(23 + k)[:, None]), 0,
                             65535) / 256.0
            sigma = (var * y) >> (11 + k)
        snr[step] = values.max(axis=1)
        if "mf_stats" in exact or since < HIST_DEPTH:
            continue
        hot = snr[step] >= cand
        take = (hold == 0) & ~hot
        leaving = series[step - HIST_DEPTH]
        limit = _floor_shift(clip * sigma, 4, precise)
        diff = np.clip(leaving * 256.0 - mean, -limit, limit)
        new_mean = mean + (diff / (1 << shift) if precise else _rnd(diff, shift))
        spread = diff * diff / 256.0 if precise else np.floor(diff * diff / 256.0)
        new_var = var + _floor_shift(spread - var, shift, precise)
        if not precise:
            new_var = new_var.astype(np.int64)
        new_var = np.clip(new_var, vmin, (1 << 32) - 1)
        mean = np.where(take, new_mean, mean)
        var = np.where(take, new_var, var)
        hold = np.where(hot, BOX_MAX, np.maximum(hold - 1, 0))
    return snr, live


def trial_statistics(series):
    """Mean, variance and box variance [trial, width] of trial series on noise.

    The box variance comes from the autocovariance of each series, which
    estimates it far more closely than the spread of the boxes themselves.
    """
    centred = series - series.mean(axis=0)
    n_steps = len(series)
    lags = np.array([np.mean(centred[lag:] * centred[:n_steps - lag], axis=0)
                     for lag in range(BOX_MAX)])
    box_var = np.zeros((series.shape[1], len(WIDTHS)))
    for index, width in enumerate(WIDTHS):
        weights = np.array([width] + [2 * (width - lag) for lag in range(1, width)], dtype=float)
        box_var[:, index] = weights @ lags[:width]
    return series.mean(axis=0), lags[0], box_var


# ============================================================================
# Whole search
# ============================================================================
def _series(raw, plan, config, res, exact, carry=False):
    z = normalize(raw, config, "norm" in exact)
    mask = excise(z, config, "rfi" in exact)
    q = requantize(z, mask, config, "requant" in exact, "zero_dm" in exact, carry)
    delays = nearest_delays(plan) if "delays" in exact else plan.delays
    samples = decimate(q, res, "decimate" in exact or "requant" in exact and res == 0, carry)
    return dedisperse(samples, delays)


def stream_planes(raw, plan, config, resolutions, exact=frozenset(), noise=None, cache=None,
                  carry=False):
    """S/N planes of one beam: res -> (snr [step, trial], live [step], end round [step]).

    raw is [round, channel] from the round of the beam's blank. noise is
    [round, channel] of noise alone, through which the same chain measures
    the true trial statistics for the mf_stats and box_sigma substitutes.
    """
    unknown = set(exact) - set(STAGES)
    if unknown:
        raise ValueError(f"unknown stages {sorted(unknown)}")
    planes = {}
    for res in resolutions:
        span = 1 << res
        series = _series(raw, plan, config, res, exact, carry)
        truth = None
        if {"mf_stats", "box_sigma"} & set(exact):
            key = (res, frozenset(exact) & UPSTREAM)
            if cache is None or key not in cache:
                settled = _series(noise, plan, config, res, exact, carry)[plan.warmup + BOX_MAX:]
                truth = trial_statistics(settled)
                if cache is not None:
                    cache[key] = truth
            truth = cache[key] if cache is not None else truth
        snr, live = matched_filter(series, plan, config, plan.warmup, truth, exact)
        planes[res] = (snr, live, np.arange(series.shape[0]) * span + span - 1)
    return planes


def pulse_snr(planes, pulse, slack=48):
    """Best live S/N of the planes over the box ends that pulse_optimum searches."""
    first_end = pulse.last_round - slack
    last_end = pulse.last_round + int(np.ceil(pulse.width)) + slack
    best = 0.0
    for snr, live, ends in planes.values():
        window = live & (ends >= first_end) & (ends <= last_end)
        if window.any():
            best = max(best, float(snr[window].max()))
    return best


def attribute(raw, plan, config, pulses, resolutions, settings, judged=None, noise_seed=99,
              carry=False):
    """Ratio to the float64 optimum of every judged pulse under every setting.

    raw is [round, beam, channel], settings maps a label to a set of exact
    stages. Returns (optimum per pulse, {label: ratio per pulse}).
    """
    judged = range(len(pulses)) if judged is None else judged
    optimum = {index: pulse_optimum(raw, plan, pulses[index], resolutions)[0]
               for index in judged}
    beams = sorted({pulses[index].beam for index in judged})
    noise = make_spectra(NOISE_ROUNDS, 1, plan.freqs, seed=noise_seed)[:, 0, :]
    ratios = {label: {} for label in settings}
    cache = {}
    for beam in beams:
        for label, exact in settings.items():
            planes = stream_planes(raw[:, beam, :], plan, config, resolutions,
                                   frozenset(exact), noise, cache, carry)
            for index in judged:
                if pulses[index].beam == beam:
                    ratios[label][index] = pulse_snr(planes, pulses[index]) / optimum[index]
    return optimum, ratios
