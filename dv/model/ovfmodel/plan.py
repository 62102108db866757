# ----------------------------------------------------------------------------
# plan.py: FDMT plan compiler and matched-filter tables
# ----------------------------------------------------------------------------
"""FDMT plan compiler.

Channel c is represented by its centre frequency f_c, channel 0 lowest, and
s(c) = K(0, c) / K(0, N-1) with K(i, j) = f_i^-2 - f_j^-2 is its share of the
full-band delay. A node of the tree covers channels c0 to c1, and each of its
values is one sum of those channels along a set of integer path delays,
referred to f_c0. A value with lower child value a and upper child value b
computes

    X(t) = L[a](t) + U[b](t - lag)

Values are built bottom-up. Each value aims at a target full-band delay x,
for which channel c should sit x * (s(c) - s(c0)) samples behind c0. For each
target the compiler picks, among the children's values near x, the lower
value with the smallest worst-case error and the upper value and integer lag
with the smallest worst-case error once the lag is added, so every merge
corrects the rounding its children left behind. Targets step by one sample
of the node's own delay span, and by half a sample for lower children, whose
values pass through the level FIFO and need no ring. Targets that give the
same operation share one value. The root takes the trials' delays
x = d * max_delay / (N_DM - 1) as its targets, and the values that no trial
reaches are then dropped top-down.

Lower-child values pass through the level FIFO in production order, which the
compiler keeps non-decreasing along the parent's operations. Every
upper-child value gets its own ring of 2^k or 3 * 2^k words, the smallest
that holds its largest lag plus one. Rings are placed in plan order from word
0 of the stream region.
"""
import math
from dataclasses import dataclass, field

import numpy as np

from .consts import BOX_WIDTHS, R, Sizes, TEST_SIZE

# ============================================================================
# Entry format
# ============================================================================
KIND_MOVE = 0
KIND_ADD = 1
DST_FIFO = 0
DST_RING = 1
DST_TRIAL = 2

LAG_MAX = (1 << 10) - 1
BASE_MAX = (1 << 19) - 1
RING_K_MAX = 10
RING_K_MAX_THREE = 9


class PlanError(ValueError):
    """The plan does not fit the engine or its fields."""


def round_half_up(value):
    return int(math.floor(value + 0.5))


def ring_length(words_needed):
    """Smallest 2^k or 3 * 2^k at least words_needed, with its length code."""
    best = None
    for k in range(16):
        for three, length in ((False, 1 << k), (True, 3 << k)):
            if length >= words_needed and (best is None or length < best[0]):
                code = (16 if three else 0) | k
                best = (length, code)
    return best


def length_of_code(code):
    k = code & 15
    return (3 << k) if code & 16 else (1 << k)


def ring_code_allowed(code):
    """Stream steps wrap at 3 x 2^10, so rings past 2^10 or 3 x 2^9 words are errors."""
    k = code & 15
    return k <= (RING_K_MAX_THREE if code & 16 else RING_K_MAX)


def encode_move(channel, dst, wr_base=0, wr_len=0):
    return (KIND_MOVE | (dst << 2) | ((channel & 0x3FF) << 4)
            | ((wr_base & BASE_MAX) << 38) | ((wr_len & 31) << 57))


def encode_add(pop, dst, rd_base, rd_len, lag, wr_base=0, wr_len=0):
    return (KIND_ADD | (int(pop) << 1) | (dst << 2) | ((rd_base & BASE_MAX) << 4)
            | ((rd_len & 31) << 23) | ((lag & LAG_MAX) << 28)
            | ((wr_base & BASE_MAX) << 38) | ((wr_len & 31) << 57))


def decode_entry(entry):
    """Fields of one 64-bit entry as a dict."""
    return {
        "kind": entry & 1,
        "pop": (entry >> 1) & 1,
        "dst": (entry >> 2) & 3,
        "rd_base": (entry >> 4) & BASE_MAX,
        "channel": (entry >> 4) & 0x3FF,
        "rd_len": (entry >> 23) & 31,
        "lag": (entry >> 28) & LAG_MAX,
        "wr_base": (entry >> 38) & BASE_MAX,
        "wr_len": (entry >> 57) & 31,
    }


# ============================================================================
# Compiled plan
# ============================================================================
@dataclass
class Ring:
    node: tuple
    index: int
    base: int
    length: int
    code: int
    max_lag: int


@dataclass
class Plan:
    sizes: Sizes
    entries: list
    warmup: int
    level_end: list
    rings: list
    delays: np.ndarray            # [trial, channel] path delay in samples
    trial_delay: np.ndarray       # full-band delay each trial stands for
    freqs: np.ndarray             # channel centre frequencies
    fifo_pushes: list             # level FIFO values per beam, per level
    seed: list = field(default_factory=list)
    factor: list = field(default_factory=list)

    @property
    def state_words(self):
        return sum(ring.length for ring in self.rings)

    def header_words(self):
        return [self.warmup & 0xFFFF] + list(self.level_end)

    def apb_writes(self):
        """(address, data) pairs that load this plan into the inactive plan bank."""
        writes = []
        for index, word in enumerate(self.header_words()):
            writes.append((R["WIN_PLAN_HDR"] + 4 * index, word))
        for index, entry in enumerate(self.entries):
            writes.append((R["WIN_PLAN"] + 8 * index, entry & 0xFFFFFFFF))
            writes.append((R["WIN_PLAN"] + 8 * index + 4, entry >> 32))
        for trial, value in enumerate(self.seed):
            writes.append((R["WIN_MF_SEED"] + 4 * trial, value))
        for trial, row in enumerate(self.factor):
            for width_index, value in enumerate(row):
                writes.append((R["WIN_MF_FACTOR"] + 64 * trial + 4 * width_index, value))
        return writes


# ============================================================================
# Compiler
# ============================================================================
def channel_freqs(n_chan, f_lo, f_hi):
    width = (f_hi - f_lo) / n_chan
    return f_lo + (np.arange(n_chan) + 0.5) * width


def compile_plan(sizes=TEST_SIZE, f_lo=0.75, f_hi=1.5, max_delay=None,
                 noise_var=None, zero_dm=True, lower_steps=2, zero_dm_var=None):
    """Compile the plan, its header, ring layout and matched-filter tables.

    max_delay is the full-band delay of the last trial in samples (default
    N_DM - 1). noise_var is the variance of one requantized sample, used
    for SEED and FACTOR (default 2.25, the default gain of 1.5 on unit z).
    lower_steps is the number of lower-child targets per sample of span.
    zero_dm_var is the variance, in requantized units, of the rounding of
    the zero-DM mean (default that of a Q7.4 mean on unit z at the gain that
    gives noise_var).
    """
    n_chan, n_dm = sizes.n_chan, sizes.n_dm
    if n_chan < 2 or n_chan & (n_chan - 1):
        raise PlanError("N_CHAN must be a power of two")
    if max_delay is None:
        max_delay = n_dm - 1
    freqs = channel_freqs(n_chan, f_lo, f_hi)
    inv_sq = freqs ** -2.0
    k_full = inv_sq[0] - inv_sq[-1]
    levels = sizes.chan_w

    trial_delay = np.arange(n_dm) * (max_delay / (n_dm - 1) if n_dm > 1 else 0.0)
    share = (inv_sq[0] - inv_sq) / k_full
    values = _node_values(n_chan, levels, share, trial_delay, max_delay, lower_steps)
    ops = _used_operations(values, n_chan, levels)
    root = (levels, 0)

    # rings for upper-child values
    max_lag = {}
    for (level, index), node_ops in ops.items():
        upper = (level - 1, 2 * index + 1)
        for _, _, lag, b in node_ops:
            key = (upper, b)
            max_lag[key] = max(max_lag.get(key, 0), lag)

    rings = {}
    next_base = 0

    def ring_for(key):
        nonlocal next_base
        if key not in rings:
            length, code = ring_length(max_lag[key] + 1)
            rings[key] = Ring(key[0], key[1], next_base, length, code, max_lag[key])
            next_base += length
        return rings[key]

    # entries in level order
    entries = []
    level_end = []
    fifo_pushes = []
    pushes = 0
    for channel in range(n_chan):
        if channel % 2 == 0:
            entries.append(encode_move(channel, DST_FIFO))
            pushes += 1
        else:
            ring = ring_for(((0, channel), 0))
            entries.append(encode_move(channel, DST_RING, ring.base, ring.code))
    level_end.append(len(entries) - 1)
    fifo_pushes.append(pushes)
    for level in range(1, levels + 1):
        pushes = 0
        for index in range(n_chan >> level):
            node = (level, index)
            upper = (level - 1, 2 * index + 1)
            last_a = None
            for d, a, lag, b in ops[node]:
                src = ring_for((upper, b))
                pop = last_a != a
                last_a = a
                if node == root:
                    entries.append(encode_add(pop, DST_TRIAL, src.base, src.code, lag, d))
                elif index % 2 == 0:
                    entries.append(encode_add(pop, DST_FIFO, src.base, src.code, lag))
                    pushes += 1
                else:
                    dst = ring_for((node, d))
                    entries.append(encode_add(pop, DST_RING, src.base, src.code, lag,
                                              dst.base, dst.code))
        level_end.append(len(entries) - 1)
        fifo_pushes.append(pushes)

    # path delays per trial and channel
    delays = np.array(values[root].paths, dtype=np.int64)

    plan = Plan(sizes=sizes, entries=entries, warmup=int(delays.max()) + 1,
                level_end=level_end, rings=sorted(rings.values(), key=lambda r: r.base),
                delays=delays, trial_delay=trial_delay, freqs=freqs,
                fifo_pushes=fifo_pushes)
    check_fit(plan)
    if noise_var is None:
        noise_var = 2.25
    if zero_dm_var is None:
        zero_dm_var = noise_var / ZERO_DM_STEPS
    plan.seed, plan.factor = mf_tables(delays, noise_var, zero_dm, zero_dm_var)
    return plan


# ============================================================================
# Node values
# ============================================================================
SEARCH_WINDOW = 4


@dataclass
class _Values:
    target: np.ndarray          # full-band delay each value aims at, ascending
    paths: np.ndarray           # [value, channel] path delay from c0
    ops: list                   # (a, lag, b) of each value


def _worst(errors):
    """Worst-case error per row, with the mean square as a tie break."""
    return np.abs(errors).max(axis=1) + 1e-3 * (errors * errors).mean(axis=1)


def _node_values(n_chan, levels, share, trial_delay, max_delay, lower_steps):
    values = {(0, c): _Values(np.zeros(1), np.zeros((1, 1), dtype=np.int64), [None])
              for c in range(n_chan)}
    for level in range(1, levels + 1):
        span = 1 << level
        half = span // 2
        for index in range(n_chan >> level):
            c0 = index * span
            rel = share[c0:c0 + span] - share[c0]
            lower = values[(level - 1, 2 * index)]
            upper = values[(level - 1, 2 * index + 1)]
            is_root = level == levels
            if is_root:
                targets = trial_delay
            else:
                steps = lower_steps if index % 2 == 0 else 1
                count = int(math.ceil(max_delay * rel[-1] * steps)) + 1
                targets = np.arange(count) / (steps * rel[-1])
            window_low = SEARCH_WINDOW * lower_steps
            window_up = SEARCH_WINDOW
            seen = {}
            out_target, out_paths, out_ops = [], [], []
            last_a = 0
            for x in targets:
                ideal = x * rel
                # lower child, never behind the last one taken
                centre = int(np.searchsorted(lower.target, x))
                first = max(last_a, centre - window_low)
                stop = min(len(lower.target), max(centre + window_low + 1, first + 1))
                choices = np.arange(first, stop)
                score = _worst(lower.paths[choices] - ideal[None, :half])
                a = int(choices[np.argmin(score)])

                # upper child and its lag
                centre = int(np.searchsorted(upper.target, x))
                choices = np.arange(max(0, centre - window_up),
                                    min(len(upper.target), centre + window_up + 1))
                rest = ideal[None, half:] - upper.paths[choices]
                lags = np.floor((rest.min(axis=1) + rest.max(axis=1)) / 2 + 0.5)
                lags = np.maximum(lags, 0).astype(np.int64)
                score = _worst(upper.paths[choices] + lags[:, None] - ideal[None, half:])
                pick = int(np.argmin(score))
                b, lag = int(choices[pick]), int(lags[pick])

                key = (a, lag, b)
                if is_root or key not in seen:
                    seen[key] = len(out_ops)
                    last_a = a
                    out_target.append(x)
                    out_ops.append(key)
                    out_paths.append(np.concatenate([lower.paths[a], upper.paths[b] + lag]))
            values[(level, index)] = _Values(np.array(out_target), np.array(out_paths), out_ops)
    return values


def _used_operations(values, n_chan, levels):
    """Operations of the values some trial reaches, renumbered in production order."""
    root = (levels, 0)
    keep = {root: list(range(len(values[root].ops)))}
    ops = {}
    for level in range(levels, 0, -1):
        for index in range(n_chan >> level):
            node = (level, index)
            node_ops = values[node].ops
            used = keep.get(node, [])
            lower_used = sorted({node_ops[v][0] for v in used})
            upper_used = sorted({node_ops[v][2] for v in used})
            lower_of = {v: i for i, v in enumerate(lower_used)}
            upper_of = {v: i for i, v in enumerate(upper_used)}
            renumbered = []
            for position, v in enumerate(used):
                a, lag, b = node_ops[v]
                renumbered.append((position, lower_of[a], lag, upper_of[b]))
            order = [a for _, a, _, _ in renumbered]
            if order != sorted(order):
                raise PlanError("lower-child values out of FIFO order")
            ops[node] = renumbered
            keep[(level - 1, 2 * index)] = lower_used
            keep[(level - 1, 2 * index + 1)] = upper_used
            values[node] = _Values(values[node].target[used], values[node].paths[used],
                                   [node_ops[v] for v in used])
    return ops



def check_fit(plan):
    """Raise PlanError when the plan does not fit the engine of its size."""
    sizes = plan.sizes
    if len(plan.entries) > sizes.plan_depth:
        raise PlanError(f"{len(plan.entries)} entries exceed PLAN_DEPTH {sizes.plan_depth}")
    if plan.state_words > sizes.stream_words:
        raise PlanError(f"rings need {plan.state_words} words, STREAM_WORDS is {sizes.stream_words}")
    for ring in plan.rings:
        if ring.max_lag > LAG_MAX:
            raise PlanError(f"lag {ring.max_lag} exceeds the LAG field")
        if ring.length > 1024 or ring.base + ring.length > BASE_MAX:
            raise PlanError("ring length or base outside the entry fields")
    pushes = plan.fifo_pushes + [0]
    worst = max(pushes[i] + pushes[i + 1] for i in range(len(plan.fifo_pushes)))
    if sizes.n_beam * worst > sizes.fifo_depth:
        raise PlanError(f"level FIFO needs {sizes.n_beam * worst}, depth is {sizes.fifo_depth}")
    if plan.warmup > 0xFFFF:
        raise PlanError("WARMUP exceeds 16 bits")


# ============================================================================
# Matched-filter tables
# ============================================================================
QUANT_VAR = 1.0 / 12.0

# The zero-DM mean m0 is rounded to Q7.4, a step of 1/16 of unit z, and the
# gain G scales it with the samples, so its rounding has the variance
# (G / 16)^2 / 12, which is noise_var / 3072 for unit z.
ZERO_DM_STEPS = 16 * 16 * 12


def box_variances(delays_row, noise_var, zero_dm=True, widths=BOX_WIDTHS, common_var=0.0):
    """Variance of the box sums of one trial, in squared requantized units.

    Each requantized sample is q = a - mean(a) + m + e over the n channels of
    its spectrum, with a, m and e independent. e is the rounding of q, with
    Var(e) = 1/12. m is the rounding of the zero-DM mean, common to every
    channel of the spectrum, with Var(m) = common_var. Var(q) = noise_var.
    Channels of one spectrum are then correlated with covariance
    common_var - Var(a)/n, and samples of different spectra are not.
    """
    n = len(delays_row)
    if zero_dm:
        var_a = max(noise_var - QUANT_VAR - common_var, 0.0) / (1.0 - 1.0 / n)
        same = var_a * (1.0 - 1.0 / n) + QUANT_VAR + common_var
        cross = common_var - var_a / n
    else:
        same, cross = noise_var, 0.0
    result = []
    for width in widths:
        offsets = (delays_row[None, :] + np.arange(width)[:, None]).ravel()
        counts = np.bincount(offsets - offsets.min()).astype(np.float64)
        result.append(float(np.sum(counts * same + (counts * counts - counts) * cross)))
    return result


def mf_tables(delays, noise_var, zero_dm=True, common_var=0.0):
    """SEED[d] (Q24.8) and FACTOR[d][w] (Q4.12) for every trial."""
    seeds, factors = [], []
    for row in delays:
        var = box_variances(row, noise_var, zero_dm, common_var=common_var)
        trial_var = var[0]
        seeds.append(min(0xFFFFFFFF, round_half_up(trial_var * 256.0)))
        factor_row = []
        for box_var in var:
            ratio = trial_var / box_var if box_var > 0 else 0.0
            factor_row.append(min(0xFFFF, round_half_up(4096.0 * math.sqrt(ratio))))
        factors.append(factor_row)
    return seeds, factors


def ideal_delays(plan):
    """Unrounded delay of every channel for every trial, in samples."""
    inv_sq = plan.freqs ** -2.0
    shape = (inv_sq[0] - inv_sq) / (inv_sq[0] - inv_sq[-1])
    return plan.trial_delay[:, None] * shape[None, :]
