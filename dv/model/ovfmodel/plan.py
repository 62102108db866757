# ----------------------------------------------------------------------------
# plan.py: FDMT plan compiler and matched-filter tables
# ----------------------------------------------------------------------------
"""FDMT plan compiler.

Channel c is represented by its centre frequency f_c, channel 0 lowest. A
node of the tree covers channels c0 to c1 and its value index d is the
dispersion delay, in samples, between f_c0 and f_c1. Time is referred to
f_c0. A node with lower child c0..cm and upper child cm+1..c1 computes

    X[d](t) = L[a](t) + U[b](t - lag)

with x = d * K(0, N-1) / K(c0, c1) the full-band delay that d stands for,
K(i, j) = f_i^-2 - f_j^-2, and

    a   = round(x * K(c0, cm)   / K(0, N-1))
    lag = round(x * K(c0, cm+1) / K(0, N-1))
    b   = d - lag

rounding half up. Because the lower child covers c0..cm and the upper child
starts one channel above it, the lag is not the lower child's index, and
both come from the same x so the delays telescope: the total delay of the
top channel of trial d is exactly round(x). The root is evaluated with
x = d * max_delay / (N_DM - 1), so a short-DM plan spaces its trials below
one sample. Indices are computed top-down, so each node produces only the
values its parent reads.

Lower-child values pass through the level FIFO in ascending index order.
Every upper-child value index gets its own ring of 2^k or 3 * 2^k words,
the smallest that holds its largest lag plus one. Rings are placed in plan
order from word 0 of the stream region.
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
                 noise_var=None, zero_dm=True):
    """Compile the plan, its header, ring layout and matched-filter tables.

    max_delay is the full-band delay of the last trial in samples (default
    N_DM - 1). noise_var is the variance of one requantized sample, used
    for SEED and FACTOR (default 2.25, the default gain of 1.5 on unit z).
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

    def k_span(c_low, c_high):
        return inv_sq[c_low] - inv_sq[c_high]

    # needed indices, top-down
    root = (levels, 0)
    trial_delay = np.arange(n_dm) * (max_delay / (n_dm - 1) if n_dm > 1 else 0.0)
    ops = {}                  # node -> list of (d, a, lag, b) in production order
    needed = {root: None}
    for level in range(levels, 0, -1):
        span = 1 << level
        for index in range(n_chan >> level):
            node = (level, index)
            c0 = index * span
            c1 = c0 + span - 1
            cm = c0 + span // 2 - 1
            if node == root:
                items = [(d, trial_delay[d]) for d in range(n_dm)]
            else:
                items = [(d, d * k_full / k_span(c0, c1)) for d in sorted(needed[node])]
            node_ops = []
            for d, x in items:
                lag = round_half_up(x * k_span(c0, cm + 1) / k_full)
                top = round_half_up(x) if node == root else d
                a = round_half_up(x * k_span(c0, cm) / k_full) if cm > c0 else 0
                b = max(0, top - lag)
                node_ops.append((d, a, lag, b))
            ops[node] = node_ops
            lower = (level - 1, 2 * index)
            upper = (level - 1, 2 * index + 1)
            needed[lower] = {a for _, a, _, _ in node_ops}
            needed[upper] = {b for _, _, _, b in node_ops}
    for channel in range(n_chan):
        if needed[(0, channel)] != {0}:
            raise PlanError("a channel is read at a nonzero index")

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
    delays = np.zeros((n_dm, n_chan), dtype=np.int64)
    lookup = {node: {d: (a, lag, b) for d, a, lag, b in node_ops}
              for node, node_ops in ops.items()}

    def walk(node, d, offset, out):
        level, index = node
        if level == 0:
            out[index] = offset
            return
        a, lag, b = lookup[node][d]
        walk((level - 1, 2 * index), a, offset, out)
        walk((level - 1, 2 * index + 1), b, offset + lag, out)

    for trial in range(n_dm):
        walk(root, trial, 0, delays[trial])

    plan = Plan(sizes=sizes, entries=entries, warmup=int(delays.max()) + 1,
                level_end=level_end, rings=sorted(rings.values(), key=lambda r: r.base),
                delays=delays, trial_delay=trial_delay, freqs=freqs,
                fifo_pushes=fifo_pushes)
    check_fit(plan)
    if noise_var is None:
        noise_var = 2.25
    plan.seed, plan.factor = mf_tables(delays, noise_var, zero_dm)
    return plan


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


def box_variances(delays_row, noise_var, zero_dm=True, widths=BOX_WIDTHS):
    """Variance of the box sums of one trial, in squared requantized units.

    Each requantized sample is q = a - mean(a) + e over the n channels of
    its spectrum, with a and e independent, Var(e) = 1/12 for the rounding
    and Var(q) = noise_var. Channels of one spectrum are then correlated
    with covariance -Var(a)/n, and samples of different spectra are not.
    """
    n = len(delays_row)
    if zero_dm:
        var_a = max(noise_var - QUANT_VAR, 0.0) / (1.0 - 1.0 / n)
        same = var_a * (1.0 - 1.0 / n) + QUANT_VAR
        cross = -var_a / n
    else:
        same, cross = noise_var, 0.0
    result = []
    for width in widths:
        offsets = (delays_row[None, :] + np.arange(width)[:, None]).ravel()
        counts = np.bincount(offsets - offsets.min()).astype(np.float64)
        result.append(float(np.sum(counts * same + (counts * counts - counts) * cross)))
    return result


def mf_tables(delays, noise_var, zero_dm=True):
    """SEED[d] (Q24.8) and FACTOR[d][w] (Q4.12) for every trial."""
    seeds, factors = [], []
    for row in delays:
        var = box_variances(row, noise_var, zero_dm)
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
