# ----------------------------------------------------------------------------
# fdmt.py: bit-exact model of the plan-driven FDMT engine
# ----------------------------------------------------------------------------
"""Bit-exact model of the dedispersion engine.

Engine runs any list of plan entries as the specification defines them,
with one ring memory per beam (N_RES x STREAM_WORDS words), one level FIFO,
per-stream step counters and the warm-up and gap counters of every stream.
Ring words that were never written hold random values, so a warm trial
that reads one shows up as a mismatch.

A plan that passes well_formed() runs level by level with NumPy across the
beams of a job; any other plan runs entry by entry. Both give the same
result, which the model tests check.
"""
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from .consts import N_RES, Sizes, TEST_SIZE
from .plan import (DST_FIFO, DST_RING, DST_TRIAL, KIND_ADD, KIND_MOVE, decode_entry,
                   length_of_code, ring_code_allowed)


# ============================================================================
# Jobs and trial blocks
# ============================================================================
@dataclass
class Job:
    """One time step of one resolution for the beams present."""

    res: int
    rnd: int
    epoch: int = 0
    beams: tuple = ()
    samples: dict = field(default_factory=dict)   # beam -> int array [N_CHAN]
    blank: dict = field(default_factory=dict)     # beam -> bool
    gap: dict = field(default_factory=dict)       # beam -> bool
    cfg: bool = False
    time: int = 0
    tag: int = 0


@dataclass
class TrialBlock:
    """The trials of one beam of one job, in the order the engine emits them."""

    beam: int
    res: int
    rnd: int
    epoch: int
    trials: np.ndarray
    values: np.ndarray
    warm: bool
    since_gap: int
    step: int


def wrap_signed(values, width):
    half = 1 << (width - 1)
    return ((values + half) & ((1 << width) - 1)) - half


# ============================================================================
# Decoded plan
# ============================================================================
class DecodedPlan:
    def __init__(self, entries, level_end, warmup, stream_words):
        self.entries = [decode_entry(e) for e in entries]
        self.level_end = list(level_end)
        self.warmup = warmup
        self.stream_words = stream_words
        self.levels = []
        start = 0
        for end in self.level_end:
            self.levels.append(list(range(start, min(end + 1, len(self.entries)))))
            start = end + 1
        if start < len(self.entries):
            self.levels.append(list(range(start, len(self.entries))))
        self.fast = self._prepare_fast()

    def in_region(self, base, code):
        return ring_code_allowed(code) and base + length_of_code(code) <= self.stream_words

    def _prepare_fast(self):
        """Arrays per level when the plan allows the vectorized path, else None."""
        levels = []
        previous_pushes = 0
        for level_number, level in enumerate(self.levels):
            ops = [self.entries[i] for i in level]
            if not ops:
                return None
            kinds = {op["kind"] for op in ops}
            if len(kinds) != 1:
                return None
            kind = kinds.pop()
            if (kind == KIND_MOVE) != (level_number == 0):
                return None
            written, read = [], []
            for op in ops:
                if op["dst"] == DST_RING:
                    if not self.in_region(op["wr_base"], op["wr_len"]):
                        return None
                    written.append((op["wr_base"], op["wr_base"] + length_of_code(op["wr_len"])))
                if op["dst"] > DST_TRIAL:
                    return None
                if kind == KIND_ADD:
                    if not self.in_region(op["rd_base"], op["rd_len"]):
                        return None
                    read.append((op["rd_base"], op["rd_base"] + length_of_code(op["rd_len"])))
            if _overlaps(written, written, distinct=True) or _overlaps(written, read):
                return None
            arrays = {
                "dst": np.array([op["dst"] for op in ops]),
                "wr_base": np.array([op["wr_base"] for op in ops], dtype=np.int64),
                "wr_len": np.array([length_of_code(op["wr_len"]) for op in ops], dtype=np.int64),
            }
            if kind == KIND_MOVE:
                arrays["channel"] = np.array([op["channel"] for op in ops])
            else:
                pops = np.array([op["pop"] for op in ops])
                if pops[0] != 1 or pops.sum() != previous_pushes:
                    return None
                arrays["cur"] = np.cumsum(pops) - 1
                arrays["rd_base"] = np.array([op["rd_base"] for op in ops], dtype=np.int64)
                arrays["rd_len"] = np.array([length_of_code(op["rd_len"]) for op in ops],
                                            dtype=np.int64)
                arrays["lag"] = np.array([op["lag"] for op in ops], dtype=np.int64)
            arrays["kind"] = kind
            arrays["is_ring"] = arrays["dst"] == DST_RING
            arrays["is_fifo"] = arrays["dst"] == DST_FIFO
            arrays["is_trial"] = arrays["dst"] == DST_TRIAL
            previous_pushes = int(arrays["is_fifo"].sum())
            levels.append(arrays)
        if previous_pushes != 0:
            return None
        return levels


def _overlaps(first, second, distinct=False):
    for i, (lo_a, hi_a) in enumerate(first):
        for j, (lo_b, hi_b) in enumerate(second):
            if distinct and i == j:
                continue
            if lo_a < hi_b and lo_b < hi_a:
                return True
    return False


def well_formed(entries, level_end, stream_words):
    return DecodedPlan(entries, level_end, 0, stream_words).fast is not None


# ============================================================================
# Engine
# ============================================================================
class FdmtEngine:
    """Ring memory, level FIFO and stream counters of the engine."""

    def __init__(self, sizes=TEST_SIZE, seed=1, force_sequential=False):
        self.sizes = sizes
        self.rng = np.random.default_rng(seed)
        self.words = N_RES * sizes.stream_words
        self.state_w = sizes.state_w
        self.mem = self._random_words((sizes.n_beam, self.words))
        self.step = np.zeros((sizes.n_beam, N_RES), dtype=np.int64)
        self.since_blank = np.full((sizes.n_beam, N_RES), -1, dtype=np.int64)
        self.gap_max = (1 << sizes.gap_w) - 1
        self.since_gap = np.full((sizes.n_beam, N_RES), self.gap_max, dtype=np.int64)
        self.fifo = deque()
        self.last_taken = 0
        self.plan = None
        self.plan_errors = 0
        self.force_sequential = force_sequential

    def _random_words(self, shape):
        half = 1 << (self.state_w - 1)
        return self.rng.integers(-half, half, size=shape, dtype=np.int64)

    def load_plan(self, entries, level_end, warmup):
        self.plan = DecodedPlan(entries, level_end, warmup, self.sizes.stream_words)

    def sleep_beam(self, beam):
        """Macros of the beam sleep, so every ring word of it is lost."""
        self.mem[beam] = self._random_words(self.words)

    def blank_stream(self, beam, res):
        self.since_blank[beam, res] = 0

    # ------------------------------------------------------------------------
    # One job
    # ------------------------------------------------------------------------
    def run_job(self, job):
        """Run the plan on every beam of the job and return its TrialBlocks."""
        beams = list(job.beams)
        if not beams:
            return []
        res = job.res
        for beam in beams:
            if job.blank.get(beam, False):
                self.since_blank[beam, res] = 0
            if job.gap.get(beam, False):
                self.since_gap[beam, res] = 0
        if self.plan.fast is not None and not self.force_sequential:
            outputs = self._run_fast(job, beams)
        else:
            outputs = self._run_sequential(job, beams)
        blocks = []
        for beam, (trials, values) in zip(beams, outputs):
            since = int(self.since_blank[beam, res])
            blocks.append(TrialBlock(
                beam=beam, res=res, rnd=job.rnd, epoch=job.epoch,
                trials=np.asarray(trials, dtype=np.int64),
                values=np.asarray(values, dtype=np.int64),
                warm=since >= self.plan.warmup,
                since_gap=int(self.since_gap[beam, res]),
                step=int(self.step[beam, res])))
        for beam in beams:
            self.step[beam, res] += 1
            if self.since_blank[beam, res] >= 0:
                self.since_blank[beam, res] += 1
            self.since_gap[beam, res] = min(self.since_gap[beam, res] + 1, self.gap_max)
        return blocks

    def _run_fast(self, job, beams):
        res = job.res
        beam_index = np.array(beams)[:, None]
        steps = self.step[beams, res][:, None]
        region = res * self.sizes.stream_words
        samples = np.stack([np.asarray(job.samples[b], dtype=np.int64) for b in beams])
        pushed = None
        trial_ids, trial_values = [], []
        for arrays in self.plan.fast:
            if arrays["kind"] == KIND_MOVE:
                result = samples[:, arrays["channel"]]
            else:
                current = pushed[:, arrays["cur"]]
                address = region + arrays["rd_base"] + np.mod(steps - arrays["lag"], arrays["rd_len"])
                result = wrap_signed(current + self.mem[beam_index, address], self.state_w)
            ring = arrays["is_ring"]
            if ring.any():
                address = region + arrays["wr_base"][ring] + np.mod(steps, arrays["wr_len"][ring])
                self.mem[beam_index, address] = result[:, ring]
            pushed = result[:, arrays["is_fifo"]]
            trial = arrays["is_trial"]
            if trial.any():
                trial_ids.append(arrays["wr_base"][trial])
                trial_values.append(result[:, trial])
        ids = np.concatenate(trial_ids) if trial_ids else np.zeros(0, dtype=np.int64)
        values = np.concatenate(trial_values, axis=1) if trial_values else np.zeros((len(beams), 0))
        return [(ids, values[i]) for i in range(len(beams))]

    def _run_sequential(self, job, beams):
        res = job.res
        region = res * self.sizes.stream_words
        outputs = {beam: ([], []) for beam in beams}
        for level in self.plan.levels:
            for beam in beams:
                step = int(self.step[beam, res])
                sample = job.samples[beam]
                for index in level:
                    op = self.plan.entries[index]
                    if op["kind"] == KIND_MOVE:
                        result = int(sample[op["channel"]]) if op["channel"] < len(sample) else 0
                    else:
                        if op["pop"]:
                            if self.fifo:
                                self.last_taken = self.fifo.popleft()
                            else:
                                self.last_taken = 0
                                self.plan_errors += 1
                        delayed = 0
                        if self.plan.in_region(op["rd_base"], op["rd_len"]):
                            length = length_of_code(op["rd_len"])
                            delayed = int(self.mem[beam, region + op["rd_base"]
                                                   + (step - op["lag"]) % length])
                        else:
                            self.plan_errors += 1
                        result = int(wrap_signed(self.last_taken + delayed, self.state_w))
                    if op["dst"] == DST_FIFO:
                        self.fifo.append(result)
                    elif op["dst"] == DST_RING:
                        if self.plan.in_region(op["wr_base"], op["wr_len"]):
                            length = length_of_code(op["wr_len"])
                            self.mem[beam, region + op["wr_base"] + step % length] = result
                        else:
                            self.plan_errors += 1
                    elif op["dst"] == DST_TRIAL:
                        outputs[beam][0].append(op["wr_base"])
                        outputs[beam][1].append(result)
        return [outputs[beam] for beam in beams]


# ============================================================================
# Direct dedispersion
# ============================================================================
def dedisperse_direct(samples, delays):
    """Sum samples[t - delays[d, c], c] over channels for every t and trial d.

    samples is [time, channel]. Rows with t < max delay are left at zero.
    """
    n_time, n_chan = samples.shape
    n_dm = delays.shape[0]
    out = np.zeros((n_time, n_dm), dtype=np.int64)
    start = int(delays.max())
    times = np.arange(start, n_time)
    for trial in range(n_dm):
        rows = times[:, None] - delays[trial][None, :]
        out[start:, trial] = samples[rows, np.arange(n_chan)[None, :]].sum(axis=1)
    return out
