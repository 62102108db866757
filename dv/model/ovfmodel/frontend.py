# ----------------------------------------------------------------------------
# frontend.py: ingest, normalizer, RFI, requantizer and decimator models
# ----------------------------------------------------------------------------
"""Bit-exact models of the front end, from packets to engine jobs.

Every stage works on whole spectra (one beam, every channel) with NumPy
int64 arithmetic, in the order the specification defines. Configuration
values come from a Config, which holds the 32-bit value of every shadowed
register and decodes the fields each stage uses.
"""
import math
from dataclasses import dataclass, field, replace

import numpy as np

from .consts import N_RES, P, R, Sizes, TEST_SIZE
from .fdmt import Job

SEQ_MOD = 1 << 48
TIME_MOD = 1 << 64
RND_MOD = 1 << 24
GAP_FILL_MAX = P["GAP_FILL_MAX"]
REORDER_WINDOW = P["REORDER_WINDOW"]
IDLE_ROUNDS = P["IDLE_ROUNDS"]
IDLE_FILL_MAX = P["IDLE_FILL_MAX"]

SHADOWED = ("BEAM_EN", "RES_EN", "NORM_CTRL", "NORM_VAR_MIN", "REQ_CTRL", "RFI_CTRL",
            "RFI_SPEC", "RFI_SK", "MF_CTRL", "MF_VAR_MIN", "THRESH", "CLUSTER_CTRL",
            "SPP", "TIME_EPOCH_LO", "TIME_EPOCH_HI")


def field_of(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# ============================================================================
# Configuration
# ============================================================================
@dataclass
class Config:
    """Register values of one configuration epoch."""

    regs: dict = field(default_factory=lambda: {
        name: R.get("RST_" + name, 0) for name in SHADOWED})
    epoch: int = 0
    plan: object = None           # compiled or raw plan of this epoch
    plan_swap: bool = False
    masks: np.ndarray = None      # [beam, channel] static mask bits

    def copy(self, **changes):
        fresh = replace(self, regs=dict(self.regs))
        for key, value in changes.items():
            setattr(fresh, key, value)
        return fresh

    def beam_enabled(self, beam):
        return bool((self.regs["BEAM_EN"] >> beam) & 1)

    def res_enabled(self, res):
        return bool((self.regs["RES_EN"] >> res) & 1)

    @property
    def time_epoch(self):
        return self.regs["TIME_EPOCH_LO"] | (self.regs["TIME_EPOCH_HI"] << 32)

    def reg_field(self, name, lsb, width):
        return field_of(self.regs[name], lsb, width)


# ============================================================================
# Reciprocal square root
# ============================================================================
RSQRT_TABLE = np.array([0] * 16 + [int(math.floor(131072.0 / math.sqrt(i + 0.5) + 0.5))
                                   for i in range(16, 64)], dtype=np.int64)


def rsqrt(value):
    """(y, k) with 1/sqrt(V) close to y * 2^-(15+k), for scalars or arrays."""
    v = np.asarray(value, dtype=np.int64)
    msb = np.zeros_like(v)
    for bit in range(1, 40):
        msb = np.where((v >> bit) > 0, bit, msb)
    k = msb >> 1
    up = np.maximum(14 - 2 * k, 0)
    down = np.maximum(2 * k - 14, 0)
    mant = np.where(2 * k <= 14, v << up, v >> down)
    y0 = RSQRT_TABLE[np.clip(mant >> 10, 0, 63)]
    t = (mant * y0 * y0) >> 30
    y = np.minimum(65535, (y0 * (49152 - t)) >> 15)
    y = np.where(v == 0, 65535, y)
    k = np.where(v == 0, 0, k)
    if np.ndim(value) == 0:
        return int(y), int(k)
    return y, k


def sat(values, low, high):
    return np.clip(values, low, high)


def round_away(values, shift):
    """Round to nearest with halves away from zero (array or int)."""
    values = np.asarray(values, dtype=np.int64)
    if shift == 0:
        return values if values.ndim else int(values)
    half = np.int64(1) << (shift - 1)
    out = np.where(values >= 0, (values + half) >> shift, -((-values + half) >> shift))
    return out if out.ndim else int(out)


def shift_for(count):
    """floor(log2(n + 1))."""
    return (int(count) + 1).bit_length() - 1


# ============================================================================
# Ingest
# ============================================================================
@dataclass
class Spectrum:
    beam: int
    x: np.ndarray
    gap: bool
    blank: bool
    epoch: int
    seq: int


@dataclass
class Round:
    seq: int
    time: int
    epoch: int
    spectra: list                 # enabled beams in beam order
    config: Config = None
    cfg_marker: bool = False      # a configuration marker precedes this round


class Ingest:
    """Round assembly by sequence number, gap fill and lost-beam tracking."""

    def __init__(self, sizes=TEST_SIZE):
        self.sizes = sizes
        self.open_seq = None
        self.slots = {}
        self.absent = [0] * sizes.n_beam
        self.lost = [False] * sizes.n_beam
        self.rejoin = [False] * sizes.n_beam
        self.blank_all = False
        self.idle_closes = 0          # idle closes of the present stretch of idle input
        self.after_idle = False       # an idle close since the last packet that ended
        self.counts = {name: 0 for name in ("SPECTRA", "ROUNDS", "GAP_FILLED", "LATE", "RESYNC",
                                            "LOST", "BAD_PACKET", "DISABLED")}

    def idle_due(self, cycles):
        """Idle closes due after the given idle cycles in a row."""
        rounds = cycles // self.sizes.round_cycles - IDLE_ROUNDS + 1
        return max(0, min(IDLE_FILL_MAX, rounds))

    def idle(self, cycles, config):
        """The input has been idle for cycles in a row; return the rounds that closes."""
        rounds = []
        if self.open_seq is None:
            return rounds
        while self.idle_closes < self.idle_due(cycles):
            rounds.append(self._close(config))
            self.open_seq = (self.open_seq + 1) % SEQ_MOD
            self.idle_closes += 1
            self.after_idle = True
        return rounds

    def packet(self, beam, seq, data, config, good_length=True):
        """Take one packet; return the rounds it closes, in order."""
        self.idle_closes = 0
        if beam >= self.sizes.n_beam or not good_length:
            self.counts["BAD_PACKET"] += 1
            return []
        seq %= SEQ_MOD
        rounds = []
        after_idle, self.after_idle = self.after_idle, False
        if self.open_seq is None:
            self.open_seq = seq
            self.blank_all = True
        else:
            ahead = (seq - self.open_seq) % SEQ_MOD
            behind = (self.open_seq - seq) % SEQ_MOD

            # The idle closes have already taken the time of a round behind the open one.
            if after_idle and 1 <= behind < SEQ_MOD // 2:
                ahead = behind = None
            if ahead == 0:
                if beam in self.slots:
                    self.counts["LATE"] += 1
                    return []
            elif behind is not None and 1 <= behind <= REORDER_WINDOW:
                self.counts["LATE"] += 1
                return []
            elif ahead is not None and 1 <= ahead <= GAP_FILL_MAX:
                rounds.append(self._close(config))
                for _ in range(1, ahead):
                    self.open_seq = (self.open_seq + 1) % SEQ_MOD
                    rounds.append(self._close(config))
                self.open_seq = seq
            else:
                rounds.append(self._close(config))
                self.open_seq = seq
                self.blank_all = True
                self.counts["RESYNC"] += 1
        self.counts["SPECTRA"] += 1
        if config.beam_enabled(beam):
            self.slots[beam] = np.asarray(data, dtype=np.int64)
        else:
            self.slots[beam] = None
            self.counts["DISABLED"] += 1
        if len(self.slots) == self.sizes.n_beam:
            rounds.append(self._close(config))
            self.open_seq = (self.open_seq + 1) % SEQ_MOD
        return rounds

    def _close(self, config):
        seq = self.open_seq
        spectra = []
        for beam in range(self.sizes.n_beam):
            present = beam in self.slots
            if present:
                self.absent[beam] = 0
                if self.lost[beam]:
                    self.lost[beam] = False
                    self.rejoin[beam] = True
            else:
                self.absent[beam] += 1
                if self.absent[beam] == GAP_FILL_MAX and config.beam_enabled(beam):
                    self.lost[beam] = True
                    self.counts["LOST"] += 1
            if not config.beam_enabled(beam):
                continue
            data = self.slots.get(beam)
            gap = data is None
            if gap:
                data = np.zeros(self.sizes.n_chan, dtype=np.int64)
                self.counts["GAP_FILLED"] += 1
            blank = self.blank_all or self.lost[beam] or (self.rejoin[beam] and not gap)
            if not gap:
                self.rejoin[beam] = False
            spectra.append(Spectrum(beam, data, gap, blank, config.epoch, seq))
        self.blank_all = False
        self.slots = {}
        self.counts["ROUNDS"] += 1
        time = (seq * config.regs["SPP"] + config.time_epoch) % TIME_MOD
        return Round(seq=seq, time=time, epoch=config.epoch, spectra=spectra, config=config)


# ============================================================================
# Normalizer
# ============================================================================
class Normalizer:
    """Running mean and variance per beam and channel, z-score output."""

    def __init__(self, sizes=TEST_SIZE, seed=1):
        rng = np.random.default_rng(seed)
        self.mean = rng.integers(0, 1 << 16, size=(sizes.n_beam, sizes.n_chan))
        self.var = rng.integers(0, 1 << 24, size=(sizes.n_beam, sizes.n_chan))
        self.count = [0] * sizes.n_beam

    def process(self, spectrum, config):
        beam = spectrum.beam
        shift = config.reg_field("NORM_CTRL", R["NORM_SHIFT_LSB"], 4)
        clip = config.reg_field("NORM_CTRL", R["NORM_CLIP_LSB"], 8)
        vmin = config.reg_field("NORM_VAR_MIN", 0, 24)
        if spectrum.blank:
            self.count[beam] = 0
        n_chan = len(spectrum.x)
        if spectrum.gap:
            return np.zeros(n_chan, dtype=np.int64)
        big_x = spectrum.x.astype(np.int64) << 8
        mean, var = self.mean[beam], self.var[beam]
        if self.count[beam] == 0:
            self.mean[beam] = big_x
            self.var[beam] = vmin
            z = np.zeros(n_chan, dtype=np.int64)
        else:
            diff = big_x - mean
            y, k = rsqrt(var)
            z = sat((diff * y) >> (15 + k), -2048, 2047)
            if self.count[beam] < (1 << shift):
                step = shift_for(self.count[beam])
                limited = diff
            else:
                step = shift
                sigma = (var * y) >> (11 + k)
                limit = (clip * sigma) >> 4
                limited = sat(diff, -limit, limit)
            self.mean[beam] = sat(mean + (limited >> step), 0, 65535)
            self.var[beam] = sat(var + ((((limited * limited) >> 8) - var) >> step),
                                 vmin, (1 << 24) - 1)
        self.count[beam] = min(self.count[beam] + 1, 1 << shift)
        return z


# ============================================================================
# RFI excision
# ============================================================================
SPEC_SIGMA_SHIFT = 7


class Rfi:
    """Static mask, channel clip, spectrum clip and spectral kurtosis.

    Rounds are held in a block and released with their masks when the
    block ends, as the hardware's block delay does.
    """

    def __init__(self, sizes=TEST_SIZE, seed=2):
        rng = np.random.default_rng(seed)
        self.sizes = sizes
        self.spec_mean = [int(v) for v in rng.integers(-(1 << 20), 1 << 20, size=sizes.n_beam)]
        self.spec_var = [int(v) for v in rng.integers(0, 1 << 30, size=sizes.n_beam)]
        self.spec_count = [0] * sizes.n_beam
        self.block = []
        self.masked = 0
        self.spec_clipped = 0

    def _spectrum_flag(self, beam, z, static, config, blank):
        shift = config.reg_field("RFI_SPEC", R["RFI_SPEC_SHIFT_LSB"], 4)
        thr = config.reg_field("RFI_SPEC", R["RFI_SPEC_THR_LSB"], 8)
        vmin = config.reg_field("RFI_SPEC", R["RFI_SPEC_VMIN_LSB"], 16)
        if blank:
            self.spec_count[beam] = 0
        total = int(np.sum(np.where(static, 0, z)))
        u = total >> (self.sizes.chan_w - 4)
        big_u = u << 8
        count = self.spec_count[beam]
        flagged = False
        if count == 0:
            self.spec_mean[beam] = big_u
            self.spec_var[beam] = vmin
        else:
            mean, var = self.spec_mean[beam], self.spec_var[beam]
            diff = big_u - mean
            y, k = rsqrt(var)
            sigma = (var * y) >> (SPEC_SIGMA_SHIFT + k)
            limit = (thr * sigma) >> 4
            flagged = count >= (1 << shift) and abs(diff) > limit
            if count < (1 << shift):
                step, limited = shift_for(count), diff
            else:
                step, limited = shift, max(-limit, min(limit, diff))
            self.spec_mean[beam] = mean + (limited >> step)
            self.spec_var[beam] = max(vmin, var + ((((limited * limited) >> 16) - var) >> step))
        self.spec_count[beam] = min(count + 1, 1 << shift)
        return flagged

    def push_round(self, rnd, z_of, config):
        """Add a round (with its z per beam); return the rounds released."""
        ctrl = config.regs["RFI_CTRL"]
        entries = []
        for spectrum in rnd.spectra:
            z = z_of[spectrum.beam]
            static = np.zeros(len(z), dtype=bool)
            if config.masks is not None:
                static = config.masks[spectrum.beam].astype(bool)
            flagged = False
            if not spectrum.gap:
                flagged = self._spectrum_flag(spectrum.beam, z, static, config, spectrum.blank)
            elif spectrum.blank:
                self.spec_count[spectrum.beam] = 0
            mask = static.copy()
            if field_of(ctrl, R["RFI_CLIP_EN"], 1):
                thr = field_of(ctrl, R["RFI_CHAN_THR_LSB"], 12)
                mask |= np.abs(z) > thr
            if field_of(ctrl, R["RFI_SPEC_EN"], 1) and flagged:
                mask[:] = True
                self.spec_clipped += 1
            entries.append((spectrum, z, mask))
        self.block.append((rnd, entries))
        size = field_of(ctrl, R["RFI_SK_M_LSB"], 4) + 1
        if len(self.block) >= size:
            return self.flush(config)
        return []

    def flush(self, config):
        """End the block in progress, apply spectral kurtosis, release it."""
        released = []
        ctrl = config.regs["RFI_CTRL"]
        sk_hi = config.reg_field("RFI_SK", R["RFI_SK_HI_LSB"], 16)
        sk_lo = config.reg_field("RFI_SK", R["RFI_SK_LO_LSB"], 16)
        sums = {}
        for _, entries in self.block:
            for spectrum, _, _ in entries:
                if spectrum.gap:
                    continue
                x = spectrum.x.astype(np.int64)
                s1, s2, n = sums.get(spectrum.beam, (0, 0, 0))
                sums[spectrum.beam] = (s1 + x, s2 + x * x, n + 1)
        flags = {}
        for beam, (s1, s2, n) in sums.items():
            s1 = np.asarray(s1)
            if n >= 2:
                left = n * np.asarray(s2) * 4096
                right_hi = sk_hi * s1 * s1
                right_lo = sk_lo * s1 * s1
                flags[beam] = (s1 > 0) & ((left > right_hi) | (left < right_lo))
        for rnd, entries in self.block:
            out = {}
            for spectrum, z, mask in entries:
                if field_of(ctrl, R["RFI_SK_EN"], 1) and spectrum.beam in flags:
                    mask = mask | flags[spectrum.beam]
                if not spectrum.gap:
                    self.masked += int(mask.sum())
                out[spectrum.beam] = (np.where(mask, 0, z), mask)
            released.append((rnd, out))
        self.block = []
        return released


# ============================================================================
# Zero-DM subtraction and requantization
# ============================================================================
RECIP = [0] + [int(math.floor(65536.0 / n + 0.5)) for n in range(1, 4097)]


def requantize(z, mask, gap, config):
    """4-bit samples of one spectrum."""
    if gap:
        return np.zeros(len(z), dtype=np.int64)
    gain = config.reg_field("REQ_CTRL", R["REQ_GAIN_LSB"], 16)
    zero_dm = config.reg_field("REQ_CTRL", R["REQ_ZERO_DM"], 1)
    keep = ~mask
    count = int(keep.sum())
    m0 = 0
    if zero_dm and count > 0:
        m0 = round_away(int(np.sum(z[keep])) * RECIP[count], 16)
    q = sat(round_away((z - m0) * gain, 12), -8, 7)
    return np.where(keep, q, 0)


# ============================================================================
# Decimator
# ============================================================================
RES_GAIN = [128, 181, 128, 181, 128]
RES_SHIFT = [7, 8, 8, 9, 9]


class Decimator:
    """Sums over 2^r rounds, per-resolution requantization, job list per round."""

    def __init__(self, sizes=TEST_SIZE):
        self.sizes = sizes
        self.rnd = 0
        self.acc = np.zeros((N_RES, sizes.n_beam, sizes.n_chan), dtype=np.int64)
        self.gap = np.zeros((N_RES, sizes.n_beam), dtype=bool)
        self.blank = np.zeros((N_RES, sizes.n_beam), dtype=bool)
        self.res_on = [False] * N_RES
        self.res_blank = [False] * N_RES
        self.tag = 0

    def _tag(self):
        tag = self.tag
        self.tag = (self.tag + 1) % P["JOB_TAGS"]
        return tag

    def marker(self, config):
        """A configuration marker queues an empty job."""
        return [Job(res=0, rnd=self.rnd, epoch=config.epoch, cfg=True, tag=self._tag())]

    def push_round(self, rnd, samples, flags, config, time):
        """samples: beam -> q; flags: beam -> (gap, blank). Return the jobs queued."""
        jobs = []
        index = self.rnd
        beams = sorted(samples)
        for res in range(N_RES):
            enabled = config.res_enabled(res)
            if enabled and not self.res_on[res]:
                self.res_blank[res] = True
            self.res_on[res] = enabled
            span = 1 << res
            first = index % span == 0
            for beam in beams:
                gap, blank = flags[beam]
                if first:
                    self.acc[res, beam] = 0
                    self.gap[res, beam] = False
                    self.blank[res, beam] = False
                self.acc[res, beam] += samples[beam]
                self.gap[res, beam] |= gap
                self.blank[res, beam] |= blank
            if not enabled or index % span != span - 1:
                continue
            job = Job(res=res, rnd=index, epoch=config.epoch, beams=tuple(beams),
                      time=time, tag=self._tag())
            for beam in beams:
                summed = self.acc[res, beam]
                job.samples[beam] = sat(round_away(summed * RES_GAIN[res], RES_SHIFT[res]), -8, 7)
                job.gap[beam] = bool(self.gap[res, beam])
                job.blank[beam] = bool(self.blank[res, beam]) or self.res_blank[res]
            self.res_blank[res] = False
            jobs.append(job)
        if not jobs:
            jobs.append(Job(res=0, rnd=index, epoch=config.epoch, time=time, tag=self._tag()))
        self.rnd = (self.rnd + 1) % RND_MOD
        return jobs
