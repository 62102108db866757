# ----------------------------------------------------------------------------
# test_mf.py: matched-filter S/N, seeding, live and sleep tests
# ----------------------------------------------------------------------------
import math
import os
import random
import sys
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[3] / "dv" / "model"))

from ovfmodel.consts import BOX_MAX, BOX_WIDTHS, CHIP_SIZE, P, R, TEST_SIZE  # noqa: E402
from ovfmodel.detect import MatchedFilter  # noqa: E402
from ovfmodel.fdmt import TrialBlock  # noqa: E402
from ovfmodel.frontend import Config  # noqa: E402
from ovfmodel.plan import compile_plan  # noqa: E402

# Simulated-time watchdog per test, about twice the longest passing run
# (mf_exact, 0.44 ms), so a hang or a pipeline that has lost its throughput
# fails the test instead of running into the wall-clock limit.
WATCHDOG_MS = 1
CHIP_WATCHDOG_MS = 30


# ============================================================================
# Sizes (test build unless the chip-size entry point asks otherwise)
# ============================================================================
SIZES = CHIP_SIZE if os.environ.get("OVF_MF_SIZE") == "chip" else TEST_SIZE
N_BEAM = SIZES.n_beam
N_DM = SIZES.n_dm
STATE_W = SIZES.state_w
GAP_W = SIZES.gap_w
VALUE_LIMIT = (1 << (STATE_W - 1)) - 1
AMP_MAX = (1 << P["AMP_W"]) - 1
AMP_GATE = P["AMP_GATE"]
FACTOR_MAX = 0xFFFF
WIN_SEED = 2
WIN_FACTOR = 3


def mf_ctrl(shift, clip, settle):
    return (shift << R["MF_SHIFT_LSB"]) | (clip << R["MF_CLIP_LSB"]) | (settle << R["MF_SETTLE_LSB"])


def make_config(shift=3, clip=0x30, settle=2, var_min=16, beams=0xF, cand=None):
    config = Config()
    config.regs["MF_CTRL"] = mf_ctrl(shift, clip, settle)
    config.regs["MF_VAR_MIN"] = var_min
    config.regs["BEAM_EN"] = beams
    if cand is not None:
        mask = 0xFFFF << R["THR_CAND_LSB"]
        config.regs["THRESH"] = (config.regs["THRESH"] & ~mask) | (cand << R["THR_CAND_LSB"])
    return config


def white_tables(trial_var=64.0):
    """Seeds and factors for uncorrelated trial noise."""
    seeds = [int(round(trial_var * 256))] * N_DM
    factors = [[int(math.floor(4096 / math.sqrt(w) + 0.5)) for w in BOX_WIDTHS]] * N_DM
    return seeds, factors


# ============================================================================
# Stimulus: epochs of jobs, each job the trials of its beams and a marker
# ============================================================================
class Epoch:
    def __init__(self, number, config, bank, seeds, factors):
        self.number = number
        self.config = config
        self.bank = bank
        self.seeds = seeds
        self.factors = factors


class JobStim:
    def __init__(self, epoch, res, rnd, tag, blocks):
        self.epoch = epoch
        self.res = res
        self.rnd = rnd
        self.tag = tag
        self.blocks = blocks      # list of (beam, values, warm, since_gap)


def job_beats(job):
    beats = []
    for beam, values, warm, since_gap in job.blocks:
        for trial in range(N_DM):
            beats.append(dict(mark=0, beam=beam, trial=trial, value=int(values[trial]),
                              res=job.res, rnd=job.rnd, tag=job.tag,
                              epoch=job.epoch.number, warm=int(warm), since_gap=since_gap))
    beats.append(dict(mark=1, beam=0, trial=0, value=0, res=job.res, rnd=job.rnd, tag=job.tag,
                      epoch=job.epoch.number, warm=0, since_gap=0))
    return beats


def expected_outputs(jobs, observe=None):
    """Model outputs, one per beat, in beat order. observe(job, beam, model)
    sees the model's state after every block."""
    model = MatchedFilter(SIZES)
    expected = []
    awake = [True] * N_BEAM
    for job in jobs:
        enabled = job.epoch.config.regs["BEAM_EN"]
        for beam in range(N_BEAM):
            if awake[beam] and not (enabled >> beam) & 1:
                model.sleep_beam(beam)
            awake[beam] = bool((enabled >> beam) & 1)
        for beam, values, warm, since_gap in job.blocks:
            block = TrialBlock(beam=beam, res=job.res, rnd=job.rnd, epoch=job.epoch.number,
                               trials=np.arange(N_DM), values=np.asarray(values, dtype=np.int64),
                               warm=bool(warm), since_gap=since_gap, step=0)
            out = model.process(block, job.epoch.config, job.epoch.seeds, job.epoch.factors)
            if observe is not None:
                observe(job, beam, model)
            for trial in range(N_DM):
                expected.append(dict(
                    mark=0, beam=beam, trial=trial, res=job.res, rnd=job.rnd, tag=job.tag,
                    epoch=job.epoch.number, since_gap=since_gap, live=int(out.live),
                    snr=int(out.snr[trial]) if out.live else 0,
                    amp=int(out.amp[trial]) if out.live else 0,
                    box=int(out.box[trial]) if out.live else 0))
        expected.append(dict(mark=1, res=job.res, rnd=job.rnd, tag=job.tag,
                             epoch=job.epoch.number))
    return expected


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.outputs = []
        self.stalls = 0
        self.cycles = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.test_en.value = 0
        dut.eng_tr_valid.value = 0
        dut.eng_tr_mark.value = 0
        dut.eng_tr_beam.value = 0
        dut.eng_tr_trial.value = 0
        dut.eng_tr_value.value = 0
        dut.eng_tr_res.value = 0
        dut.eng_tr_rnd.value = 0
        dut.eng_tr_tag.value = 0
        dut.eng_tr_epoch.value = 0
        dut.eng_tr_warm.value = 0
        dut.eng_tr_since_gap.value = 0
        dut.cfg_plan_bank.value = 0
        dut.cfg_beam_en.value = 0
        dut.cfg_mf_ctrl.value = R["RST_MF_CTRL"]
        dut.cfg_mf_var_min.value = R["RST_MF_VAR_MIN"]
        dut.cfg_thresh.value = R["RST_THRESH"]
        dut.win_wr_valid.value = 0
        dut.win_wr_sel.value = 0
        dut.win_wr_addr.value = 0
        dut.win_wr_data.value = 0
        dut.win_wr_bank.value = 0
        dut.mf_ready.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def load_tables(self, bank, seeds, factors):
        dut = self.dut
        dut.win_wr_bank.value = bank
        dut.win_wr_valid.value = 1
        for trial, seed in enumerate(seeds):
            dut.win_wr_sel.value = WIN_SEED
            dut.win_wr_addr.value = trial
            dut.win_wr_data.value = seed
            await RisingEdge(dut.clk)
            for width_index, factor in enumerate(factors[trial]):
                dut.win_wr_sel.value = WIN_FACTOR
                dut.win_wr_addr.value = 16 * trial + width_index
                dut.win_wr_data.value = factor
                await RisingEdge(dut.clk)
        dut.win_wr_valid.value = 0

    def apply(self, beat):
        dut = self.dut
        dut.eng_tr_mark.value = beat["mark"]
        dut.eng_tr_beam.value = beat["beam"]
        dut.eng_tr_trial.value = beat["trial"]
        dut.eng_tr_value.value = beat["value"] & ((1 << STATE_W) - 1)
        dut.eng_tr_res.value = beat["res"]
        dut.eng_tr_rnd.value = beat["rnd"]
        dut.eng_tr_tag.value = beat["tag"]
        dut.eng_tr_epoch.value = beat["epoch"]
        dut.eng_tr_warm.value = beat["warm"]
        dut.eng_tr_since_gap.value = beat["since_gap"]

    async def drive(self, jobs, bubble=0.0):
        """Offer every beat; the pending epoch's configuration is presented
        from the first beat of that epoch on."""
        dut = self.dut
        current = None
        for job in jobs:
            if job.epoch is not current:
                current = job.epoch
                dut.cfg_mf_ctrl.value = current.config.regs["MF_CTRL"]
                dut.cfg_mf_var_min.value = current.config.regs["MF_VAR_MIN"]
                dut.cfg_thresh.value = current.config.regs["THRESH"]
                dut.cfg_beam_en.value = current.config.regs["BEAM_EN"]
                dut.cfg_plan_bank.value = current.bank
            for beat in job_beats(job):
                while bubble and self.rng.random() < bubble:
                    dut.eng_tr_valid.value = 0
                    await RisingEdge(dut.clk)
                self.apply(beat)
                dut.eng_tr_valid.value = 1
                while True:
                    await ReadOnly()
                    taken = int(dut.eng_tr_ready.value) == 1
                    await RisingEdge(dut.clk)
                    self.cycles += 1
                    if taken:
                        break
                    self.stalls += 1
        dut.eng_tr_valid.value = 0

    async def monitor(self, count, ready_prob=1.0):
        dut = self.dut
        while len(self.outputs) < count:
            await RisingEdge(dut.clk)
            dut.mf_ready.value = 1 if self.rng.random() < ready_prob else 0
            await ReadOnly()
            if int(dut.mf_valid.value) and int(dut.mf_ready.value):
                self.outputs.append(dict(
                    mark=int(dut.mf_mark.value), beam=int(dut.mf_beam.value),
                    trial=int(dut.mf_trial.value), res=int(dut.mf_res.value),
                    rnd=int(dut.mf_rnd.value), tag=int(dut.mf_tag.value),
                    epoch=int(dut.mf_epoch.value), since_gap=int(dut.mf_since_gap.value),
                    live=int(dut.mf_live.value), snr=int(dut.mf_snr.value),
                    amp=int(dut.mf_amp.value), box=int(dut.mf_box.value)))

    async def run(self, jobs, ready_prob=1.0, bubble=0.0, observe=None):
        expected = expected_outputs(jobs, observe)
        monitor = cocotb.start_soon(self.monitor(len(expected), ready_prob))
        await self.drive(jobs, bubble)
        await monitor
        return expected


def compare(dut, outputs, expected):
    assert len(outputs) == len(expected), f"{len(outputs)} outputs, {len(expected)} expected"
    errors = 0
    live = 0
    for index, (got, want) in enumerate(zip(outputs, expected)):
        if want["mark"]:
            keys = ("mark", "res", "rnd", "tag", "epoch")
        else:
            keys = tuple(want)
            live += want["live"]
        bad = [key for key in keys if got[key] != want[key]]
        if bad:
            errors += 1
            if errors <= 10:
                dut._log.error(f"beat {index}: " + ", ".join(
                    f"{key} got {got[key]} want {want[key]}" for key in bad))
    assert errors == 0, f"{errors} mismatching beats"
    return live


def noise(rng, seeds, scale=1.0):
    sigma = np.sqrt(np.asarray(seeds, dtype=np.float64) / 256.0) * scale
    values = np.rint(rng.normal(0.0, 1.0, N_DM) * sigma).astype(np.int64)
    return np.clip(values, -VALUE_LIMIT - 1, VALUE_LIMIT)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mf_throughput(dut):
    """One trial per cycle sustained with four beams and no backpressure."""
    bench = Bench(dut, 12)
    rng = np.random.default_rng(12)
    await bench.start()
    seeds, factors = white_tables()
    await bench.load_tables(0, seeds, factors)
    epoch = Epoch(1, make_config(settle=0), 0, seeds, factors)
    jobs = []
    for step in range(12):
        blocks = [(beam, noise(rng, seeds), True, 255) for beam in range(N_BEAM)]
        jobs.append(JobStim(epoch, 0, step, step, blocks))
    expected = await bench.run(jobs)
    compare(dut, bench.outputs, expected)
    beats = len(expected)
    dut._log.info(f"{beats} beats in {bench.cycles} cycles, {bench.stalls} stalls")
    # only the epoch switch of the first beat may wait
    assert bench.stalls <= 1, f"{bench.stalls} stall cycles"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mf_exact(dut):
    """Bit-exact S/N and statistics over seeding, box fill, live, a reseed,
    a plan-bank swap, bubbles and backpressure."""
    bench = Bench(dut, 11)
    rng = np.random.default_rng(11)
    await bench.start()
    plan_a = compile_plan(TEST_SIZE)
    plan_b = compile_plan(TEST_SIZE, max_delay=40, noise_var=3.0)
    await bench.load_tables(0, plan_a.seed, plan_a.factor)
    await bench.load_tables(1, plan_b.seed, plan_b.factor)
    first = Epoch(1, make_config(shift=3, clip=0x30, settle=2, beams=0b0101), 0,
                  plan_a.seed, plan_a.factor)
    second = Epoch(2, make_config(shift=2, clip=0x28, settle=0, var_min=40, beams=0b0101), 1,
                   plan_b.seed, plan_b.factor)
    jobs = []
    tag = 0
    for step in range(84):
        epoch = first if step < 60 else second
        for res in ((0, 2) if step % 2 == 0 else (0,)):
            blocks = []
            for beam in (0, 2):
                warm = step >= 3 and not (beam == 2 and res == 0 and step == 20)
                values = noise(rng, epoch.seeds)
                if step % 7 == 3:
                    values[rng.integers(0, N_DM, 4)] = VALUE_LIMIT
                blocks.append((beam, values, warm, int(rng.integers(0, 1 << GAP_W))))
            jobs.append(JobStim(epoch, res, step, tag, blocks))
            tag = (tag + 1) % 32
    expected = await bench.run(jobs, ready_prob=0.8, bubble=0.05)
    live = compare(dut, bench.outputs, expected)
    dut._log.info(f"{len(expected)} beats, {live} live trials checked bit for bit")
    assert live > 10000


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mf_bright_pulse(dut):
    """Bright pulses of width 32 and 8 report at least 75% of their S/N,
    because the statistics see the pulse only after it leaves the history."""
    bench = Bench(dut, 13)
    rng = np.random.default_rng(13)
    await bench.start()
    trial_var = 64.0
    seeds, factors = white_tables(trial_var)
    await bench.load_tables(0, seeds, factors)
    # shift 8 is the review's case in which a noise estimate that took in the
    # pulse reported 45% of a width-32 pulse's S/N
    epoch = Epoch(1, make_config(shift=8, clip=0x40, settle=0, beams=0b0010), 0, seeds, factors)
    sigma = math.sqrt(trial_var)
    pulses = {40: (32, 30.0), 90: (8, 20.0)}
    start = 45
    jobs = []
    for step in range(start + 40):
        values = noise(rng, seeds)
        for trial, (width, snr) in pulses.items():
            if start <= step < start + width:
                values[trial] += int(round(snr * sigma / math.sqrt(width)))
        jobs.append(JobStim(epoch, 1, step, step % 32, [(1, values, True, 255)]))
    expected = await bench.run(jobs, ready_prob=0.9)
    compare(dut, bench.outputs, expected)
    per_job = N_DM + 1
    for trial, (width, snr) in pulses.items():
        step = start + width - 1
        got = bench.outputs[step * per_job + trial]
        assert got["live"] == 1
        ratio = got["snr"] / 256.0 / snr
        dut._log.info(f"width {width}: reported {got['snr'] / 256.0:.2f} of {snr}, "
                      f"box {BOX_WIDTHS[got['box']]}, ratio {ratio:.2f}")
        assert ratio >= 0.75, f"width {width} pulse at {ratio:.2f} of its S/N"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mf_repeat_pulse(dut):
    """A second pulse at the same trial, 64 steps after the first ends and on
    the same noise, reports within 5% of the first, because the crossing
    holds the statistics while the first leaves the history."""
    bench = Bench(dut, 18)
    rng = np.random.default_rng(18)
    await bench.start()
    trial_var = 64.0
    seeds, factors = white_tables(trial_var)
    await bench.load_tables(0, seeds, factors)
    epoch = Epoch(1, make_config(shift=8, clip=0x40, settle=0, beams=0b0010, cand=0x0600), 0,
                  seeds, factors)
    sigma = math.sqrt(trial_var)
    pulses = {20: (32, 30.0), 60: (32, 30.0), 100: (8, 20.0), 120: (16, 12.0)}
    start = 45
    spacing = 64
    steps = start + 2 * BOX_MAX + spacing + 4
    values = np.stack([noise(rng, seeds) for _ in range(steps)])
    ends = {}
    for trial, (width, snr) in pulses.items():
        first_end = start + width - 1
        second = first_end + spacing
        ends[trial] = (first_end, second + width - 1)
        values[second:second + width, trial] = values[start:start + width, trial]
        for begin in (start, second):
            values[begin:begin + width, trial] += int(round(snr * sigma / math.sqrt(width)))
    jobs = [JobStim(epoch, 1, step, step % 32, [(1, values[step], True, 255)])
            for step in range(steps)]
    expected = await bench.run(jobs, ready_prob=0.9)
    compare(dut, bench.outputs, expected)
    per_job = N_DM + 1
    for trial, (width, snr) in pulses.items():
        first, second = (bench.outputs[end * per_job + trial] for end in ends[trial])
        assert first["live"] == 1 and second["live"] == 1
        ratio = second["snr"] / first["snr"]
        dut._log.info(f"trial {trial} width {width}: first {first['snr'] / 256.0:.2f}, "
                      f"second {second['snr'] / 256.0:.2f}, ratio {ratio:.3f}")
        assert first["snr"] / 256.0 >= 0.75 * snr, f"trial {trial}: first pulse low"
        assert abs(ratio - 1.0) <= 0.05, f"trial {trial}: second pulse at {ratio:.3f} of the first"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mf_width_ties(dut):
    """Equal products pick the smallest width, saturated widths report the
    one of the largest product, and boxes that are all negative report width
    0 at S/N 0, bit-exact against the model."""
    bench = Bench(dut, 20)
    await bench.start()

    # factor rows by trial mod 4: all equal, equal from width index 5 on,
    # rising with the width, and white noise
    rows = ([2048] * 10, [1024] * 5 + [2048] * 5, [1024 + 256 * index for index in range(10)],
            white_tables()[1][0])
    factors = [list(rows[trial % 4]) for trial in range(N_DM)]

    # the upper half of the trials has a tiny variance, so its boxes saturate
    seeds = [16 * 256 if trial < N_DM // 2 else 16 for trial in range(N_DM)]
    await bench.load_tables(0, seeds, factors)

    # Every trial is zero apart from one spike, so the mean stays zero and
    # the spike's own step gives equal numerators in all ten boxes. Every
    # eighth trial has a negative spike behind a small positive one. The
    # longest shift keeps the variance fixed over the run.
    epoch = Epoch(1, make_config(shift=15, clip=0x30, settle=0, beams=0b0100), 0, seeds, factors)
    spike = {trial: 36 + (trial * 7) % 44 for trial in range(N_DM)}
    negative = [trial for trial in range(N_DM) if trial % 8 == 7]
    jobs = []
    for step in range(84):
        values = np.zeros(N_DM, dtype=np.int64)
        for trial, at in spike.items():
            if trial in negative:
                values[trial] = -VALUE_LIMIT if step == at else (100 if step == at - 1 else 0)
            elif step == at:
                values[trial] = VALUE_LIMIT
        jobs.append(JobStim(epoch, 0, step, step % 32, [(2, values, step >= 3, 255)]))
    expected = await bench.run(jobs, ready_prob=0.9, bubble=0.02)
    live = compare(dut, bench.outputs, expected)

    # the cases, read from the model's outputs at each spike
    per_job = N_DM + 1
    at_spike = {trial: expected[spike[trial] * per_job + trial] for trial in range(N_DM)}
    assert all(out["live"] for out in at_spike.values())
    cases = {
        "all equal, index 0": (0, False, 0),
        "equal from index 5": (1, False, 5),
        "rising": (2, False, 9),
        "saturated, all equal": (0, True, 0),
        "saturated, equal from index 5": (1, True, 5),
        "saturated, rising": (2, True, 9),
    }
    for name, (row, saturated, box) in cases.items():
        outs = [out for trial, out in at_spike.items()
                if trial % 4 == row and (trial >= N_DM // 2) == saturated and trial not in negative]
        assert outs and all(out["box"] == box for out in outs), f"{name}: {outs[:2]}"
        assert all((out["snr"] == 65535) == saturated and out["snr"] > 0 for out in outs), name
    assert all(at_spike[trial]["snr"] == 0 and at_spike[trial]["box"] == 0 for trial in negative)
    dut._log.info(f"{live} live trials checked, {len(cases)} tie cases and "
                  f"{len(negative)} negative boxes at their spikes")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mf_amplitude(dut):
    """Amplitudes of bright pulses, bit-exact against the model, from well
    below saturation to 2^AMP_W - 1 on trials whose factors are at their
    largest."""
    bench = Bench(dut, 21)
    rng = np.random.default_rng(21)
    await bench.start()
    trial_var = 64.0
    seeds, white = white_tables(trial_var)
    # the upper quarter of the trials has every factor at its largest
    loud = range(3 * N_DM // 4, N_DM)
    factors = [[FACTOR_MAX] * len(BOX_WIDTHS) if trial in loud else list(white[trial])
               for trial in range(N_DM)]
    await bench.load_tables(0, seeds, factors)
    epoch = Epoch(1, make_config(shift=8, clip=0x40, settle=0, beams=0b1000), 0, seeds, factors)
    sigma = math.sqrt(trial_var)

    # Pulses of S/N 20 to 90 on white trials, and on the loud trials pulses
    # rising to full scale, each starting at its own step.
    start = 40
    pulses = {}
    for index, trial in enumerate(range(4, 3 * N_DM // 4, 6)):
        width = BOX_WIDTHS[index % len(BOX_WIDTHS)]
        snr = 20.0 + 70.0 * index / (3 * N_DM // 4 // 6)
        pulses[trial] = (start + index % 8, width, int(round(snr * sigma / math.sqrt(width))))
    for index, trial in enumerate(loud):
        width = BOX_WIDTHS[index % len(BOX_WIDTHS)]
        height = VALUE_LIMIT * (index + 1) // len(loud)
        pulses[trial] = (start + index % 8, width, height)
    jobs = []
    for step in range(start + 8 + BOX_MAX + 4):
        values = noise(rng, seeds)
        for trial, (begin, width, height) in pulses.items():
            if begin <= step < begin + width:
                values[trial] += height
        values = np.clip(values, -VALUE_LIMIT - 1, VALUE_LIMIT)
        jobs.append(JobStim(epoch, 2, step, step % 32, [(3, values, True, 255)]))
    expected = await bench.run(jobs, ready_prob=0.8, bubble=0.02)
    live = compare(dut, bench.outputs, expected)

    trials = [out for out in bench.outputs if not out["mark"] and out["live"]]
    bright = [out for out in trials if out["snr"] >= AMP_GATE]
    white_bright = [out for out in bright if out["trial"] not in loud]
    saturated = [out for out in trials if out["amp"] == AMP_MAX]
    below = [out for out in trials if AMP_MAX // 2 < out["amp"] < AMP_MAX]
    dut._log.info(f"{live} live trials checked, {len(bright)} at S/N 32 or above, "
                  f"{len(saturated)} amplitudes at 2^AMP_W - 1, {len(below)} just below")
    assert white_bright and all(out["amp"] > 0 for out in bright), \
        "no trial with white factors reached S/N 32 with a nonzero amplitude"
    assert saturated, "no amplitude reached its saturation at 2^AMP_W - 1"
    assert below, "no amplitude lay between 2^(AMP_W - 1) and its saturation"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mf_sleep_wake(dut):
    """A beam disabled, slept and enabled again reseeds and matches the model."""
    bench = Bench(dut, 14)
    rng = np.random.default_rng(14)
    await bench.start()
    plan = compile_plan(TEST_SIZE)
    await bench.load_tables(0, plan.seed, plan.factor)
    both = make_config(settle=1, beams=0b0011)
    one = make_config(settle=1, beams=0b0001)
    epochs = [Epoch(1, both, 0, plan.seed, plan.factor), Epoch(2, one, 0, plan.seed, plan.factor),
              Epoch(3, both.copy(), 0, plan.seed, plan.factor)]
    jobs = []
    for step in range(120):
        if step < 40:
            epoch, beams = epochs[0], (0, 1)
        elif step < 50:
            epoch, beams = epochs[1], (0,)
        else:
            epoch, beams = epochs[2], (0, 1)
        blocks = []
        for beam in beams:
            warm = step >= 2 and not (beam == 1 and 50 <= step < 55)
            blocks.append((beam, noise(rng, plan.seed), warm, 200))
        jobs.append(JobStim(epoch, 0, step, step % 32, blocks))
    asleep = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.mf_epoch_act.value) == 2 and not (int(dut.cfg_beam_en.value) >> 1) & 1:
                asleep.append((int(dut.u_ram.g_beam[1].g_bank[0].u_hist.sleep.value),
                               int(dut.u_ram.g_beam[1].g_bank[1].u_stats.sleep.value),
                               int(dut.g_stream[1].u_gate.gclk.value),
                               int(dut.u_ram.g_beam[0].g_bank[0].u_hist.sleep.value)))

    watcher = cocotb.start_soon(watch())
    expected = await bench.run(jobs, ready_prob=0.9, bubble=0.02)
    watcher.cancel()
    compare(dut, bench.outputs, expected)
    # beam 1's macros sleep and its stream registers are not clocked while it
    # is disabled in both the active and the pending configuration
    assert len(asleep) > 500
    # the edge that loads the new enables still passes the gate
    bad = [a for a in asleep[1:] if not (a[0] and a[1] and not a[2])]
    assert not bad, f"beam 1 awake in {len(bad)} of {len(asleep)} cycles: {bad[:3]}"
    assert not any(a[3] for a in asleep), "beam 0 asleep"
    # beam 1 is live again only BOX_MAX + SETTLE steps after its new seed
    per_beam = [o for o in bench.outputs if not o["mark"] and o["beam"] == 1 and o["trial"] == 0]
    live_steps = [index for index, o in enumerate(per_beam) if o["live"]]
    assert live_steps, "beam 1 never became live"
    after_wake = [index for index in live_steps if index >= 40]
    assert after_wake and after_wake[0] == 40 + 5 + 32 + 1, after_wake[:3]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mf_reset_mid_traffic(dut):
    """A reset in mid-traffic clears every stream's seeding, outputs nothing
    while asserted, and a trial offered in the first cycle after it is taken
    and processed as after a cold start."""
    bench = Bench(dut, 16)
    rng = np.random.default_rng(16)
    await bench.start()
    plan = compile_plan(TEST_SIZE)
    await bench.load_tables(0, plan.seed, plan.factor)
    epoch = Epoch(1, make_config(settle=0, beams=0b1001), 0, plan.seed, plan.factor)

    def sequence(steps):
        return [JobStim(epoch, step % 2, step, step % 32,
                        [(beam, noise(rng, plan.seed), step >= 1, 255) for beam in (0, 3)])
                for step in range(steps)]

    drive = cocotb.start_soon(bench.drive(sequence(30), bubble=0.05))
    monitor = cocotb.start_soon(bench.monitor(1 << 30, 0.7))
    await ClockCycles(dut.clk, 3000)
    drive.cancel()
    monitor.cancel()
    dut.rst_n.value = 0
    dut.eng_tr_valid.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.mf_valid.value) == 0, "output valid during reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.outputs = []
    bench.stalls = 0
    jobs = sequence(72)
    expected = await bench.run(jobs, ready_prob=0.8, bubble=0.05)
    live = compare(dut, bench.outputs, expected)
    assert live > 1000


@cocotb.test(timeout_time=CHIP_WATCHDOG_MS, timeout_unit="ms")
async def mf_chip_smoke(dut):
    """At the chip size: one beam from seed to live with wide trial values,
    bit-exact against the model. Run by the chip-size entry point only."""
    assert SIZES is CHIP_SIZE, "chip-size build expected"
    bench = Bench(dut, 17)
    rng = np.random.default_rng(17)
    await bench.start()
    seeds, factors = white_tables(2304.0)
    await bench.load_tables(1, seeds, factors)
    epoch = Epoch(1, make_config(shift=4, clip=0x30, settle=0, beams=0b0100), 1, seeds, factors)
    jobs = []
    for step in range(36):
        values = noise(rng, seeds)
        if step % 5 == 0:
            values[rng.integers(0, N_DM, 8)] = VALUE_LIMIT
            values[rng.integers(0, N_DM, 8)] = -VALUE_LIMIT - 1
        jobs.append(JobStim(epoch, 3, step, step % 32, [(2, values, True, 100)]))
    expected = await bench.run(jobs, ready_prob=0.9)
    live = compare(dut, bench.outputs, expected)
    assert live >= 2 * N_DM


@cocotb.test(timeout_time=CHIP_WATCHDOG_MS, timeout_unit="ms")
async def mf_var_saturation(dut):
    """At the chip size: full-scale trial values drive the variance update
    past 2^32 - 1, where it saturates, and noise then brings it down again,
    bit-exact against the model. Run by the chip-size entry point only."""
    assert SIZES is CHIP_SIZE, "chip-size build expected"
    bench = Bench(dut, 19)
    rng = np.random.default_rng(19)
    await bench.start()
    var_max = (1 << 32) - 1
    seeds = [0xF000_0000] * N_DM
    _, factors = white_tables()
    await bench.load_tables(0, seeds, factors)
    # the largest clip keeps D' = D, and the threshold keeps the hold-off out
    epoch = Epoch(1, make_config(shift=1, clip=0xFF, settle=0, beams=0b0001, cand=0xFFFF), 0,
                  seeds, factors)
    jobs = []
    for step in range(44):
        if step < 8:
            values = np.full(N_DM, VALUE_LIMIT if step % 2 else -VALUE_LIMIT - 1)
        else:
            values = noise(rng, [256] * N_DM)
        jobs.append(JobStim(epoch, 0, step, step % 32, [(0, values, True, 255)]))
    saturated = []

    def observe(job, beam, model):
        saturated.append(int(np.count_nonzero(model.var[beam, job.res] == var_max)))

    expected = await bench.run(jobs, ready_prob=0.9, observe=observe)
    live = compare(dut, bench.outputs, expected)
    dut._log.info(f"trials at 2^32 - 1 per step: {saturated}")
    # steps 0 to 7 leave the history at steps 31 to 38 and saturate the
    # variance, and the noise after them brings it down
    assert live >= 8 * N_DM
    assert max(saturated) == N_DM, "the variance never saturated"
    assert saturated[-1] < N_DM, "the variance never left saturation"


# ============================================================================
# pytest entry points
# ============================================================================
TEST_SIZE_TESTS = ["mf_throughput", "mf_exact", "mf_bright_pulse", "mf_repeat_pulse",
                   "mf_width_ties", "mf_amplitude", "mf_sleep_wake", "mf_reset_mid_traffic"]


def test_mf():
    from ovf_build import TEST_SIZE as BUILD_SIZE, REPO, run_cocotb
    run_cocotb(
        toplevel="ovf_mf",
        filelists=["rtl/detect/detect.f"],
        test_module="test_mf",
        build_name="detect/mf",
        parameters=BUILD_SIZE,
        extra_sources=[REPO / "dv/sva/ovf_mf_chk.sv", REPO / "dv/sva/ovf_mf_ram_chk.sv",
                       REPO / "dv/sva/ovf_chk_arm.sv"],
        testcase=TEST_SIZE_TESTS,
        test_dir=HERE,
    )


def test_mf_chip_size():
    from ovf_build import REPO, run_cocotb
    run_cocotb(
        toplevel="ovf_mf",
        filelists=["rtl/detect/detect.f"],
        test_module="test_mf",
        build_name="detect/mf_chip",
        parameters={"N_BEAM": 4, "N_CHAN": 1024, "N_DM": 1024, "STREAM_WORDS": 331776},
        extra_sources=[REPO / "dv/sva/ovf_mf_chk.sv", REPO / "dv/sva/ovf_mf_ram_chk.sv",
                       REPO / "dv/sva/ovf_chk_arm.sv"],
        testcase=["mf_chip_smoke", "mf_var_saturation"],
        test_dir=HERE,
        extra_env={"OVF_MF_SIZE": "chip"},
    )
