# ----------------------------------------------------------------------------
# test_cluster.py: clustering, merging, early close, trigger hold and records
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

from ovfmodel.consts import P, R, TEST_SIZE  # noqa: E402
from ovfmodel.detect import Clusterer, Point, Record  # noqa: E402
from ovfmodel.frontend import Config  # noqa: E402

N_BEAM = TEST_SIZE.n_beam
N_DM = TEST_SIZE.n_dm
SLOTS = 8
FLAG_GAP, FLAG_EARLY, FLAG_TRIGGERED = 1, 2, 4
MASK64 = (1 << 64) - 1
RND_MOD = 1 << 24
AMP_GATE = P["AMP_GATE"]
AMP_MAX = (1 << P["AMP_W"]) - 1

# S/N on AMP_GATE and on the estimate floors S - (S >> EST_SHIFT) of one
# another, and amplitudes that repeat, 0 and 2^24 - 1 among them
EDGE_SNR = [AMP_GATE - 1, AMP_GATE, AMP_GATE + 1, 0x2400, 0x2401, 0x23FF, 0x2800, 0x2AAB,
            0x3000, 0x3001, 0x1800, 0x1E00, 0x1FFF, 0x1C00, 0x2555, 0x3555, 0x4000]
EDGE_AMP = [0x10000, 0x20000, 0x20000, 0x30000, 0x30000, AMP_MAX, 0x2FFFF, 0]


def time_of(tag):
    """Time the testbench's table returns for a tag."""
    return ((tag + 1) * 0x0123456789AB + (tag << 56)) & MASK64


def amp_of(snr):
    """Amplitude of a point that gives none, in the order of its S/N."""
    return snr << 4


def point_fields(point):
    """(beam, trial, box, snr, gap, run, amp) of a job's point tuple."""
    beam, trial, box, snr, gap, *rest = point
    run = rest[0] if rest and rest[0] is not None else (trial, trial)
    amp = rest[1] if len(rest) > 1 else amp_of(snr)
    return beam, trial, box, snr, gap, run, amp


def make_config(cand=0x0600, trig=0x0800, link_t=32, link_d=8, hold=16, beams=0xF):
    config = Config()
    config.regs["THRESH"] = (cand << R["THR_CAND_LSB"]) | (trig << R["THR_TRIG_LSB"])
    config.regs["CLUSTER_CTRL"] = ((link_t << R["CLU_LINK_T_LSB"]) | (link_d << R["CLU_LINK_DM_LSB"])
                                   | (hold << R["CLU_HOLD_LSB"]))
    config.regs["BEAM_EN"] = beams
    return config


class LoggedClusterer(Clusterer):
    """The model with its triggers and records in one ordered list."""

    def __init__(self, sizes):
        super().__init__(sizes)
        self.events = []

    def _trigger(self, cluster, config):
        count = len(self.triggers)
        super()._trigger(cluster, config)
        if len(self.triggers) > count:
            trigger = self.triggers[-1]
            self.events.append(("trg", (trigger.beam, trigger.res, trigger.trial, trigger.width,
                                        trigger.snr, trigger.time)))

    def _close(self, cluster, config):
        super()._close(cluster, config)
        self.events.append(("rec", tuple(self.records[-1].words())))


class Job:
    def __init__(self, epoch, config, res, rnd, tag, points, cfg=False, lead=0, pause=0):
        self.epoch = epoch
        self.config = config
        self.res = res
        self.rnd = rnd
        self.tag = tag
        # (beam, trial, box, snr, gap[, (run_lo, run_hi) or None[, amp]]), beam then trial order
        self.points = points
        self.cfg = cfg             # the empty job of a configuration marker
        self.lead = lead           # idle cycles before the first item
        self.pause = pause         # idle cycles before the end marker


class Offered:
    """Points offered so far, by beam, resolution, round and trial. The block
    sends each round once per resolution, so random stimulus drops a point
    that repeats all four, which the bound checker could not tell apart."""

    def __init__(self):
        self.keys = set()

    def fresh(self, beam, res, rnd, trial):
        key = (beam, res, rnd % RND_MOD, trial)
        if key in self.keys:
            return False
        self.keys.add(key)
        return True


class EstimateCounts(Clusterer):
    """The model, counting points that bridge clusters and the estimates
    that lie at their peak's resolution without being the peak."""

    def __init__(self, sizes):
        super().__init__(sizes)
        self.bridges = 0
        self.placed = set()

    def point(self, point, config):
        table = self.slots[point.beam]
        before = len(table)
        super().point(point, config)
        self.bridges += len(table) < before
        for cluster in table:
            est, peak = cluster.est, cluster.peak
            if est is not peak and est.res == peak.res:
                self.placed.add((est.beam, est.res, est.rnd, est.trial,
                                 peak.res, peak.rnd, peak.trial))


def replay(model, jobs):
    """Every point and end marker of the jobs through the model."""
    points = 0
    for job in jobs:
        for point in job.points:
            beam, trial, box, snr, gap, (run_lo, run_hi), amp = point_fields(point)
            model.point(Point(beam=beam, res=job.res, trial=trial, box=box, snr=snr, gap=bool(gap),
                              rnd=job.rnd, epoch=job.epoch, time=time_of(job.tag),
                              run_lo=run_lo, run_hi=run_hi, amp=amp), job.config)
            points += 1
        if not job.cfg:
            model.end_of_job(job.rnd, job.config)
    return points


def estimate_counts(jobs):
    model = EstimateCounts(TEST_SIZE)
    replay(model, jobs)
    return model.bridges, len(model.placed)


def expected_events(jobs):
    model = LoggedClusterer(TEST_SIZE)
    points = replay(model, jobs)
    return model.events, points


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.events = []
        self.retired = 0
        self.points_counted = 0
        self.closed_counted = 0
        self.early_counted = 0
        self.cycle = 0
        self.backpressure = 0
        self.running = True

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.test_en.value = 0
        for name in ("pk_valid", "pk_mark", "pk_beam", "pk_res", "pk_trial", "pk_box", "pk_snr",
                     "pk_rnd", "pk_tag", "pk_epoch", "pk_gap", "pk_run_lo", "pk_run_hi", "pk_amp"):
            getattr(dut, name).value = 0
        dut.cfg_beam_en.value = 0
        dut.cfg_thresh.value = R["RST_THRESH"]
        dut.cfg_cluster_ctrl.value = R["RST_CLUSTER_CTRL"]
        dut.dec_time.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        tag = None
        while self.running:
            await RisingEdge(dut.clk)

            # time source, one cycle behind clu_time_tag as in the decimator
            if tag is not None:
                dut.dec_time.value = time_of(tag)

            await ReadOnly()
            tag = int(dut.clu_time_tag.value)
            self.cycle += 1
            trg = int(dut.clu_trg_valid.value)
            rec = int(dut.clu_rec_valid.value)
            assert not (trg and rec), "trigger and record in one cycle"
            if trg:
                self.events.append(("trg", (int(dut.clu_trg_beam.value), int(dut.clu_trg_res.value),
                                            int(dut.clu_trg_trial.value),
                                            int(dut.clu_trg_width.value),
                                            int(dut.clu_trg_snr.value),
                                            int(dut.clu_trg_time.value))))
            if rec:
                data = int(dut.clu_rec_data.value)
                self.events.append(("rec", tuple((data >> (64 * word)) & MASK64
                                                 for word in range(4))))
            self.retired += int(dut.clu_tag_retire.value)
            self.points_counted += int(dut.clu_evt_point.value)
            self.closed_counted += int(dut.clu_evt_closed.value)
            self.early_counted += int(dut.clu_evt_early.value)
            if int(dut.pk_valid.value) and not int(dut.pk_ready.value):
                self.backpressure += 1

    async def offer(self, fields, bubble):
        dut = self.dut
        while bubble and self.rng.random() < bubble:
            dut.pk_valid.value = 0
            await RisingEdge(dut.clk)
        for name, value in fields.items():
            getattr(dut, name).value = value
        dut.pk_valid.value = 1
        while True:
            await ReadOnly()
            taken = int(dut.pk_ready.value) == 1
            await RisingEdge(dut.clk)
            if taken:
                break

    async def idle(self, cycles):
        if cycles:
            self.dut.pk_valid.value = 0
            await ClockCycles(self.dut.clk, cycles)

    async def drive(self, jobs, bubble=0.0):
        """Offer every point and marker. A new epoch's configuration is
        presented once the clusterer has taken up the previous epoch, as the
        control unit holds a pending copy until its commit completes."""
        dut = self.dut
        epoch = None
        for job in jobs:
            if job.epoch != epoch:
                if epoch is not None:
                    dut.pk_valid.value = 0
                    while int(dut.clu_epoch.value) != epoch:
                        await RisingEdge(dut.clk)
                epoch = job.epoch
                dut.cfg_thresh.value = job.config.regs["THRESH"]
                dut.cfg_cluster_ctrl.value = job.config.regs["CLUSTER_CTRL"]
                dut.cfg_beam_en.value = job.config.regs["BEAM_EN"]
            common = dict(pk_res=job.res, pk_rnd=job.rnd % RND_MOD, pk_tag=job.tag,
                          pk_epoch=job.epoch)
            await self.idle(job.lead)
            for point in job.points:
                beam, trial, box, snr, gap, (run_lo, run_hi), amp = point_fields(point)
                await self.offer(dict(common, pk_mark=0, pk_beam=beam, pk_trial=trial, pk_box=box,
                                      pk_snr=snr, pk_gap=gap, pk_run_lo=run_lo, pk_run_hi=run_hi,
                                      pk_amp=amp), bubble)
            await self.idle(job.pause)
            await self.offer(dict(common, pk_mark=1, pk_beam=0, pk_trial=0, pk_box=0, pk_snr=0,
                                  pk_gap=0, pk_run_lo=0, pk_run_hi=0, pk_amp=0), bubble)
        dut.pk_valid.value = 0

    async def run(self, jobs, bubble=0.0):
        expected, points = expected_events(jobs)
        start = self.cycle
        await self.drive(jobs, bubble)
        while self.retired < len(jobs):
            await RisingEdge(self.dut.clk)
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        return expected, points, self.cycle - start


def describe(event):
    kind, body = event
    if kind == "trg":
        return (f"trigger beam {body[0]} res {body[1]} trial {body[2]} width {body[3]} snr {body[4]} "
                f"time {body[5]:#x}")
    record = Record.from_words(body)
    return (f"record beam {record.beam} res {record.res} trial {record.trial} snr {record.snr} "
            f"flags {record.flags} delay {record.delay_min}-{record.delay_max} "
            f"t {record.t_before}/{record.t_after} members {record.members} seq {record.seq} "
            f"time {record.time:#x}")


def compare(dut, got, want):
    errors = 0
    for index in range(max(len(got), len(want))):
        g = got[index] if index < len(got) else None
        w = want[index] if index < len(want) else None
        if g != w:
            errors += 1
            if errors <= 8:
                dut._log.error(f"event {index}: got {describe(g) if g else None}, "
                               f"want {describe(w) if w else None}")
    assert errors == 0, f"{errors} mismatching events ({len(got)} got, {len(want)} expected)"


def records(events):
    return [Record.from_words(body) for kind, body in events if kind == "rec"]


def triggers(events):
    return [body for kind, body in events if kind == "trg"]


def flush_jobs(epoch, config, start, count, tag):
    """Empty jobs that advance the newest round until every cluster closes."""
    return [Job(epoch, config, 0, start + index, (tag + index) % 32, []) for index in range(count)]


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def cluster_join_bridge(dut):
    """Two clusters that a later point bridges merge into one record."""
    bench = Bench(dut, 31)
    await bench.start()
    config = make_config(link_d=20, trig=0xF000)
    jobs = [
        Job(1, config, 0, 100, 0, [(0, 20, 3, 0x0900, 0), (0, 60, 5, 0x0A00, 0)]),
        Job(1, config, 0, 102, 1, [(0, 24, 3, 0x0700, 1)]),
        Job(1, config, 1, 104, 2, [(0, 20, 4, 0x0C00, 0)]),   # delay 40 bridges 24..60
        Job(1, config, 0, 105, 3, [(2, 5, 0, 0x0700, 0)]),
    ] + flush_jobs(1, config, 106, 60, 4)
    expected, points, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = records(bench.events)
    assert len(recs) == 2
    merged = [r for r in recs if r.beam == 0][0]
    assert merged.members == 4 and merged.delay_min == 20 and merged.delay_max == 60
    assert merged.res == 1 and merged.trial == 20 and merged.snr == 0x0C00
    assert merged.flags == FLAG_GAP and merged.t_before == 4 and merged.t_after == 0
    assert merged.time == time_of(2) and merged.width == 6
    assert bench.points_counted == points and bench.closed_counted == 2


@cocotb.test()
async def cluster_early_close(dut):
    """A ninth separate cluster in a full table closes the oldest early."""
    bench = Bench(dut, 32)
    await bench.start()
    config = make_config(link_d=2, trig=0x0900)
    jobs = [Job(1, config, 0, 10 + index, index,
                [(1, 10 * index + 3, 0, 0x0A00 if index == 0 else 0x0700, 0)])
            for index in range(SLOTS + 1)]
    jobs += flush_jobs(1, config, 30, 60, SLOTS + 1)
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = records(bench.events)
    assert recs[0].flags == FLAG_EARLY | FLAG_TRIGGERED and recs[0].trial == 3
    assert bench.events[0][0] == "trg", "the early-closed cluster triggers before its record"
    assert sum(1 for r in recs if r.flags & FLAG_EARLY) == 1 and bench.early_counted == 1
    assert [r.seq for r in recs] == list(range(len(recs)))


@cocotb.test()
async def cluster_trigger_hold(dut):
    """An early side lobe above the trigger threshold is held back, and the
    trigger reports the true peak that follows it, once per cluster."""
    bench = Bench(dut, 33)
    await bench.start()
    config = make_config(link_d=20, link_t=8, hold=16, trig=0x0800)
    jobs = [
        Job(1, config, 0, 200, 5, [(3, 40, 2, 0x0900, 0)]),      # side lobe
        Job(1, config, 0, 201, 6, [(3, 44, 4, 0x0A00, 0)]),
        Job(1, config, 0, 204, 7, [(3, 50, 6, 0x1400, 0)]),      # true peak
        Job(1, config, 0, 206, 8, [(3, 52, 6, 0x1000, 0)]),
    ]
    jobs += [Job(1, config, 0, 207 + index, 9 + index, [(3, 52, 6, 0x0700, 0)] if index < 12 else [])
             for index in range(20)]
    jobs += flush_jobs(1, config, 227, 40, 29)
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    trgs = triggers(bench.events)
    assert len(trgs) == 1, trgs
    assert trgs[0][2] == 50 and trgs[0][4] == 0x1400 and trgs[0][5] == time_of(7)
    recs = records(bench.events)
    assert len(recs) == 1 and recs[0].flags & FLAG_TRIGGERED and recs[0].members == 16
    trigger_index = bench.events.index(("trg", trgs[0]))
    record_index = [i for i, e in enumerate(bench.events) if e[0] == "rec"][0]
    assert trigger_index < record_index


@cocotb.test()
async def cluster_random(dut):
    """Random points over four beams and five resolutions, each with N_DM
    trials, epochs with new link lengths and thresholds behind configuration
    markers, bubbles, against the model. S/N lie on both sides of AMP_GATE,
    and amplitudes follow the S/N, tie or are drawn apart from it."""
    bench = Bench(dut, 34)
    rng = np.random.default_rng(34)
    offsets = np.random.default_rng(341)
    amps = np.random.default_rng(342)
    await bench.start()
    configs = [make_config(link_t=6, link_d=6, hold=4, trig=0x0A00),
               make_config(link_t=3, link_d=10, hold=0, trig=0x0900),
               make_config(link_t=12, link_d=3, hold=8, trig=0x0C00)]
    offered = Offered()
    jobs = []
    rnd = 1000
    tag = 0
    for index in range(240):
        epoch = 1 + index // 80
        config = configs[epoch - 1]
        if index % 80 == 0:
            # the configuration marker's job carries the next round index
            jobs.append(Job(epoch, config, 0, rnd + 1, tag, [], cfg=True))
            tag = (tag + 1) % 32
        rnd += int(rng.integers(0, 3))
        res = int(rng.integers(0, 5))
        points = []
        for beam in range(N_BEAM):
            count = int(rng.poisson(1.2))
            centre = int(rng.integers(0, N_DM))
            trials = sorted(set(int(t) for t in np.clip(
                centre + rng.integers(-12, 13, size=count), 0, N_DM - 1)))
            for trial in trials:
                snr = int(rng.choice([0x0600, 0x0800, 0x0A00, 0x0C00,
                                      int(rng.integers(0x600, 0x1800)),
                                      int(rng.integers(AMP_GATE - 0x200, AMP_GATE + 0x800))]))
                run = (max(0, trial - int(offsets.integers(0, 7))),
                       min(N_DM - 1, trial + int(offsets.integers(0, 7))))
                amp = int(amps.choice([amp_of(snr), amps.integers(0, AMP_MAX + 1),
                                       amps.integers(0x8000, 0x8003), AMP_MAX]))
                point = (beam, trial, int(rng.integers(0, 10)), snr, int(rng.random() < 0.05), run,
                         amp)
                if offered.fresh(beam, res, rnd, trial):
                    points.append(point)
        jobs.append(Job(epoch, config, res, rnd, tag, points))
        tag = (tag + 1) % 32
    jobs += flush_jobs(3, configs[2], rnd + 1, 40, tag)
    expected, points, cycles = await bench.run(jobs, bubble=0.2)
    compare(dut, bench.events, expected)
    dut._log.info(f"{points} points, {len(triggers(expected))} triggers, "
                  f"{len(records(expected))} records in {cycles} cycles")
    assert len(records(expected)) > 50 and any(r.flags & FLAG_EARLY for r in records(expected))


@cocotb.test()
async def cluster_random_bright(dut):
    """Random events around AMP_GATE against the model: on each beam a pulse
    stays within a few trials over many rounds at one or two resolutions, its
    members' S/N lie on both sides of the gate, and their amplitudes follow
    the S/N, tie or disagree with it, so that estimates move by amplitude and
    by S/N and through merges, and ridges take their own runs or widen."""
    bench = Bench(dut, 53)
    rng = np.random.default_rng(53)
    await bench.start()
    config = make_config(link_t=4, link_d=6, hold=6, trig=0x1C00)
    centre = [int(rng.integers(10, N_DM - 10)) for _ in range(N_BEAM)]
    level = [AMP_GATE] * N_BEAM
    offered = Offered()
    jobs = []
    rnd = 500
    for index in range(240):
        rnd += int(rng.integers(0, 2))
        res = int(rng.choice([0, 0, 0, 1]))
        points = []
        for beam in range(N_BEAM):
            # now and then a new event elsewhere
            if rng.random() < 0.05:
                centre[beam] = int(rng.integers(10, N_DM - 10))
                level[beam] = int(rng.integers(AMP_GATE - 0x800, AMP_GATE + 0x800))
            count = int(rng.integers(0, 3))
            trials = sorted(set(int(t) for t in np.clip(
                centre[beam] + rng.integers(-3, 4, size=count), 0, N_DM - 1)))
            for trial in trials:
                snr = level[beam] + int(rng.integers(-0x300, 0x300))
                amp = int(rng.choice([amp_of(snr), 0x10000, 0x10000,
                                      rng.integers(0, AMP_MAX + 1)]))
                run = (max(0, trial - int(rng.integers(0, 5))),
                       min(N_DM - 1, trial + int(rng.integers(0, 5))))
                point = (beam, trial, int(rng.integers(0, 10)), snr, 0, run, amp)
                if offered.fresh(beam, res, rnd, trial):
                    points.append(point)
        jobs.append(Job(1, config, res, rnd, index % 32, points))
    jobs += flush_jobs(1, config, rnd + 1, 30, len(jobs))
    expected, points, cycles = await bench.run(jobs, bubble=0.1)
    compare(dut, bench.events, expected)
    dut._log.info(f"{points} points, {len(triggers(expected))} triggers, "
                  f"{len(records(expected))} records in {cycles} cycles")
    assert len(records(expected)) > 20


@cocotb.test()
async def cluster_burst(dut):
    """Every trial of every beam crosses: N_DM / 2 points per block fill the
    point FIFO, which holds the peak finder back, and every point is taken
    at one per four cycles."""
    bench = Bench(dut, 35)
    await bench.start()
    config = make_config(link_t=2, link_d=2, trig=0x1000)
    jobs = []
    for step in range(3):
        points = [(beam, trial, 0, 0x0900 + trial, 0)
                  for beam in range(N_BEAM) for trial in range(1, N_DM, 2)]
        jobs.append(Job(1, config, 0, 50 + 4 * step, step, points))
    jobs += flush_jobs(1, config, 70, 30, 3)
    expected, points, cycles = await bench.run(jobs)
    compare(dut, bench.events, expected)
    dut._log.info(f"{points} points in {cycles} cycles, {bench.backpressure} cycles of backpressure")
    assert bench.backpressure > 1000
    assert bench.points_counted == points
    # four cycles per point plus the scans of the markers
    assert cycles <= 4 * points + 40 * len(jobs) + 100


@cocotb.test()
async def cluster_beam_gate(dut):
    """A beam disabled with an open cluster keeps its slot clock until the
    cluster has closed and left as a record, then its clock stops."""
    bench = Bench(dut, 37)
    await bench.start()
    both = make_config(trig=0x0800, hold=2, beams=0b1001)
    one = make_config(trig=0x0800, hold=2, beams=0b0001)
    jobs = [Job(1, both, 0, 300, 0, [(0, 10, 1, 0x0900, 0), (3, 40, 2, 0x0C00, 0)]),
            Job(2, one, 0, 301, 1, [], cfg=True)]
    jobs += [Job(2, one, 0, 301 + index, (2 + index) % 32, []) for index in range(60)]
    ticks = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            ticks.append((int(dut.g_beam[3].u_slots.sl_clk.value),
                          int(dut.clu_valid.value) >> 24, int(dut.clu_epoch_act.value)))

    watcher = cocotb.start_soon(watch())
    expected, _, _ = await bench.run(jobs)
    watcher.cancel()
    compare(dut, bench.events, expected)
    recs = records(bench.events)
    assert [r.beam for r in recs] == [0, 3] and all(r.flags & FLAG_TRIGGERED for r in recs)
    closed = [index for index, tick in enumerate(ticks) if tick[2] == 2 and tick[1] == 0]
    assert closed, "beam 3 never emptied"
    # one edge after the last valid bit clears, the gate has closed for good
    assert not any(tick[0] for tick in ticks[closed[0] + 2:]), "beam 3 still clocked"


@cocotb.test()
async def cluster_reset_mid_traffic(dut):
    """A reset with open clusters and a full point FIFO forgets them, shows
    no trigger or record while asserted, and a point offered in the first
    cycle after it opens a fresh table."""
    bench = Bench(dut, 36)
    rng = np.random.default_rng(36)
    await bench.start()
    config = make_config(link_t=4, link_d=4, hold=2, trig=0x0800)

    def sequence(count, start):
        jobs = []
        for index in range(count):
            points = [(beam, int(trial), int(rng.integers(0, 10)), int(rng.integers(0x600, 0x1000)), 0)
                      for beam in range(N_BEAM)
                      for trial in sorted(set(rng.integers(0, N_DM, size=6).tolist()))]
            jobs.append(Job(1, config, 0, start + index, index % 32, points))
        return jobs

    drive = cocotb.start_soon(bench.drive(sequence(10, 500)))
    await ClockCycles(dut.clk, 400)
    drive.cancel()
    dut.rst_n.value = 0
    dut.pk_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.clu_trg_valid.value) and not int(dut.clu_rec_valid.value)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.events = []
    bench.retired = 0
    jobs = sequence(20, 900) + flush_jobs(1, config, 920, 30, 20)
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    assert len(records(expected)) > 20


@cocotb.test()
async def cluster_round_wrap(dut):
    """Round indices wrap at 2^24 while clusters are open: a cluster that
    spans the wrap, a merge whose equal peaks sit on either side of it, a
    hold counted across it, a normal close and an early close after it."""
    bench = Bench(dut, 38)
    await bench.start()
    config = make_config(link_t=4, link_d=2, hold=6, trig=0x0900)
    wrap = RND_MOD
    jobs = [
        # beam 0: one cluster from before the wrap to after it
        Job(1, config, 0, wrap - 5, 0, [(0, 40, 2, 0x0800, 0)]),
        Job(1, config, 0, wrap - 3, 1, [(0, 41, 2, 0x0A00, 0)]),
        # beam 2: equal peaks on either side of the wrap, bridged later
        Job(1, config, 0, wrap - 1, 2, [(0, 42, 2, 0x0700, 0), (2, 10, 1, 0x0C00, 0)]),
        Job(1, config, 0, wrap + 1, 3, [(0, 43, 3, 0x0700, 0), (2, 14, 1, 0x0C00, 0)]),
        Job(1, config, 0, wrap + 2, 4, [(2, 12, 1, 0x0600, 0)]),
    ]
    # beam 1: eight clusters up to the wrap, then a ninth after it closes the
    # one opened first early
    for index in range(SLOTS):
        jobs.append(Job(1, config, 0, wrap + 3, 5 + index,
                        [(1, 10 * index + 3, 0, 0x0A00 if index == 0 else 0x0700, 0)]))
    jobs[-SLOTS].rnd = wrap - 8
    for index in range(1, SLOTS):
        jobs[-SLOTS + index].rnd = wrap - 8 + index
    jobs.append(Job(1, config, 0, wrap + 4, 13, [(1, 100, 0, 0x0700, 0)]))
    jobs += flush_jobs(1, config, wrap + 5, 40, 14)
    jobs.sort(key=lambda job: job.rnd)
    for index, job in enumerate(jobs):
        job.tag = index % 32
    expected, points, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = records(bench.events)
    assert bench.points_counted == points and len(recs) == 2 + SLOTS + 1
    spanning = [r for r in recs if r.beam == 0][0]
    assert spanning.members == 4 and spanning.t_before == 2 and spanning.t_after == 4
    bridged = [r for r in recs if r.beam == 2][0]
    assert bridged.members == 3 and bridged.trial == 10, "the peak before the wrap is the earlier"
    early = [r for r in recs if r.flags & FLAG_EARLY]
    assert len(early) == 1 and early[0].beam == 1 and early[0].trial == 3
    assert early[0].flags & FLAG_TRIGGERED
    assert len(triggers(bench.events)) == 3


@cocotb.test()
async def cluster_estimate(dut):
    """The reported position is the coarsest-resolution member within a
    quarter of the peak S/N, with the peak's S/N: a coarser member taken, one
    below the floor and a finer one passed over, an estimate dropped when the
    peak rises, a tie between the estimates of two merged clusters, and a
    point that ties with the estimate."""
    bench = Bench(dut, 39)
    await bench.start()
    config = make_config(link_t=8, link_d=20, hold=16, trig=0x0800)
    points = [
        # beam 0
        (100, 0, (0, 40, 3, 0x1000, 0)),
        (102, 2, (0, 10, 2, 0x0D00, 0)),     # coarser and within the margin
        (104, 3, (0, 5, 1, 0x0B00, 0)),      # below the floor
        (106, 1, (0, 20, 4, 0x0C00, 0)),     # within the margin but finer
        # beam 1
        (200, 0, (1, 30, 0, 0x0A00, 0)),
        (201, 1, (1, 15, 0, 0x0900, 0)),     # taken
        (203, 0, (1, 31, 5, 0x1400, 0)),     # the peak rises and drops it
        # beam 2: equal estimates of two clusters that a point merges
        (300, 2, (2, 5, 0, 0x0900, 0)),
        (300, 2, (2, 12, 1, 0x0900, 0)),
        (302, 0, (2, 40, 1, 0x0A00, 0)),
        # beam 3: a coarse point exactly at the floor, then its twin
        (400, 0, (3, 64, 2, 0x1000, 0)),
        (402, 4, (3, 4, 8, 0x0C00, 0)),
        (404, 4, (3, 4, 9, 0x0C00, 0)),
    ]
    jobs = []
    for rnd, res, point in points:
        if jobs and jobs[-1].rnd == rnd and jobs[-1].res == res:
            jobs[-1].points.append(point)
        else:
            jobs.append(Job(1, config, res, rnd, len(jobs) % 32, [point]))
    jobs += flush_jobs(1, config, 420, 40, len(jobs))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = {r.beam: r for r in records(bench.events)}
    assert len(recs) == 4
    assert (recs[0].res, recs[0].trial, recs[0].snr, recs[0].width) == (2, 10, 0x1000, 3)
    assert recs[0].time == time_of(1) and recs[0].t_before == 2 and recs[0].t_after == 4
    assert (recs[1].res, recs[1].trial, recs[1].snr) == (0, 31, 0x1400)
    assert (recs[2].res, recs[2].trial, recs[2].snr) == (2, 5, 0x0A00)
    assert (recs[3].res, recs[3].trial, recs[3].width) == (4, 4, 24)
    trgs = {t[0]: t for t in triggers(bench.events)}
    assert trgs[0][1:5] == (2, 10, 3, 0x1000) and trgs[0][5] == time_of(1)


@cocotb.test()
async def cluster_centre_trial(dut):
    """The trigger and the record report the middle of the estimate's run,
    while the linking test and the delay span use the point's own trial: a
    run middle that would link where the trial does not, and a coarser
    estimate whose run middle differs from its trial."""
    bench = Bench(dut, 40)
    await bench.start()
    config = make_config(link_t=8, link_d=4, hold=16, trig=0x0800)
    jobs = [
        # beam 0: run middles left and right of the trials
        Job(1, config, 0, 100, 0, [(0, 40, 3, 0x1000, 0, (34, 40))]),
        Job(1, config, 1, 101, 1, [(0, 21, 2, 0x0F80, 0, (21, 25))]),
        # beam 1: the run middle of the second point lies within the reach of
        # the first, its own trial does not, although its box is wide, so it
        # opens a cluster of its own
        Job(1, config, 0, 110, 2, [(1, 10, 0, 0x0900, 0, (10, 14)), (1, 16, 8, 0x0A00, 0, (10, 16))]),
    ]
    jobs += flush_jobs(1, config, 120, 40, len(jobs))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = sorted(records(bench.events), key=lambda r: (r.beam, r.delay_min))
    assert len(recs) == 3
    assert (recs[0].res, recs[0].trial, recs[0].snr, recs[0].width) == (1, 23, 0x1000, 3)
    assert (recs[0].delay_min, recs[0].delay_max) == (40, 42)
    assert (recs[1].trial, recs[1].delay_min) == (12, 10)
    assert (recs[2].trial, recs[2].delay_min) == (13, 16)
    trgs = {t[0]: t for t in triggers(bench.events)}
    assert trgs[0][1:5] == (1, 23, 3, 0x1000)


@cocotb.test()
async def cluster_estimate_open_cases(dut):
    """Two cases that the estimate rule leaves open, with their specified
    outcome: a coarser member passed over is not recalled when the peak rises
    (design review LC-3), and a cluster that links two bursts reports the
    position of one with the S/N of the other (LC-4)."""
    bench = Bench(dut, 41)
    await bench.start()
    config = make_config(link_t=16, link_d=8, hold=16, trig=0x0800)
    jobs = [
        # beam 0: x1 at 12.0, x2 at 11.0 and x4 at 10.0 leave the x4 member as
        # the estimate. An x1 point at 14.0 lifts the floor to 10.5, so the x4
        # estimate drops and the x2 member, which would qualify, is gone.
        Job(1, config, 0, 200, 0, [(0, 40, 2, 0x0C00, 0)]),
        Job(1, config, 1, 201, 1, [(0, 20, 2, 0x0B00, 0)]),
        Job(1, config, 2, 203, 2, [(0, 10, 2, 0x0A00, 0)]),
        Job(1, config, 0, 204, 3, [(0, 41, 3, 0x0E00, 0)]),
        # beam 1: a burst at x1, delay 40, S/N 20.0, and another at x2, delay
        # 44, S/N 16.0, eleven rounds later
        Job(1, config, 0, 300, 4, [(1, 40, 1, 0x1400, 0)]),
        Job(1, config, 1, 311, 5, [(1, 22, 2, 0x1000, 0)]),
    ]
    jobs += flush_jobs(1, config, 312, 60, len(jobs))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = {r.beam: r for r in records(bench.events)}
    assert (recs[0].res, recs[0].trial, recs[0].snr) == (0, 41, 0x0E00)
    assert (recs[1].res, recs[1].trial, recs[1].snr) == (1, 22, 0x1400)
    trgs = {t[0]: t for t in triggers(bench.events)}
    assert trgs[1][1:3] == (1, 22) and trgs[1][4] == 0x1400


@cocotb.test()
async def cluster_second_burst(dut):
    """A second burst at the DM of a cluster that has triggered opens its own
    cluster and raises its own trigger, while the wide boxes that still hold
    the first burst stay with it."""
    bench = Bench(dut, 42)
    await bench.start()
    config = make_config(link_t=32, link_d=8, hold=16, trig=0x0800)
    # an end marker in every round from 100, bursts at trial 50 in rounds 100
    # (S/N 9.0) and 125 (S/N 20.0) on beam 0, and on beam 1 a pulse at round
    # 200 and a box of 128 rounds that holds it
    points = {100: (0, [(0, 50, 0, 0x0900, 0)]), 125: (0, [(0, 50, 0, 0x1400, 0)]),
              200: (0, [(1, 40, 0, 0x1000, 0)]), 224: (2, [(1, 10, 9, 0x0700, 0)])}
    jobs = []
    for rnd in range(100, 290):
        res, found = points.get(rnd, (0, []))
        jobs.append(Job(1, config, res, rnd, (rnd - 100) % 32, found))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    trgs = triggers(bench.events)
    assert [(t[0], t[4], t[5]) for t in trgs] == [(0, 0x0900, time_of(0)), (0, 0x1400, time_of(25)),
                                                   (1, 0x1000, time_of(4))]
    recs = records(bench.events)
    assert [(r.beam, r.snr, r.time, r.members) for r in recs] == \
        [(0, 0x0900, time_of(0), 1), (0, 0x1400, time_of(25), 1), (1, 0x1000, time_of(4), 2)]
    assert all(r.flags & FLAG_TRIGGERED for r in recs)


@cocotb.test()
async def cluster_box_holds_two_events(dut):
    """A wide box that holds a triggered event and a later one joins neither
    into the other: the later event's cluster keeps its trigger and record,
    and once both have triggered the box joins only the one opened first."""
    bench = Bench(dut, 43)
    await bench.start()
    config = make_config(link_t=64, link_d=8, hold=16, trig=0x0800)
    tail = (2, 10, 9, 0x0700, 0)       # x4, delay 40, box of 128 rounds
    jobs = [
        Job(1, config, 0, 100, 0, [(2, 40, 0, 0x1000, 0)]),
        Job(1, config, 2, 120, 1, [tail]),
        Job(1, config, 2, 140, 2, [tail]),
        Job(1, config, 2, 160, 3, [tail]),
        Job(1, config, 2, 180, 4, [tail]),
        # the later event at delay 41, late for the first cluster
        Job(1, config, 0, 190, 5, [(2, 41, 1, 0x0C00, 0)]),
        # boxes that hold both events, before and after the second trigger
        Job(1, config, 2, 200, 6, [tail]),
        Job(1, config, 0, 210, 7, []),
        Job(1, config, 2, 220, 8, [tail]),
    ]
    jobs += flush_jobs(1, config, 221, 100, len(jobs))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    trgs = triggers(bench.events)
    assert [(t[2], t[4]) for t in trgs] == [(40, 0x1000), (41, 0x0C00)]
    recs = sorted(records(bench.events), key=lambda r: r.time)
    assert [(r.trial, r.snr, r.members) for r in recs] == [(40, 0x1000, 6), (41, 0x0C00, 2)]
    assert all(r.flags & FLAG_TRIGGERED for r in recs)


@cocotb.test()
async def cluster_ridge_ends(dut):
    """The reported trial spans the runs of the steps beside the estimate: a
    later point beside the estimate, an earlier estimate beside a new one, a
    step too far, an S/N too low, and runs that reach either end of the
    trial range, which report the estimate's own trial."""
    bench = Bench(dut, 44)
    await bench.start()
    config = make_config(link_t=8, link_d=20, hold=16, trig=0x0800)
    last = N_DM - 1
    jobs = [
        Job(1, config, 0, 100, 0, [(0, 40, 3, 0x0A00, 0, (40, 44)), (1, 50, 3, 0x0A00, 0, (48, 52)),
                                   (2, 60, 3, 0x0900, 0, (58, 62)), (3, 2, 3, 0x0A00, 0, (0, 5)),
                                   (3, last - 2, 3, 0x0A00, 0, (last - 5, last))]),
        # beam 0 widens by the point beside its estimate, beam 1 by the
        # estimate beside its new one, beam 2 keeps apart on S/N
        Job(1, config, 0, 101, 1, [(0, 41, 3, 0x0A00, 0, (41, 45)), (1, 52, 3, 0x0A40, 0, (50, 56)),
                                   (2, 61, 3, 0x0A00, 0, (60, 66))]),
        # two rounds from the estimate, so not beside it
        Job(1, config, 0, 102, 2, [(0, 42, 3, 0x0A00, 0, (42, 50))]),
    ]
    jobs += flush_jobs(1, config, 103, 40, len(jobs))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = sorted(records(bench.events), key=lambda r: (r.beam, r.delay_min))
    assert [(r.beam, r.trial) for r in recs] == [(0, 42), (1, 52), (2, 63), (3, 2), (3, last - 2)]
    trgs = sorted(triggers(bench.events))
    assert [(t[0], t[2]) for t in trgs] == [(0, 42), (1, 52), (2, 63), (3, 2), (3, last - 2)]


@cocotb.test()
async def cluster_delay_reach(dut):
    """The wider boxes of one pulse at larger trials, a few rounds after its
    peak and more than LINK_DELAY above its members, join its cluster through
    the rounds since its last member, so the pulse gives one trigger and one
    record. A pulse one trial beyond that reach keeps its own."""
    bench = Bench(dut, 46)
    await bench.start()
    config = make_config(link_t=32, link_d=8, hold=16, trig=0x0800)
    points = {
        190: [(0, 37, 8, 0x0700, 0)],
        194: [(0, 45, 7, 0x0900, 0)],
        197: [(0, 52, 6, 0x0C00, 0)],
        200: [(0, 59, 4, 0x1364, 0), (0, 60, 5, 0x0F00, 0), (1, 59, 4, 0x1364, 0)],
        205: [(0, 69, 5, 0x0B33, 0), (1, 79, 5, 0x0C00, 0)],
        207: [(0, 74, 6, 0x0A00, 0)],
        209: [(0, 79, 6, 0x0900, 0)],
        212: [(0, 85, 7, 0x0800, 0)],
    }
    jobs = [Job(1, config, 0, rnd, (rnd - 190) % 32, points.get(rnd, []))
            for rnd in range(190, 300)]
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    trgs = sorted(triggers(bench.events))
    assert [(t[0], t[2]) for t in trgs] == [(0, 59), (1, 59), (1, 79)]
    recs = sorted(records(bench.events), key=lambda r: (r.beam, r.delay_min))
    assert [(r.beam, r.delay_min, r.delay_max, r.members) for r in recs] == \
        [(0, 37, 85, 9), (1, 59, 59, 1), (1, 79, 79, 1)]


@cocotb.test()
async def cluster_widest_box(dut):
    """The delay reach grows with the narrower of the point's box and the
    cluster's widest box, so only a wide point and a wide cluster link across
    a wide delay gap. Each end of the window is taken one step inside and one
    step beyond its reach, with the point's box and with the cluster's as the
    narrower. The local maxima of one wide x4 pulse in one round give one
    cluster and one trigger, a narrow point 10 or 32 delays beside a box of
    24 samples keeps its own record, a joining box raises the widest box, and
    a merge keeps the wider box of the later cluster."""
    bench = Bench(dut, 48)
    await bench.start()
    config = make_config(link_t=4, link_d=8, hold=16, trig=0x0800)
    snr = 0x0900
    points = {
        # beams 0 and 1: x4 trials 50, 59 and 66 with boxes of 24, 12 and 6
        # samples, then a box of 4 samples at delays 288 (inside) and 292
        300: (2, [(0, 50, 8, 0x0C00, 0), (0, 59, 6, 0x0E00, 0), (0, 66, 4, 0x0B00, 0),
                  (0, 72, 3, 0x0700, 0),
                  (1, 50, 8, 0x0C00, 0), (1, 59, 6, 0x0E00, 0), (1, 66, 4, 0x0B00, 0),
                  (1, 73, 3, 0x0700, 0)]),
        # beams 2 and 3: a box of 24 samples at delay 100, then points below
        # it in the next round
        310: (0, [(2, 100, 8, snr, 0), (3, 100, 8, snr, 0)]),
        311: (0, [(2, 91, 0, snr, 0), (3, 68, 0, snr, 0)]),
        # beams 0 and 1: points above a box of 24 samples at delay 20
        320: (0, [(0, 20, 8, snr, 0), (0, 29, 0, snr, 0), (1, 20, 8, snr, 0), (1, 30, 0, snr, 0)]),
        330: (0, [(0, 20, 8, snr, 0), (0, 44, 7, snr, 0), (1, 20, 8, snr, 0), (1, 45, 7, snr, 0)]),
        # boxes of 24 samples above a box of 4 samples at delay 40
        340: (0, [(0, 40, 3, snr, 0), (0, 52, 8, snr, 0), (1, 40, 3, snr, 0), (1, 53, 8, snr, 0)]),
        # beams 2 and 3: one step beyond and inside, below a box of 24 samples
        350: (0, [(2, 100, 8, snr, 0), (3, 100, 8, snr, 0)]),
        351: (0, [(2, 90, 0, snr, 0), (3, 76, 7, snr, 0)]),
        360: (0, [(2, 100, 8, snr, 0), (3, 80, 3, snr, 0)]),
        361: (0, [(2, 75, 7, snr, 0), (3, 68, 8, snr, 0)]),
        # beam 2: boxes of 24 samples below a box of 4 samples at delay 80
        370: (0, [(2, 80, 3, snr, 0)]),
        371: (0, [(2, 67, 8, snr, 0)]),
        # beam 0: a narrow point 32 above a box of 24 samples. Beam 1: a box
        # of 24 samples joins a narrow point, and a box of 16 samples follows
        # where only the raised widest box reaches.
        380: (0, [(0, 20, 8, snr, 0), (0, 52, 0, snr, 0),
                  (1, 30, 0, snr, 0), (1, 39, 8, snr, 0), (1, 63, 7, snr, 0)]),
        # beam 3: a narrow cluster at delay 30, a wide one at 10 opened later,
        # a box of 16 samples that joins both, and a box of 24 samples that
        # only the merged widest box reaches
        390: (0, [(3, 30, 0, snr, 0)]),
        391: (0, [(3, 10, 8, snr, 0)]),
        392: (0, [(3, 21, 7, snr, 0), (3, 62, 8, snr, 0)]),
    }
    jobs = []
    for rnd in range(300, 430):
        res, found = points.get(rnd, (0, []))
        jobs.append(Job(1, config, res, rnd, (rnd - 300) % 32, found))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = records(bench.events)
    assert sorted((r.beam, r.delay_min, r.delay_max, r.members) for r in recs) == sorted([
        # x4 pulse
        (0, 200, 288, 4), (1, 200, 264, 3), (1, 292, 292, 1),
        # above a box of 24 samples
        (0, 20, 29, 2), (1, 20, 20, 1), (1, 30, 30, 1),
        (0, 20, 44, 2), (1, 20, 20, 1), (1, 45, 45, 1),
        (0, 20, 20, 1), (0, 52, 52, 1),
        # above a box of 4 samples
        (0, 40, 52, 2), (1, 40, 40, 1), (1, 53, 53, 1),
        # below a box of 24 samples
        (2, 91, 100, 2), (2, 100, 100, 1), (2, 90, 90, 1),
        (3, 100, 100, 1), (3, 68, 68, 1),
        (3, 76, 100, 2), (2, 100, 100, 1), (2, 75, 75, 1),
        # below a box of 4 samples
        (3, 68, 80, 2), (2, 80, 80, 1), (2, 67, 67, 1),
        # raised and merged widest boxes
        (1, 30, 63, 3), (3, 10, 62, 4)])
    trgs = triggers(bench.events)
    assert len(trgs) == len(recs) - 1
    assert sorted(t[0] for t in trgs if t[4] == 0x0E00) == [0, 1]


@cocotb.test()
async def cluster_rising_ridge(dut):
    """A peak that climbs along a ridge by less than a thirty-second a round
    reports the ridge of its own steps, not ends handed on from the side lobes
    where the climb began. On beam 2 the ridge lies above AMP_GATE and every
    estimate keeps its own run. On beam 1 the same ridge at half the S/N lies
    below it and takes the runs of the steps beside its estimate."""
    bench = Bench(dut, 47)
    await bench.start()
    config = make_config(link_t=32, link_d=8, hold=16, trig=0x0800)
    points = {}
    for step in range(31):
        trial = 80 + (36 * step) // 30
        run = (73, 85) if step == 0 else (trial - 2, trial + 4)
        rise = (55.02 / 40) ** (step / 30)
        points[390 + step] = [(1, trial, 9, int(20 * 256 * rise), 0, run),
                              (2, trial, 9, int(40 * 256 * rise), 0, run)]
    jobs = [Job(1, config, 0, rnd, (rnd - 390) % 32, points.get(rnd, []))
            for rnd in range(390, 480)]
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    near = {time_of((rnd - 390) % 32) for rnd in (419, 420, 421)}
    trgs = sorted(triggers(bench.events))
    recs = sorted(records(bench.events), key=lambda r: r.beam)
    assert [t[0] for t in trgs] == [1, 2] and [r.beam for r in recs] == [1, 2]
    for trg, rec in zip(trgs, recs):
        assert abs(trg[2] - 116) <= 1 and trg[5] in near
        assert abs(rec.trial - 116) <= 1 and rec.time in near


@cocotb.test()
async def cluster_amplitude_rank(dut):
    """Two members of one resolution rank by amplitude when both S/N are at or
    above AMP_GATE, and by S/N otherwise: the member of lower S/N and higher
    amplitude becomes the estimate (beam 0, and beam 2 with both S/N exactly
    at the gate), and it does not when its S/N lies one below the gate
    (beam 1) or when both lie below it (beam 3)."""
    bench = Bench(dut, 50)
    await bench.start()
    config = make_config(link_t=8, link_d=20, hold=16, trig=0x0800)
    jobs = [
        Job(1, config, 0, 100, 0, [(0, 40, 3, 0x2400, 0, (38, 42), 0x30000),
                                   (1, 40, 3, 0x2400, 0, (38, 42), 0x30000),
                                   (2, 40, 3, AMP_GATE, 0, (38, 42), 0x30000),
                                   (3, 40, 3, AMP_GATE - 1, 0, (38, 42), 0x30000)]),
        Job(1, config, 0, 101, 1, [(0, 41, 4, 0x2200, 0, (39, 45), 0x38000),
                                   (1, 41, 4, AMP_GATE - 1, 0, (39, 45), 0x38000),
                                   (2, 41, 4, AMP_GATE, 0, (39, 45), 0x38000),
                                   (3, 41, 4, AMP_GATE - 2, 0, (39, 45), 0x38000)]),
    ]
    jobs += flush_jobs(1, config, 102, 40, len(jobs))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = sorted(records(bench.events), key=lambda r: r.beam)
    assert [(r.beam, r.snr, r.trial, r.width, r.time) for r in recs] == [
        (0, 0x2400, 42, 6, time_of(1)),
        (1, 0x2400, 40, 4, time_of(0)),
        (2, AMP_GATE, 42, 6, time_of(1)),
        (3, AMP_GATE - 1, 41, 4, time_of(0))]
    trgs = sorted(triggers(bench.events))
    assert [(t[0], t[2], t[5]) for t in trgs] == [(r.beam, r.trial, r.time) for r in recs]


@cocotb.test()
async def cluster_bright_ridge(dut):
    """An estimate at or above AMP_GATE reports the middle of its own run,
    where a point beside it (beam 0, rule 3) or a joined estimate beside it
    (beam 1 and, below the gate, beam 3, rule 2) would have widened the ridge.
    Beam 2 repeats beam 0 below the gate, where the point widens it."""
    bench = Bench(dut, 51)
    await bench.start()
    config = make_config(link_t=8, link_d=20, hold=16, trig=0x0800)
    jobs = [
        Job(1, config, 0, 100, 0, [(0, 40, 3, 0x2400, 0, (38, 42), 0x40000),
                                   (1, 40, 3, 0x2400, 0, (38, 42), 0x30000),
                                   (2, 40, 3, 0x1400, 0, (38, 42), 0x40000),
                                   (3, 40, 3, AMP_GATE - 0x10, 0, (34, 46), 0x40000)]),
        Job(1, config, 0, 101, 1, [(0, 41, 3, 0x2380, 0, (36, 48), 0x30000),
                                   (1, 41, 3, 0x2380, 0, (40, 44), 0x40000),
                                   (2, 41, 3, 0x1380, 0, (36, 48), 0x30000),
                                   (3, 41, 3, AMP_GATE + 0x10, 0, (40, 42), 0x10000)]),
    ]
    jobs += flush_jobs(1, config, 102, 40, len(jobs))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = sorted(records(bench.events), key=lambda r: r.beam)
    assert [(r.beam, r.trial, r.time) for r in recs] == [
        (0, 40, time_of(0)), (1, 42, time_of(1)), (2, 42, time_of(0)), (3, 41, time_of(1))]
    trgs = sorted(triggers(bench.events))
    assert [(t[0], t[2]) for t in trgs] == [(r.beam, r.trial) for r in recs]


@cocotb.test()
async def cluster_amplitude_merge(dut):
    """A point that bridges two clusters of bright members chooses the
    estimate by amplitude over the merged peak, the joined estimates in
    opening order and the point, and a tie keeps the earlier candidate: the
    joined estimate of lower S/N wins by amplitude (beam 0), the peak of the
    later cluster, its own estimate, wins a tie with the earlier cluster's
    estimate (beam 1), the earlier cluster's estimate wins a tie with a later
    estimate that is not its cluster's peak (beam 2), and a point that takes
    the peak wins a tie with the estimate it joins (beam 3)."""
    bench = Bench(dut, 52)
    await bench.start()
    config = make_config(link_t=8, link_d=20, hold=16, trig=0xF000)
    jobs = [
        Job(1, config, 0, 100, 0, [(0, 20, 3, 0x3000, 0, (18, 22), 0x10000),
                                   (0, 60, 3, 0x2800, 0, (58, 62), 0x30000),
                                   (1, 20, 3, 0x2800, 0, None, 0x30000),
                                   (1, 60, 3, 0x3000, 0, None, 0x30000),
                                   (2, 20, 3, 0x2A00, 0, None, 0x30000),
                                   (2, 60, 3, 0x3000, 0, None, 0x10000),
                                   (3, 20, 3, 0x2A00, 0, None, 0x30000)]),
        Job(1, config, 0, 101, 1, [(0, 40, 3, 0x2600, 0, (38, 42), 0x20000),
                                   (1, 40, 3, 0x2600, 0, None, 0x20000),
                                   (2, 61, 3, 0x2C00, 0, None, 0x30000),
                                   (3, 22, 3, 0x3000, 0, None, 0x30000)]),
        Job(1, config, 0, 102, 2, [(2, 40, 3, 0x2500, 0, None, 0x20000)]),
    ]
    jobs += flush_jobs(1, config, 103, 40, len(jobs))
    expected, _, _ = await bench.run(jobs)
    compare(dut, bench.events, expected)
    recs = sorted(records(bench.events), key=lambda r: r.beam)
    assert [(r.beam, r.snr, r.trial, r.time, r.delay_min, r.delay_max, r.members)
            for r in recs] == [
        (0, 0x3000, 60, time_of(0), 20, 60, 3),
        (1, 0x3000, 60, time_of(0), 20, 60, 3),
        (2, 0x3000, 20, time_of(0), 20, 61, 4),
        (3, 0x3000, 22, time_of(1), 20, 22, 2)]


@cocotb.test()
async def cluster_amplitude_edges(dut):
    """The estimate choice on boundary values against the model: S/N on
    AMP_GATE and on the estimate floors of one another, amplitudes that
    repeat, 0 and 2^24 - 1 among them, and points spread around one delay per
    beam that open clusters side by side and bridge them, at x1 to x4, over
    four epochs of random link lengths, hold and trigger threshold, with
    bubbles."""
    bench = Bench(dut, 54)
    rng = np.random.default_rng(54)
    await bench.start()
    jobs = []
    rnd = 300
    tag = 0
    for epoch in range(1, 5):
        config = make_config(link_t=int(rng.integers(2, 10)), link_d=int(rng.integers(1, 6)),
                             hold=int(rng.integers(0, 30)),
                             trig=int(rng.choice([0x1000, 0x2400, 0xF000])))
        jobs.append(Job(epoch, config, 0, rnd + 1, tag, [], cfg=True))
        tag = (tag + 1) % 32
        for _ in range(250):
            rnd += int(rng.integers(1, 3))
            res = int(rng.choice([0, 0, 0, 1, 1, 2]))
            points = []
            for beam in range(N_BEAM):
                if rng.random() < 0.3:
                    continue
                count = int(rng.integers(1, 4))
                spread = (20 + 10 * beam + rng.integers(-8, 9, size=count)) >> res
                for trial in sorted(set(int(t) for t in spread)):
                    run = (max(0, trial - int(rng.integers(0, 4))),
                           min(N_DM - 1, trial + int(rng.integers(0, 4))))
                    points.append((beam, trial, int(rng.integers(0, 10)), int(rng.choice(EDGE_SNR)),
                                   0, run, int(rng.choice(EDGE_AMP))))
            jobs.append(Job(epoch, config, res, rnd, tag, points))
            tag = (tag + 1) % 32
    jobs += flush_jobs(4, config, rnd + 1, 40, tag)
    bridges, placed = estimate_counts(jobs)
    expected, points, cycles = await bench.run(jobs, bubble=0.1)
    compare(dut, bench.events, expected)
    dut._log.info(f"{points} points, {bridges} bridging, {placed} estimates placed above their "
                  f"peak by amplitude, {len(triggers(expected))} triggers, "
                  f"{len(records(expected))} records in {cycles} cycles")
    assert bridges > 30 and placed > 70


@cocotb.test()
async def cluster_time_fifo_empty(dut):
    """Points processed while the point FIFO runs empty, after it has wrapped
    many times, report the time of their own job's tag."""
    bench = Bench(dut, 45)
    rng = random.Random(45)
    await bench.start()
    config = make_config(link_t=2, link_d=2, hold=0, cand=0x0600, trig=0x0800)

    # a burst below the trigger threshold fills and wraps the point FIFO
    burst = [(beam, trial, 0, 0x0700, 0) for beam in range(N_BEAM) for trial in range(1, N_DM, 2)]
    jobs = [Job(1, config, 0, 100, 0, burst)] + flush_jobs(1, config, 101, 20, 1)

    # Each job below offers its points after an idle stretch and its end
    # marker long after them, so that the FIFO is empty while its last point
    # is processed. One or two points a job keep the stale entries' tags
    # apart from the job's own.
    rnd = 121
    for index in range(48):
        res = rng.randrange(0, 3)
        points = []
        for beam in sorted(rng.sample(range(N_BEAM), rng.choice((1, 1, 2)))):
            points.append((beam, (7 * index + 3 * beam) % (N_DM >> res), rng.randrange(0, 10),
                           rng.choice((0x0900, 0x0C00, 0x1200)), 0))
        jobs.append(Job(1, config, res, rnd, 0, points, lead=60, pause=rng.choice((10, 16, 24))))
        rnd += 4
    jobs += flush_jobs(1, config, rnd, 30, 0)
    for index, job in enumerate(jobs):
        job.tag = index % 32

    expected, points, cycles = await bench.run(jobs)
    compare(dut, bench.events, expected)
    dut._log.info(f"{points} points, {len(triggers(expected))} triggers, "
                  f"{len(records(expected))} records in {cycles} cycles")
    assert len(triggers(expected)) >= 48


# ============================================================================
# pytest entry point
# ============================================================================
def test_cluster():
    from ovf_build import TEST_SIZE as BUILD_SIZE, REPO, run_cocotb
    run_cocotb(
        toplevel="ovf_cluster",
        filelists=["rtl/detect/detect.f"],
        test_module="test_cluster",
        build_name="detect/cluster",
        parameters=BUILD_SIZE,
        extra_sources=[REPO / "dv/sva/ovf_cluster_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        test_dir=HERE,
    )
