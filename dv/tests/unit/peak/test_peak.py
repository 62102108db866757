# ----------------------------------------------------------------------------
# test_peak.py: peak-finder local maxima, runs, amplitudes, gap and markers
# ----------------------------------------------------------------------------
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

from ovfmodel.consts import N_RES, P, R, TEST_SIZE  # noqa: E402
from ovfmodel.detect import MfOutput, find_peaks  # noqa: E402
from ovfmodel.fdmt import TrialBlock  # noqa: E402
from ovfmodel.frontend import Config  # noqa: E402

# Simulated-time watchdog per test, about five times the longest passing run
# (peak_floor_values, 0.49 ms), so that a lost point fails the test instead of
# leaving the monitor waiting.
WATCHDOG_MS = 2.5

N_BEAM = TEST_SIZE.n_beam
N_DM = TEST_SIZE.n_dm
GAP_MAX = (1 << TEST_SIZE.gap_w) - 1
RUN_REACH = P["RUN_REACH"]
AMP_MAX = (1 << P["AMP_W"]) - 1
AMP_GATE = P["AMP_GATE"]

# S/N on AMP_GATE, on the run floors S - (S >> RUN_SHIFT) of one another and
# at the top of the range, and amplitudes on the floors of one another and at
# 0, 1 and 2^24 - 1
EDGE_SNR = [AMP_GATE - 1, AMP_GATE, AMP_GATE + 1, 0x1E00, 0x1DFF, 0x1E01, 0x2400, 0x21C0, 0x21BF,
            0xFFFF, 0xF000, 0xF001, 0x0800, 0x0780, 0x077F]
EDGE_AMP = [0x100000, 0x0F0000, 0x0EFFFF, 0x0F0001, AMP_MAX, AMP_MAX - (AMP_MAX >> 4), 0xF00000,
            0xEFFFFF, 0, 1, 0x10]


def thresh(cand, trig=0x0800):
    return (cand << R["THR_CAND_LSB"]) | (trig << R["THR_TRIG_LSB"])


class Job:
    def __init__(self, epoch, thresh_value, res, rnd, tag, blocks):
        self.epoch = epoch
        self.thresh = thresh_value
        self.res = res
        self.rnd = rnd
        self.tag = tag
        self.blocks = blocks      # list of (beam, snr[], box[], live, since_gap, amp[])


def expected_outputs(jobs):
    expected = []
    previous = {}
    for job in jobs:
        config = Config()
        config.regs["THRESH"] = job.thresh
        for beam, snr, box, live, since_gap, amp in job.blocks:
            block = TrialBlock(beam=beam, res=job.res, rnd=job.rnd, epoch=job.epoch,
                               trials=np.arange(N_DM), values=np.zeros(N_DM, dtype=np.int64),
                               warm=True, since_gap=since_gap, step=0)
            mf = MfOutput(snr=np.asarray(snr), box=np.asarray(box), live=live, seeded_steps=0,
                          previous=previous.get((beam, job.res)), amp=np.asarray(amp))
            previous[(beam, job.res)] = np.asarray(snr) if live else np.zeros(N_DM, dtype=np.int64)
            for point in find_peaks(block, mf, config):
                expected.append(dict(mark=0, beam=point.beam, res=point.res, trial=point.trial,
                                     box=point.box, snr=point.snr, rnd=point.rnd, tag=job.tag,
                                     epoch=point.epoch, gap=int(point.gap), amp=point.amp,
                                     run_lo=point.run_lo, run_hi=point.run_hi))
        expected.append(dict(mark=1, res=job.res, rnd=job.rnd, tag=job.tag, epoch=job.epoch))
    return expected


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.outputs = []
        self.cycles = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        for name in ("mf_valid", "mf_mark", "mf_beam", "mf_trial", "mf_res", "mf_rnd", "mf_tag",
                     "mf_epoch", "mf_snr", "mf_amp", "mf_box", "mf_live", "mf_since_gap"):
            getattr(dut, name).value = 0
        dut.cfg_thresh.value = R["RST_THRESH"]
        dut.pk_ready.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def drive(self, jobs, bubble):
        dut = self.dut
        for job in jobs:
            dut.cfg_thresh.value = job.thresh
            beats = []
            for beam, snr, box, live, since_gap, amp in job.blocks:
                for trial in range(N_DM):
                    beats.append((0, beam, trial, int(snr[trial]) if live else 0,
                                  int(box[trial]) if live else 0, int(live), since_gap,
                                  int(amp[trial])))
            beats.append((1, 0, 0, 0, 0, 0, 0, 0))
            for mark, beam, trial, snr, box, live, since_gap, amp in beats:
                while bubble and self.rng.random() < bubble:
                    dut.mf_valid.value = 0
                    await RisingEdge(dut.clk)
                dut.mf_valid.value = 1
                dut.mf_mark.value = mark
                dut.mf_beam.value = beam
                dut.mf_trial.value = trial
                dut.mf_res.value = job.res
                dut.mf_rnd.value = job.rnd
                dut.mf_tag.value = job.tag
                dut.mf_epoch.value = job.epoch
                dut.mf_snr.value = snr
                dut.mf_amp.value = amp
                dut.mf_box.value = box
                dut.mf_live.value = live
                dut.mf_since_gap.value = since_gap
                while True:
                    await ReadOnly()
                    taken = int(dut.mf_ready.value) == 1
                    await RisingEdge(dut.clk)
                    self.cycles += 1
                    if taken:
                        break
        dut.mf_valid.value = 0

    async def monitor(self, count, ready_prob):
        dut = self.dut
        while len(self.outputs) < count:
            await RisingEdge(dut.clk)
            dut.pk_ready.value = 1 if self.rng.random() < ready_prob else 0
            await ReadOnly()
            if int(dut.pk_valid.value) and int(dut.pk_ready.value):
                self.outputs.append(dict(
                    mark=int(dut.pk_mark.value), beam=int(dut.pk_beam.value),
                    res=int(dut.pk_res.value), trial=int(dut.pk_trial.value),
                    box=int(dut.pk_box.value), snr=int(dut.pk_snr.value),
                    amp=int(dut.pk_amp.value),
                    rnd=int(dut.pk_rnd.value), tag=int(dut.pk_tag.value),
                    epoch=int(dut.pk_epoch.value), gap=int(dut.pk_gap.value),
                    run_lo=int(dut.pk_run_lo.value), run_hi=int(dut.pk_run_hi.value)))

    async def run(self, jobs, ready_prob=1.0, bubble=0.0):
        expected = expected_outputs(jobs)
        monitor = cocotb.start_soon(self.monitor(len(expected), ready_prob))
        await self.drive(jobs, bubble)
        await monitor
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        assert int(self.dut.pk_valid.value) == 0, "extra output after the last marker"
        return expected


def compare(dut, outputs, expected):
    assert len(outputs) == len(expected), f"{len(outputs)} outputs, {len(expected)} expected"
    errors = 0
    for index, (got, want) in enumerate(zip(outputs, expected)):
        bad = [key for key in want if got[key] != want[key]]
        if bad:
            errors += 1
            if errors <= 10:
                dut._log.error(f"output {index}: " + ", ".join(
                    f"{key} got {got[key]} want {want[key]}" for key in bad))
    assert errors == 0, f"{errors} mismatching outputs"


def priming_jobs(epoch, thresh_value, rnd):
    """A not-live step of every stream, as the block runs after reset and
    blanking, so that every previous S/N is written before it is used."""
    zeros = np.zeros(N_DM, dtype=np.int64)
    return [Job(epoch, thresh_value, res, rnd + res, res,
                [(beam, zeros, zeros, False, GAP_MAX, zeros) for beam in range(N_BEAM)])
            for res in range(N_RES)]


def scaled(snr):
    """Amplitudes proportional to the S/N by a power of two, which give the
    same runs as the S/N for bright points too."""
    return np.asarray(snr, dtype=np.int64) << 6


def random_amp(rng):
    return rng.integers(0, AMP_MAX + 1, size=N_DM).astype(np.int64)


def random_snr(rng, style):
    if style == "plateau":
        snr = rng.choice([0, 0x500, 0x600, 0x700], size=N_DM)
    elif style == "ramp":
        snr = np.minimum(np.arange(N_DM) * 40, 65535)
    elif style == "edges":
        snr = rng.integers(0, 0x400, size=N_DM)
        snr[0] = 0x900
        snr[-1] = 0xA00
    else:
        snr = rng.integers(0, 0x1000, size=N_DM)
    return snr.astype(np.int64)


def bright_block(rng, style):
    """S/N around and above AMP_GATE with amplitudes whose runs differ from
    those of the S/N."""
    trials = np.arange(N_DM)
    if style == "ridge":
        # smooth amplitudes under S/N scattered by their noise estimates
        centre = int(rng.integers(0, N_DM))
        shape = np.maximum(0.0, 1.0 - np.abs(trials - centre) / int(rng.integers(2, 40)))
        snr = (0x1800 + shape * 0x3000) * (1.0 + rng.normal(0.0, 0.03, N_DM))
        amp = (0x100000 + shape * 0xC00000) * (1.0 + rng.normal(0.0, 0.005, N_DM))
    elif style == "gate":
        snr = rng.choice([0x1000, 0x1E00, 0x1FFE, 0x1FFF, 0x2000, 0x2001, 0x2100], size=N_DM)
        amp = rng.integers(0x700000, 0x800000, size=N_DM)
    elif style == "flat":
        # long equal amplitude runs cut by the reach and the range ends
        snr = rng.integers(0x2000, 0x2400, size=N_DM)
        amp = np.where(rng.random(N_DM) < 0.08, 0x3BFFFF, 0x400000)
    elif style == "saturated":
        snr = rng.integers(0x1C00, 0x8000, size=N_DM)
        amp = np.where(rng.random(N_DM) < 0.6, AMP_MAX,
                       rng.integers(0xE00000, AMP_MAX, size=N_DM))
    else:
        snr = rng.integers(0, 0x10000, size=N_DM)
        amp = rng.integers(0, AMP_MAX + 1, size=N_DM)
    snr = np.clip(np.asarray(snr), 0, 65535).astype(np.int64)
    amp = np.clip(np.asarray(amp), 0, AMP_MAX).astype(np.int64)
    return snr, amp


# ============================================================================
# Tests
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def peak_random(dut):
    """Random S/N with ties, plateaus, edges and not-live blocks, threshold
    changes by epoch, bubbles and backpressure, against the model."""
    bench = Bench(dut, 21)
    rng = np.random.default_rng(21)
    amp_rng = np.random.default_rng(121)
    await bench.start()
    jobs = priming_jobs(1, thresh(0x600), 0)
    styles = ["random", "plateau", "ramp", "edges"]
    for index in range(60):
        epoch = 1 + index // 20
        cand = [0x600, 0x400, 0x700][index // 20]
        beams = sorted(rng.choice(N_BEAM, size=int(rng.integers(0, N_BEAM + 1)), replace=False))
        blocks = []
        for beam in beams:
            snr = random_snr(rng, styles[int(rng.integers(0, 4))])
            box = rng.integers(0, 10, size=N_DM)
            live = bool(rng.random() < 0.85)
            since_gap = int(rng.choice([0, 5, 60, 130, GAP_MAX]))
            blocks.append((int(beam), snr, box, live, since_gap, random_amp(amp_rng)))
        jobs.append(Job(epoch, thresh(cand), int(rng.integers(0, 5)), index, index % 32, blocks))
    expected = await bench.run(jobs, ready_prob=0.7, bubble=0.1)
    compare(dut, bench.outputs, expected)
    points = sum(1 for e in expected if not e["mark"])
    dut._log.info(f"{points} points and {len(jobs)} markers checked")
    assert points > 500


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def peak_burst(dut):
    """Every trial above the threshold in a zigzag gives N_DM / 2 points per
    block at one trial per cycle, and each end marker waits at most
    RUN_REACH + 1 cycles for the last runs of its job."""
    bench = Bench(dut, 22)
    await bench.start()
    zigzag = np.array([0x2000 if trial % 2 else 0x1000 for trial in range(N_DM)])
    boxes = np.zeros(N_DM, dtype=np.int64)
    jobs = [Job(1, thresh(0x600), 0, step, step,
                [(beam, zigzag, boxes, True, GAP_MAX, scaled(zigzag)) for beam in range(N_BEAM)])
            for step in range(4)]
    await bench.run(priming_jobs(1, thresh(0x600), 100))
    bench.outputs = []
    bench.cycles = 0
    expected = await bench.run(jobs)
    compare(dut, bench.outputs, expected)
    points = sum(1 for e in expected if not e["mark"])
    assert points == 4 * N_BEAM * N_DM // 2
    beats = 4 * (N_BEAM * N_DM + 1)
    dut._log.info(f"{beats} beats in {bench.cycles} cycles")
    assert bench.cycles <= beats + 4 * (RUN_REACH + 1) + 4


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def peak_reset_mid_traffic(dut):
    """A reset with a trial held and points waiting drops them, shows no
    output while asserted, and a trial offered in the first cycle after it
    starts a clean job."""
    bench = Bench(dut, 23)
    rng = np.random.default_rng(23)
    amp_rng = np.random.default_rng(123)
    await bench.start()

    def sequence(count):
        jobs = []
        for index in range(count):
            blocks = [(beam, random_snr(rng, "random"), rng.integers(0, 10, size=N_DM), True,
                       GAP_MAX, random_amp(amp_rng)) for beam in range(N_BEAM)]
            jobs.append(Job(1, thresh(0x0500), 0, index, index % 32, blocks))
        return jobs

    drive = cocotb.start_soon(bench.drive(sequence(4), 0.0))
    monitor = cocotb.start_soon(bench.monitor(1 << 30, 0.5))
    await ClockCycles(dut.clk, 700)
    drive.cancel()
    monitor.cancel()
    dut.rst_n.value = 0
    dut.mf_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.pk_valid.value) == 0, "output valid during reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.outputs = []
    expected = await bench.run(priming_jobs(1, thresh(0x0500), 50) + sequence(6), ready_prob=0.8)
    compare(dut, bench.outputs, expected)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def peak_runs(dut):
    """Run ends of hand-built runs: floor equality, runs cut at RUN_REACH,
    runs that hold trial 0 or N_DM - 1 and runs that stop one trial short of
    them, beams that meet in the stream, and a second job that the first
    job's runs do not see."""
    bench = Bench(dut, 24)
    await bench.start()
    boxes = np.zeros(N_DM, dtype=np.int64)
    plain = np.zeros(N_DM, dtype=np.int64)
    plain[5] = 0x0800

    first = np.zeros(N_DM, dtype=np.int64)
    first[6] = 0x0EFF                  # below the floor 0x0F00
    first[7:10] = 0x0F00               # at the floor
    first[10] = 0x1000
    first[11:13] = 0x0FC0
    first[25:40] = 0x1F00              # a plateau longer than the reach
    first[40] = 0x2000
    first[41:44] = 0x1F00

    edges = np.zeros(N_DM, dtype=np.int64)
    edges[0] = 0x1800
    edges[1:4] = 0x1780
    edges[N_DM - 3:N_DM - 1] = 0x1780
    edges[N_DM - 1] = 0x1800

    last = np.zeros(N_DM, dtype=np.int64)
    last[N_DM - 1] = 0x1000
    last[N_DM - 2] = 0x0FF0
    after = np.zeros(N_DM, dtype=np.int64)
    after[0] = 0x1000
    after[1] = 0x0FF0

    near = np.zeros(N_DM, dtype=np.int64)
    near[0] = 0x0500
    near[1:7] = 0x0F00
    near[3] = 0x1000
    near[N_DM - 6:N_DM - 1] = 0x0F00
    near[N_DM - 4] = 0x1000
    near[N_DM - 1] = 0x0500

    def block(beam, snr):
        return (beam, snr, boxes, True, GAP_MAX, scaled(snr))

    jobs = priming_jobs(1, thresh(0x0600), 0) + [
        Job(1, thresh(0x0600), 0, 10, 1,
            [block(0, first), block(1, edges), block(2, last), block(3, after)]),
        Job(1, thresh(0x0600), 0, 11, 2, [block(2, after)]),
        Job(1, thresh(0x0600), 1, 12, 3, [block(0, plain), block(1, near)])]
    expected = await bench.run(jobs, ready_prob=0.6, bubble=0.2)
    compare(dut, bench.outputs, expected)
    runs = {(e["rnd"], e["beam"], e["trial"]): (e["run_lo"], e["run_hi"])
            for e in expected if not e["mark"]}
    assert runs[(10, 0, 10)] == (7, 12)
    assert runs[(10, 0, 25)] == (25, 25 + RUN_REACH)
    assert runs[(10, 0, 40)] == (40 - RUN_REACH, 43)
    assert runs[(10, 1, 0)] == (0, 3)
    assert runs[(10, 1, N_DM - 1)] == (N_DM - 3, N_DM - 1)
    assert runs[(10, 2, N_DM - 1)] == (N_DM - 2, N_DM - 1)
    assert runs[(10, 3, 0)] == (0, 1)
    assert runs[(11, 2, 0)] == (0, 1)
    assert runs[(12, 0, 5)] == (5, 5)
    assert runs[(12, 1, 3)] == (1, 6)
    assert runs[(12, 1, N_DM - 4)] == (N_DM - 6, N_DM - 2)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def peak_time_maximum(dut):
    """A point must reach its trial's S/N at the stream's previous step: a
    falling step gives none, an equal one does, another resolution and
    another beam keep their own history, and a not-live step counts as zero."""
    bench = Bench(dut, 25)
    await bench.start()
    boxes = np.zeros(N_DM, dtype=np.int64)

    def single(value, trial=20):
        snr = np.zeros(N_DM, dtype=np.int64)
        snr[trial] = value
        return snr

    steps = [(0, 0x1000, True), (0, 0x0F00, True), (0, 0x0F00, True), (1, 0x0800, True),
             (0, 0x0E00, True), (0, 0x0E00, False), (0, 0x0900, True)]
    jobs = priming_jobs(1, thresh(0x0600), 0)
    for index, (res, value, live) in enumerate(steps):
        other = single(0x0700 + 0x80 * index)
        jobs.append(Job(1, thresh(0x0600), res, 10 + index, index,
                        [(0, single(value), boxes, live, GAP_MAX, scaled(single(value))),
                         (1, other, boxes, True, GAP_MAX, scaled(other))]))
    expected = await bench.run(jobs, ready_prob=0.7, bubble=0.1)
    compare(dut, bench.outputs, expected)
    beam0 = [(e["rnd"], e["snr"]) for e in expected if not e["mark"] and e["beam"] == 0]
    assert beam0 == [(10, 0x1000), (12, 0x0F00), (13, 0x0800), (16, 0x0900)]
    beam1 = [e["rnd"] for e in expected if not e["mark"] and e["beam"] == 1]
    assert beam1 == [10, 11, 12, 13, 14, 15, 16]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def peak_amp_runs(dut):
    """Runs of bright points over the amplitudes: runs that differ from the
    S/N runs, neighbours of higher S/N and lower amplitude, S/N exactly at
    AMP_GATE and one below it, runs cut at RUN_REACH, at the trial range
    ends and one trial short of them, saturated amplitudes, and pk_amp."""
    bench = Bench(dut, 26)
    await bench.start()
    boxes = np.zeros(N_DM, dtype=np.int64)
    last = N_DM - 1

    # beam 0: the amplitude and S/N runs of points 20 and 22 differ, and the
    # points at 50 and 60 sit at AMP_GATE and one below it
    differ_snr = np.zeros(N_DM, dtype=np.int64)
    differ_amp = np.zeros(N_DM, dtype=np.int64)
    differ_snr[16:24] = [0x2000, 0x2800, 0x2900, 0x2A00, 0x3000, 0x2F00, 0x3100, 0x2E00]
    differ_amp[16:24] = [0x0D9800, 0x0EFFFF, 0x0F0000, 0x0F8000, 0x100000, 0x0E0000, 0x0E8000,
                         0x0D97FF]
    differ_snr[50:52] = [AMP_GATE, 0x1E00]
    differ_amp[49:52] = [0x200000, 0x200000, 0x1DFFFF]
    differ_snr[60:62] = [AMP_GATE - 1, 0x1E00]
    differ_amp[59:61] = [0x200000, 0x100000]
    differ_snr[last] = 0x3000
    differ_amp[last] = 0x300000

    # beam 1: runs cut at RUN_REACH and one trial short of it, and saturated
    # amplitudes, among S/N far below the floors
    reach_snr = np.full(N_DM, 0x0100, dtype=np.int64)
    reach_amp = np.zeros(N_DM, dtype=np.int64)
    reach_snr[0] = 0x2800
    reach_amp[0] = 0x300000
    reach_snr[40] = 0x4000
    reach_amp[27:54] = 0x500000
    reach_snr[80] = 0x4000
    reach_amp[69:94] = 0x500000
    reach_amp[80] = 0x500001
    reach_snr[110] = 0x8000
    reach_amp[104:113] = [0xEFFFFF, 0xF00000, 0xF00000, 0xF00000, 0xF00000, 0xF00000, AMP_MAX,
                          AMP_MAX, 0xEFFFFF]

    # beam 2: runs that reach trial 0 and N_DM - 1
    ends_snr = np.full(N_DM, 0x0100, dtype=np.int64)
    ends_amp = np.zeros(N_DM, dtype=np.int64)
    ends_snr[2] = 0x3000
    ends_amp[0:4] = [0x300000, 0x300000, 0x300000, 0x2D0000]
    ends_snr[last - 2] = 0x3000
    ends_amp[last - 2:] = [0x300000, 0x2D0000, 0x2D0000]

    # beam 3: runs that stop one trial short of the range ends
    short_snr = np.full(N_DM, 0x0100, dtype=np.int64)
    short_amp = np.zeros(N_DM, dtype=np.int64)
    short_snr[12] = 0x3000
    short_amp[0] = 0x2CFFFF
    short_amp[1:13] = 0x300000
    short_snr[last - 12] = 0x3000
    short_amp[last - 12:last] = 0x300000
    short_amp[last] = 0x2CFFFF

    jobs = priming_jobs(1, thresh(0x0600), 0) + [
        Job(1, thresh(0x0600), 0, 10, 1,
            [(0, differ_snr, boxes, True, GAP_MAX, differ_amp),
             (1, reach_snr, boxes, True, GAP_MAX, reach_amp),
             (2, ends_snr, boxes, True, GAP_MAX, ends_amp),
             (3, short_snr, boxes, True, GAP_MAX, short_amp)])]
    expected = await bench.run(jobs, ready_prob=0.6, bubble=0.2)
    compare(dut, bench.outputs, expected)
    runs = {(e["beam"], e["trial"]): (e["run_lo"], e["run_hi"], e["amp"])
            for e in expected if not e["mark"]}
    assert runs == {
        (0, 20): (18, 20, 0x100000),
        (0, 22): (16, 22, 0x0E8000),
        (0, 50): (49, 50, 0x200000),
        (0, 60): (60, 61, 0x100000),
        (0, last): (last, last, 0x300000),
        (1, 0): (0, 0, 0x300000),
        (1, 40): (40 - RUN_REACH, 40 + RUN_REACH, 0x500000),
        (1, 80): (69, 80 + RUN_REACH, 0x500001),
        (1, 110): (105, 111, AMP_MAX),
        (2, 2): (0, 3, 0x300000),
        (2, last - 2): (last - 2, last, 0x300000),
        (3, 12): (1, 12, 0x300000),
        (3, last - 12): (last - 12, last - 1, 0x300000),
    }, runs


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def peak_bright_random(dut):
    """Random bright blocks (scattered S/N over smooth amplitudes, S/N at
    and beside AMP_GATE, flat and saturated amplitudes) mixed with plain
    ones, with bubbles and backpressure, against the model."""
    bench = Bench(dut, 27)
    rng = np.random.default_rng(27)
    await bench.start()
    jobs = priming_jobs(1, thresh(0x0600), 0)
    styles = ["ridge", "gate", "flat", "saturated", "wide"]
    for index in range(40):
        beams = sorted(rng.choice(N_BEAM, size=int(rng.integers(1, N_BEAM + 1)), replace=False))
        blocks = []
        for beam in beams:
            if rng.random() < 0.8:
                snr, amp = bright_block(rng, styles[int(rng.integers(0, len(styles)))])
            else:
                snr, amp = random_snr(rng, "random"), random_amp(rng)
            box = rng.integers(0, 10, size=N_DM)
            live = bool(rng.random() < 0.9)
            blocks.append((int(beam), snr, box, live, GAP_MAX, amp))
        jobs.append(Job(1, thresh(0x0600), int(rng.integers(0, N_RES)), index, index % 32, blocks))
    expected = await bench.run(jobs, ready_prob=0.7, bubble=0.1)
    compare(dut, bench.outputs, expected)
    points = [e for e in expected if not e["mark"]]
    bright = [e for e in points if e["snr"] >= AMP_GATE]
    wide = [e for e in bright if e["run_hi"] - e["run_lo"] >= 2 * RUN_REACH]
    dut._log.info(f"{len(points)} points, {len(bright)} bright, {len(wide)} at both reaches")
    assert len(bright) > 300 and len(wide) > 5


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def peak_floor_values(dut):
    """S/N and amplitudes drawn from values on AMP_GATE, on the run floors of
    one another and at the ends of their ranges, with long equal stretches
    that reach RUN_REACH and the trial range ends, not-live blocks, every
    resolution, bubbles and heavy backpressure, against the model."""
    bench = Bench(dut, 28)
    rng = np.random.default_rng(28)
    await bench.start()
    jobs = priming_jobs(1, thresh(0x0600), 0)
    for index in range(60):
        blocks = []
        for beam in range(N_BEAM):
            snr = rng.choice(EDGE_SNR, size=N_DM).astype(np.int64)
            amp = rng.choice(EDGE_AMP, size=N_DM).astype(np.int64)
            if rng.random() < 0.5:
                low = int(rng.integers(0, N_DM))
                high = min(N_DM, low + int(rng.integers(5, 40)))
                amp[low:high] = rng.choice(EDGE_AMP)
                snr[low:high] = np.maximum(snr[low:high], AMP_GATE)
            box = rng.integers(0, 10, size=N_DM)
            blocks.append((beam, snr, box, bool(rng.random() < 0.9), GAP_MAX, amp))
        jobs.append(Job(1, thresh(0x0600), int(rng.integers(0, N_RES)), 10 + index, index % 32,
                        blocks))
    expected = await bench.run(jobs, ready_prob=0.5, bubble=0.2)
    compare(dut, bench.outputs, expected)
    points = [e for e in expected if not e["mark"]]
    bright = [e for e in points if e["snr"] >= AMP_GATE]
    reach = [e for e in bright if e["run_hi"] - e["run_lo"] == 2 * RUN_REACH]
    ends = [e for e in points if e["run_lo"] == 0 or e["run_hi"] == N_DM - 1]
    gate = [e for e in points if e["snr"] in (AMP_GATE - 1, AMP_GATE)]
    extremes = [e for e in bright if e["amp"] in (0, AMP_MAX)]
    dut._log.info(f"{len(points)} points, {len(bright)} bright, {len(reach)} at both reaches, "
                  f"{len(ends)} at a range end, {len(gate)} at or one below AMP_GATE, "
                  f"{len(extremes)} bright with amplitude 0 or 2^24 - 1")
    assert len(bright) > 1000 and len(reach) > 0 and len(ends) > 0
    assert len(gate) > 0 and len(extremes) > 0


# ============================================================================
# pytest entry point
# ============================================================================
def test_peak():
    from ovf_build import TEST_SIZE as BUILD_SIZE, REPO, run_cocotb
    run_cocotb(
        toplevel="ovf_peak",
        filelists=["rtl/detect/detect.f"],
        test_module="test_peak",
        build_name="detect/peak",
        parameters=BUILD_SIZE,
        extra_sources=[REPO / "dv/sva/ovf_peak_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        test_dir=HERE,
    )
