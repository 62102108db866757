# ----------------------------------------------------------------------------
# top.py: transaction-level model of the whole block
# ----------------------------------------------------------------------------
"""Transaction-level model of ovf_top.

TopModel takes packets, idle stretches and commits in input order and produces, in order,
the rounds, the jobs (as seen at dec_job_*), the trial blocks (eng_tr_*),
the matched-filter outputs, the points, the triggers and the records.
Commits are taken between rounds, so a test that commits must do so while
the input is idle after a complete round.
"""
from dataclasses import dataclass, field

import numpy as np

from .consts import N_RES, TEST_SIZE
from .detect import Clusterer, MatchedFilter, find_peaks
from .fdmt import FdmtEngine
from .frontend import Config, Decimator, Ingest, Normalizer, Rfi, requantize


@dataclass
class Trace:
    """Everything the model produced, in order."""

    rounds: list = field(default_factory=list)
    jobs: list = field(default_factory=list)
    blocks: list = field(default_factory=list)
    mf: list = field(default_factory=list)
    points: list = field(default_factory=list)


class TopModel:
    def __init__(self, sizes=TEST_SIZE, config=None, seed=1):
        self.sizes = sizes
        self.config = config or Config()
        self.ingest = Ingest(sizes)
        self.norm = Normalizer(sizes, seed)
        self.rfi = Rfi(sizes, seed + 1)
        self.decim = Decimator(sizes)
        self.engine = FdmtEngine(sizes, seed + 2)
        self.mf = MatchedFilter(sizes, seed + 3)
        self.clusterer = Clusterer(sizes)
        self.trace = Trace()
        self.plan = None
        self.swap_pending = set()
        self.previous_beams = 0
        if self.config.plan is not None:
            self._load_plan(self.config.plan)

    def _load_plan(self, plan):
        self.plan = plan
        self.engine.load_plan(plan.entries, plan.level_end, plan.warmup)

    # ------------------------------------------------------------------------
    # Inputs
    # ------------------------------------------------------------------------
    def packet(self, beam, seq, data, good_length=True):
        for rnd in self.ingest.packet(beam, seq, data, self.config, good_length):
            self._round(rnd)

    def idle(self, cycles):
        """Input idle for cycles in a row since the last packet; return the rounds it closed."""
        rounds = self.ingest.idle(cycles, self.config)
        for rnd in rounds:
            self._round(rnd)
        return len(rounds)

    def commit(self, config):
        """Commit between rounds: flush the RFI block, queue the marker, switch."""
        config.epoch = (self.config.epoch + 1) % 16
        self._drain_rfi()
        self.config = config
        for job in self.decim.marker(config):
            self._job(job)
        if config.plan_swap and config.plan is not None:
            self._load_plan(config.plan)
            self.swap_pending = {(b, r) for b in range(self.sizes.n_beam) for r in range(N_RES)}

    def flush(self):
        self._drain_rfi()

    # ------------------------------------------------------------------------
    # Pipeline
    # ------------------------------------------------------------------------
    def _round(self, rnd):
        config = rnd.config
        enabled = config.regs["BEAM_EN"]
        for spectrum in rnd.spectra:
            if not (self.previous_beams >> spectrum.beam) & 1:
                spectrum.blank = True
        for beam in range(self.sizes.n_beam):
            if (self.previous_beams >> beam) & 1 and not (enabled >> beam) & 1:
                self.engine.sleep_beam(beam)
                self.mf.sleep_beam(beam)
        self.previous_beams = enabled
        self.trace.rounds.append(rnd)
        z_of = {s.beam: self.norm.process(s, config) for s in rnd.spectra}
        for released in self.rfi.push_round(rnd, z_of, config):
            self._requant(*released)

    def _drain_rfi(self):
        for released in self.rfi.flush(self.config):
            self._requant(*released)

    def _requant(self, rnd, out):
        config = rnd.config
        samples, flags = {}, {}
        for spectrum in rnd.spectra:
            z, mask = out[spectrum.beam]
            samples[spectrum.beam] = requantize(z, mask, spectrum.gap, config)
            flags[spectrum.beam] = (spectrum.gap, spectrum.blank)
        for job in self.decim.push_round(rnd, samples, flags, config, rnd.time):
            self._job(job, config)

    def _job(self, job, config=None):
        config = config or self.config
        self.trace.jobs.append(job)
        for beam in job.beams:
            if (beam, job.res) in self.swap_pending:
                self.swap_pending.discard((beam, job.res))
                self.engine.blank_stream(beam, job.res)
        blocks = self.engine.run_job(job) if job.beams else []
        for block in blocks:
            self.trace.blocks.append(block)
            out = self.mf.process(block, config, self.plan.seed, self.plan.factor)
            self.trace.mf.append(out)
            for point in find_peaks(block, out, config, job.time):
                self.trace.points.append(point)
                self.clusterer.point(point, config)
        if not job.cfg:
            self.clusterer.end_of_job(job.rnd, config)

    # ------------------------------------------------------------------------
    # Results
    # ------------------------------------------------------------------------
    @property
    def triggers(self):
        return self.clusterer.triggers

    @property
    def records(self):
        return self.clusterer.records

    def warm_trials(self):
        """(beam, res, rnd) -> trial values of every warm block."""
        return {(b.beam, b.res, b.rnd): b.values for b in self.trace.blocks if b.warm}


def make_config(plan, beams=0xF, resolutions=0x1F, **regs):
    """A configuration with a plan and the given register values."""
    config = Config(plan=plan, plan_swap=True)
    config.regs["BEAM_EN"] = beams
    config.regs["RES_EN"] = resolutions
    for name, value in regs.items():
        config.regs[name.upper()] = value
    return config


def spectrum_beats(beam, seq, data):
    """The AXI4-Stream beats of one spectrum as (tdata, tlast) pairs."""
    values = np.asarray(data, dtype=np.int64) & 0xFF
    beats = [((beam & 0xFF) << 48 | (seq & ((1 << 48) - 1)), 0)]
    words = values.reshape(-1, 8)
    for index, row in enumerate(words):
        word = 0
        for k, value in enumerate(row):
            word |= int(value) << (8 * k)
        beats.append((word, int(index == len(words) - 1)))
    return beats
