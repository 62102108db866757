# ----------------------------------------------------------------------------
# test_engine.py: dedispersion engine tests against the FDMT model
# ----------------------------------------------------------------------------
import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[2] / "model"))

from ovfmodel.consts import N_RES, TEST_SIZE  # noqa: E402
from ovfmodel.fdmt import FdmtEngine, Job  # noqa: E402
from ovfmodel.plan import compile_plan, decode_entry  # noqa: E402

# Simulated-time watchdog per test, several times the longest passing run,
# so a hang fails the test instead of running into the wall-clock limit.
WATCHDOG_MS = 2


# ============================================================================
# Sizes (test build)
# ============================================================================
N_BEAM = TEST_SIZE.n_beam
N_CHAN = TEST_SIZE.n_chan
N_DM = TEST_SIZE.n_dm
STREAM_WORDS = TEST_SIZE.stream_words
STATE_W = TEST_SIZE.state_w
JB_WORDS = N_CHAN // 16
JOB_SLOTS = 8
ROUND_CYCLES = 2289
CLOCK_NS = 2
SEL_HEADER = 0
SEL_ENTRIES = 4
ALL_BEAMS = (1 << N_BEAM) - 1
LONG_CODES = (16 | 10, 11)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# ============================================================================
# Plans
# ============================================================================
@dataclass
class PlanImage:
    entries: list
    level_end: list
    warmup: int


def image_of(plan):
    return PlanImage(list(plan.entries), list(plan.level_end), plan.warmup)


def full_plan():
    return image_of(compile_plan(TEST_SIZE))


def short_plan(max_delay=12, f_lo=0.75, f_hi=1.5):
    return image_of(compile_plan(TEST_SIZE, f_lo=f_lo, f_hi=f_hi, max_delay=max_delay))


def bad_region_plan():
    """Short plan with one ring write and one ring read moved past the region."""
    image = short_plan()
    entries = list(image.entries)
    base_mask = ((1 << 19) - 1)
    bad_base = STREAM_WORDS - 1
    wr_done = rd_done = False
    for index, entry in enumerate(entries):
        fields = decode_entry(entry)
        if not wr_done and fields["kind"] == 1 and fields["dst"] == 1:
            entries[index] = (entry & ~(base_mask << 38)) | (bad_base << 38)
            wr_done = True
        elif not rd_done and fields["kind"] == 1 and fields["dst"] == 2 and index % 3 == 0:
            entries[index] = (entry & ~(base_mask << 4)) | (bad_base << 4)
            rd_done = True
    assert wr_done and rd_done
    return PlanImage(entries, image.level_end, image.warmup)


def long_code_plans(write):
    """Short plan with ring length codes past 2^10 and 3 x 2^9, as the engine
    gets it, and the same plan with those rings moved past the region instead,
    which the specification treats alike and the reference runs.

    The bases are kept low, so base plus length stays inside the region and
    only the length code is wrong. With write set, one ring write gets code 11;
    otherwise two ring reads get codes 3 x 2^10 and 2^11.
    """
    image = short_plan()
    long_codes = list(LONG_CODES)
    engine = list(image.entries)
    reference = list(image.entries)
    base_mask = (1 << 19) - 1
    len_mask = 31
    bad_base = STREAM_WORDS - 1
    changed = 0
    for index, entry in enumerate(image.entries):
        fields = decode_entry(entry)
        if fields["kind"] != 1:
            continue
        if write and not changed and fields["dst"] == 1 and fields["wr_base"] + 2048 <= STREAM_WORDS:
            engine[index] = (entry & ~(len_mask << 57)) | (11 << 57)
            reference[index] = (entry & ~(base_mask << 38)) | (bad_base << 38)
            changed += 1
        elif (not write and long_codes and fields["dst"] == 2 and index % 5 == 0
              and fields["rd_base"] + 3072 <= STREAM_WORDS):
            engine[index] = (entry & ~(len_mask << 23)) | (long_codes.pop(0) << 23)
            reference[index] = (entry & ~(base_mask << 4)) | (bad_base << 4)
            changed += 1
    assert changed == (1 if write else len(LONG_CODES))
    return (PlanImage(engine, image.level_end, image.warmup),
            PlanImage(reference, image.level_end, image.warmup))


def same_step_plan():
    """31-sample plan in which some ADDs read, at LAG 0, the ring that an
    earlier ADD of their level writes, so each reads the word written in its
    own step. Pairs are 1 to 12 entries apart at levels 1 to 4. Only the
    readers' ring fields change, so no word is written twice in a step and
    every ring stays longer than its largest lag."""
    image = short_plan(max_delay=31)
    entries = list(image.entries)
    fields = [decode_entry(entry) for entry in entries]
    starts = [0] + [end + 1 for end in image.level_end[:-1]]
    read_mask = ((1 << 19) - 1) << 4 | 31 << 23 | ((1 << 10) - 1) << 28
    used = set()
    pairs = []
    for level, distance in ((1, 1), (1, 2), (1, 3), (2, 4), (2, 5), (2, 6), (3, 8), (4, 12)):
        for writer in range(starts[level], image.level_end[level] + 1 - distance):
            reader = writer + distance
            if (fields[writer]["kind"] == 1 and fields[writer]["dst"] == 1
                    and fields[reader]["kind"] == 1 and not {writer, reader} & used):
                break
        else:
            raise AssertionError(f"no writer at level {level} for distance {distance}")
        ring = fields[writer]
        entries[reader] = ((entries[reader] & ~read_mask) | ring["wr_base"] << 4
                           | ring["wr_len"] << 23)
        used |= {writer, reader}
        pairs.append((writer, reader))
    return PlanImage(entries, image.level_end, image.warmup), pairs


# ============================================================================
# Jobs
# ============================================================================
@dataclass
class TbJob:
    res: int
    rnd: int
    epoch: int
    beams: int
    blank: int = 0
    gap: int = 0
    samples: dict = field(default_factory=dict)
    cfg: tuple = None          # (plan bank, beam enables) set with the job
    not_before: int = 0        # earliest cycle to start the job
    tag: int = 0


def make_samples(rng, beams):
    return {b: rng.integers(-8, 8, size=N_CHAN) for b in range(N_BEAM) if beams >> b & 1}


def round_jobs(rng, rounds, epoch, beams=ALL_BEAMS, res_mask=0x1F, first_round=0,
               pace=0, start_cycle=0):
    """Jobs of a run of rounds in the decimator's order, one per completed resolution."""
    jobs = []
    for index in range(rounds):
        rnd = first_round + index
        for res in range(N_RES):
            if res_mask >> res & 1 and rnd % (1 << res) == (1 << res) - 1:
                jobs.append(TbJob(res=res, rnd=rnd, epoch=epoch, beams=beams,
                                  samples=make_samples(rng, beams),
                                  not_before=start_cycle + index * pace))
    return jobs


# ============================================================================
# Reference
# ============================================================================
class Reference:
    """Model of the engine's configuration handling around the FDMT model."""

    def __init__(self, seed):
        self.model = FdmtEngine(TEST_SIZE, seed=seed)
        self.plans = {}
        self.act_epoch = 0
        self.act_bank = 0
        self.act_en = 0
        self.cfg = (0, 0)
        for beam in range(N_BEAM):
            for res in range(N_RES):
                self.model.blank_stream(beam, res)

    def write_plan(self, bank, image):
        self.plans[bank] = image

    def reset(self, seed):
        plans = self.plans
        self.__init__(seed)
        self.plans = {}
        del plans

    def run(self, job):
        if job.cfg is not None:
            self.cfg = job.cfg
        if job.epoch != self.act_epoch:
            self.act_epoch = job.epoch
            bank, enable = self.cfg
            if bank != self.act_bank:
                self.act_bank = bank
                image = self.plans.get(bank)
                if image is not None:
                    self.model.load_plan(image.entries, image.level_end, image.warmup)
                # every ring word of the old plan counts as unknown
                for beam in range(N_BEAM):
                    self.model.sleep_beam(beam)
                    for res in range(N_RES):
                        self.model.blank_stream(beam, res)
                self.model.fifo.clear()
            for beam in range(N_BEAM):
                if enable >> beam & 1 and not self.act_en >> beam & 1:
                    for res in range(N_RES):
                        self.model.blank_stream(beam, res)
                if self.act_en >> beam & 1 and not enable >> beam & 1:
                    self.model.sleep_beam(beam)
            self.act_en = enable
        running = job.beams & self.act_en
        beats = []
        if running and self.plans.get(self.act_bank) is not None:
            blocks = self.model.run_job(Job(
                res=job.res, rnd=job.rnd, epoch=job.epoch,
                beams=tuple(b for b in range(N_BEAM) if running >> b & 1),
                samples={b: job.samples[b] for b in range(N_BEAM) if running >> b & 1},
                blank={b: bool(job.blank >> b & 1) for b in range(N_BEAM)},
                gap={b: bool(job.gap >> b & 1) for b in range(N_BEAM)}))
            for block in blocks:
                for trial, value in zip(block.trials, block.values):
                    beats.append(dict(mark=0, beam=block.beam, trial=int(trial),
                                      value=int(value), warm=int(block.warm),
                                      since_gap=block.since_gap))
        beats.append(dict(mark=1))
        for beat in beats:
            beat.update(res=job.res, rnd=job.rnd, tag=job.tag, epoch=job.epoch)
        return beats


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.nrng = np.random.default_rng(seed)
        self.ref = Reference(seed)
        self.got = []
        self.expected = []
        self.free_slots = deque(range(JOB_SLOTS))
        self.busy_slots = deque()
        self.tags = 0
        self.slot_free_seen = 0
        self.max_job_wait = 0
        self.driven = {}
        self.log_base = 0
        self.finish_cycle = 0

    def put(self, name, value):
        """Write an input only when it changes, to keep Python off the edges."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("dec_jb_valid", "dec_jb_slot", "dec_jb_beam", "dec_jb_word", "dec_jb_data",
                     "dec_job_valid", "dec_job_slot", "dec_job_res", "dec_job_rnd",
                     "dec_job_tag", "dec_job_epoch", "dec_job_beams", "dec_job_blank",
                     "dec_job_gap", "cfg_plan_bank", "cfg_beam_en", "win_wr_valid",
                     "win_wr_sel", "win_wr_addr", "win_wr_data", "win_wr_bank",
                     "tb_stall_rate", "tb_wr_bp_rate", "tb_count_en", "tb_tr_hold_rate"):
            self.put(name, 0)
        await self.reset()

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.free_slots = deque(range(JOB_SLOTS))
        self.busy_slots = deque()
        self.slot_free_seen = 0
        await RisingEdge(self.dut.clk)

    async def write_plan(self, bank, image):
        """Window writes of a plan into one copy, header last."""
        dut = self.dut
        self.ref.write_plan(bank, image)
        writes = []
        for index, entry in enumerate(image.entries):
            writes.append((SEL_ENTRIES, 2 * index, entry & 0xFFFFFFFF))
            writes.append((SEL_ENTRIES, 2 * index + 1, entry >> 32))
        for level, end in enumerate(image.level_end):
            writes.append((SEL_HEADER, 1 + level, end))
        writes.append((SEL_HEADER, 0, image.warmup))
        self.put("win_wr_bank", bank)
        for sel, addr, data in writes:
            self.put("win_wr_valid", 1)
            self.put("win_wr_sel", sel)
            self.put("win_wr_addr", addr)
            self.put("win_wr_data", data)
            await RisingEdge(dut.clk)
        self.put("win_wr_valid", 0)

    # ------------------------------------------------------------------------
    # Job driver and trial log
    # ------------------------------------------------------------------------
    def now(self):
        return int(get_sim_time(unit="ns")) // CLOCK_NS

    async def wait_until(self, cycle):
        if cycle > self.now():
            await ClockCycles(self.dut.clk, cycle - self.now())

    async def window_writer(self, bank, image):
        """Plan writes through the window while jobs run."""
        put = self.put
        writes = []
        for index, entry in enumerate(image.entries):
            writes.append((SEL_ENTRIES, 2 * index, entry & 0xFFFFFFFF))
            writes.append((SEL_ENTRIES, 2 * index + 1, entry >> 32))
        for level, end in enumerate(image.level_end):
            writes.append((SEL_HEADER, 1 + level, end))
        writes.append((SEL_HEADER, 0, image.warmup))
        put("win_wr_bank", bank)
        for sel, addr, data in writes:
            put("win_wr_valid", 1)
            put("win_wr_sel", sel)
            put("win_wr_addr", addr)
            put("win_wr_data", data)
            await RisingEdge(self.dut.clk)
        put("win_wr_valid", 0)

    async def take_slot(self):
        """A free job slot, waiting for the engine to release one."""
        dut = self.dut
        while True:
            released = int(dut.tb_slot_frees.value) - self.slot_free_seen
            for _ in range(released):
                self.free_slots.append(self.busy_slots.popleft())
            self.slot_free_seen += released
            if self.free_slots:
                return self.free_slots.popleft()
            await RisingEdge(dut.eng_slot_free)
            await RisingEdge(dut.clk)

    async def push_job(self, job):
        dut = self.dut
        put = self.put
        if job.cfg is not None:
            put("cfg_plan_bank", job.cfg[0])
            put("cfg_beam_en", job.cfg[1])
        job.slot = 0
        if job.beams:
            job.slot = await self.take_slot()
            self.busy_slots.append(job.slot)
            for beam in range(N_BEAM):
                if job.beams >> beam & 1:
                    for word in range(JB_WORDS):
                        data = 0
                        for i in range(16):
                            data |= (int(job.samples[beam][16 * word + i]) & 15) << (4 * i)
                        put("dec_jb_valid", 1)
                        put("dec_jb_slot", job.slot)
                        put("dec_jb_beam", beam)
                        put("dec_jb_word", word)
                        put("dec_jb_data", data)
                        await RisingEdge(dut.clk)
            put("dec_jb_valid", 0)
        put("dec_job_valid", 1)
        put("dec_job_slot", job.slot)
        put("dec_job_res", job.res)
        put("dec_job_rnd", job.rnd)
        put("dec_job_tag", job.tag)
        put("dec_job_epoch", job.epoch)
        put("dec_job_beams", job.beams)
        put("dec_job_blank", job.blank)
        put("dec_job_gap", job.gap)
        waited = 0
        while True:
            await ReadOnly()
            if int(dut.dec_job_ready.value):
                await RisingEdge(dut.clk)
                break
            start = self.now()
            await RisingEdge(dut.dec_job_ready)
            waited += self.now() - start
        self.max_job_wait = max(self.max_job_wait, waited)
        put("dec_job_valid", 0)

    async def run(self, jobs, max_cycles, plan_writes=None):
        """Drive the jobs, then read every logged trial beat.

        plan_writes maps a job index to (bank, image), written through the
        window while that job is being queued.
        """
        dut = self.dut
        plan_writes = dict(plan_writes or {})
        for index, job in enumerate(jobs):
            if index in plan_writes:
                self.ref.write_plan(*plan_writes[index])
            job.tag = self.tags % 32
            self.tags += 1
            self.expected.extend(self.ref.run(job))
        start = self.now()
        writer = None
        for index, job in enumerate(jobs):
            if index in plan_writes:
                writer = cocotb.start_soon(self.window_writer(*plan_writes[index]))
            await self.wait_until(job.not_before)
            await self.push_job(job)
            assert self.now() - start < max_cycles, f"time-out queuing job {index}"
        if writer is not None:
            await writer
        while int(dut.tb_log_n.value) - self.log_base < len(self.expected):
            assert self.now() - start < max_cycles, (
                f"time-out: {int(dut.tb_log_n.value) - self.log_base} of "
                f"{len(self.expected)} beats")
            await ClockCycles(dut.clk, 200)
        self.finish_cycle = self.now()
        await ClockCycles(dut.clk, 20)
        self.read_log()

    def read_log(self):
        dut = self.dut
        tr_w = (N_DM - 1).bit_length()
        shifts = []
        position = 0
        for name, width in (("mark", 1), ("beam", 2), ("trial", tr_w), ("value", STATE_W),
                            ("res", 3), ("rnd", 24), ("tag", 5), ("epoch", 4), ("warm", 1),
                            ("since_gap", tr_w + 1)):
            shifts.append((name, position, (1 << width) - 1))
            position += width
        count = int(dut.tb_log_n.value)
        for index in range(self.log_base + len(self.got), count):
            word = int(dut.tb_log[index].value)
            beat = {name: (word >> shift) & mask for name, shift, mask in shifts}
            beat["value"] = signed(beat["value"], STATE_W)
            self.got.append(beat)

    def check(self, label="", values=True):
        """Compare every beat; values only where the model marks the trial warm."""
        log = self.dut._log
        errors = 0
        warm = 0
        assert len(self.got) == len(self.expected), \
            f"{len(self.got)} beats, expected {len(self.expected)}"
        for index, (got, exp) in enumerate(zip(self.got, self.expected)):
            keys = ["mark", "res", "rnd", "tag", "epoch"]
            if not exp["mark"]:
                keys += ["beam", "trial", "warm", "since_gap"]
                if exp["warm"] and values:
                    keys.append("value")
                    warm += 1
            bad = [k for k in keys if got[k] != exp[k]]
            if bad:
                errors += 1
                if errors <= 10:
                    log.error("%s beat %d: %s got %s expected %s", label, index, bad,
                              {k: got[k] for k in bad}, {k: exp[k] for k in bad})
        log.info("%s: %d beats, %d warm trials compared, %d mismatches",
                 label, len(self.got), warm, errors)
        assert errors == 0, f"{errors} mismatching beats"
        self.log_base += len(self.got)
        self.got, self.expected = [], []
        return warm

    def counters(self):
        dut = self.dut
        return {name: int(getattr(dut, name).value) for name in (
            "tb_cycles", "tb_lane_sum", "tb_busy_cycles", "tb_job_stall", "tb_plan_errs",
            "tb_slot_frees", "tb_stall_cycles")}


# ============================================================================
# Tests
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def bit_exact_full_dm(dut):
    """Full-DM plan, four beams at x1 with some x2 jobs, warm trials bit-exact."""
    bench = Bench(dut, seed=11)
    await bench.start()
    await bench.write_plan(1, full_plan())
    jobs = round_jobs(bench.nrng, 140, epoch=1, res_mask=0x03)
    jobs[0].cfg = (1, ALL_BEAMS)
    jobs[5].gap = 0b0101
    await bench.run(jobs, max_cycles=600_000)
    warm = bench.check("full DM")
    assert warm > 0
    assert bench.counters()["tb_plan_errs"] == 0


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def bit_exact_bands(dut):
    """Two other bands and a short-DM plan over all five resolutions."""
    bench = Bench(dut, seed=12)
    await bench.start()
    await bench.write_plan(1, short_plan(max_delay=20, f_lo=1.2, f_hi=1.5))
    jobs = round_jobs(bench.nrng, 96, epoch=1)
    jobs[0].cfg = (1, ALL_BEAMS)
    for job in jobs[10:20]:
        job.gap = bench.rng.randrange(16)
    # second band in the other copy, taken at the next epoch
    more = round_jobs(bench.nrng, 64, epoch=2, first_round=96)
    more[0].cfg = (0, ALL_BEAMS)
    await bench.run(jobs + more, max_cycles=800_000,
                    plan_writes={3: (0, short_plan(max_delay=30, f_lo=0.4, f_hi=0.8))})
    assert bench.check("bands") > 0


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def plan_change_queued(dut):
    """A plan change behind queued jobs blanks every stream, no mixed sums."""
    bench = Bench(dut, seed=13)
    await bench.start()
    await bench.write_plan(1, short_plan(max_delay=10))
    await bench.write_plan(0, short_plan(max_delay=14, f_lo=1.0, f_hi=1.5))
    jobs = round_jobs(bench.nrng, 40, epoch=1)
    jobs[0].cfg = (1, ALL_BEAMS)
    after = round_jobs(bench.nrng, 40, epoch=2, first_round=40)
    after[0].cfg = (0, ALL_BEAMS)
    # a commit without a plan swap keeps the history
    later = round_jobs(bench.nrng, 20, epoch=3, first_round=80)
    later[0].cfg = (0, ALL_BEAMS)
    await bench.run(jobs + after + later, max_cycles=800_000)
    # the first jobs after the swap are blanked
    first_after = next(i for i, b in enumerate(bench.got) if b["epoch"] == 2 and not b["mark"])
    assert bench.got[first_after]["warm"] == 0
    assert bench.check("plan change") > 0


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def beams_disabled_and_empty_jobs(dut):
    """Beam enables change across epochs, jobs with missing beams and no beams."""
    bench = Bench(dut, seed=14)
    await bench.start()
    await bench.write_plan(1, short_plan(max_delay=8))
    rng = bench.nrng
    jobs = []
    epoch = 1
    enables = [ALL_BEAMS, 0b0101, 0b1110, 0b0000, ALL_BEAMS]
    rnd = 0
    for enable in enables:
        block = round_jobs(rng, 24, epoch=epoch, beams=enable, first_round=rnd)
        rnd += 24
        block[0].cfg = (1, enable)
        # one job listing a disabled beam, which the engine skips
        block[3].beams = ALL_BEAMS
        block[3].samples = make_samples(rng, ALL_BEAMS)
        block.insert(6, TbJob(res=0, rnd=rnd, epoch=epoch, beams=0))
        jobs.extend(block)
        epoch += 1
    await bench.run(jobs, max_cycles=800_000)
    bench.check("beam enables")
    assert int(dut.tb_sleep.value) == 0
    # every slot came back
    assert int(dut.tb_slot_frees.value) == sum(1 for job in jobs if job.beams)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def out_of_region_plan(dut):
    """A plan with rings outside the region raises errors and never hangs."""
    bench = Bench(dut, seed=15)
    await bench.start()
    await bench.write_plan(1, bad_region_plan())
    jobs = round_jobs(bench.nrng, 24, epoch=1)
    jobs[0].cfg = (1, ALL_BEAMS)
    good = round_jobs(bench.nrng, 24, epoch=2, first_round=24)
    good[0].cfg = (0, ALL_BEAMS)
    await bench.run(jobs, max_cycles=400_000)
    await ClockCycles(dut.clk, 40)
    errors = bench.counters()["tb_plan_errs"]
    expected = bench.ref.model.plan_errors
    dut._log.info("plan errors: %d counted, %d from the model", errors, expected)
    assert errors == expected and errors > 0
    # a suppressed ring write leaves words that later reads see unwritten,
    # so only the beat structure and the warm flags can match here
    bench.check("out of region", values=False)
    await bench.write_plan(0, short_plan())
    await bench.run(good, max_cycles=400_000)
    assert bench.check("after out of region") > 0


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def long_ring_code(dut):
    """Ring length codes past 2^10 and 3 x 2^9 count as outside the region."""
    bench = Bench(dut, seed=20)
    await bench.start()

    # long read codes: reads return zero, so warm values still match
    engine_plan, reference_plan = long_code_plans(write=False)
    await bench.write_plan(1, engine_plan)
    bench.ref.write_plan(1, reference_plan)
    jobs = round_jobs(bench.nrng, 24, epoch=1)
    jobs[0].cfg = (1, ALL_BEAMS)
    await bench.run(jobs, max_cycles=400_000)
    await ClockCycles(dut.clk, 40)
    errors = bench.counters()["tb_plan_errs"]
    expected = bench.ref.model.plan_errors
    dut._log.info("long read codes: %d errors counted, %d from the model", errors, expected)
    assert errors == expected and errors > 0
    assert bench.check("long read codes") > 0

    # a long write code: the write is suppressed and its ring stays unwritten
    engine_plan, reference_plan = long_code_plans(write=True)
    await bench.write_plan(0, engine_plan)
    bench.ref.write_plan(0, reference_plan)
    jobs = round_jobs(bench.nrng, 24, epoch=2, first_round=24)
    jobs[0].cfg = (0, ALL_BEAMS)
    await bench.run(jobs, max_cycles=400_000)
    await ClockCycles(dut.clk, 40)
    errors = bench.counters()["tb_plan_errs"]
    expected = bench.ref.model.plan_errors
    dut._log.info("long write code: %d errors counted, %d from the model", errors, expected)
    assert errors == expected
    bench.check("long write code", values=False)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def stall_and_backpressure(dut):
    """Random read stall, write backpressure and trial backpressure."""
    bench = Bench(dut, seed=16)
    await bench.start()
    await bench.write_plan(1, short_plan(max_delay=16))
    bench.put("tb_stall_rate", 40)
    bench.put("tb_wr_bp_rate", 60)
    bench.put("tb_tr_hold_rate", 100)
    jobs = round_jobs(bench.nrng, 48, epoch=1)
    jobs[0].cfg = (1, ALL_BEAMS)
    jobs.insert(7, TbJob(res=0, rnd=7, epoch=1, beams=0b0010,
                         samples=make_samples(bench.nrng, 0b0010)))
    await bench.run(jobs, max_cycles=1_500_000)
    assert bench.check("stall") > 0


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def reset_in_traffic(dut):
    """Reset while jobs run, then a job in the first cycles after reset."""
    bench = Bench(dut, seed=17)
    await bench.start()
    await bench.write_plan(1, short_plan(max_delay=8))
    jobs = round_jobs(bench.nrng, 12, epoch=1)
    jobs[0].cfg = (1, ALL_BEAMS)
    # queue a few jobs and stop part way through
    task = cocotb.start_soon(bench.run(jobs, max_cycles=100_000))
    await ClockCycles(dut.clk, 3000)
    task.cancel()
    bench.put("dec_job_valid", 0)
    bench.put("dec_jb_valid", 0)
    bench.put("win_wr_valid", 0)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    bench.ref = Reference(seed=18)
    bench.got, bench.expected = [], []
    bench.log_base = 0
    bench.free_slots = deque(range(JOB_SLOTS))
    bench.busy_slots = deque()
    bench.slot_free_seen = 0
    # a job-buffer write and a descriptor from the first cycle after reset
    dut.rst_n.value = 1
    first = TbJob(res=0, rnd=0, epoch=0, beams=0b0001, samples=make_samples(bench.nrng, 1))
    await bench.run([first, TbJob(res=1, rnd=1, epoch=0, beams=0)], max_cycles=2000)
    # the header is reset with the engine, the plan RAM keeps its words
    await bench.write_plan(1, short_plan(max_delay=8))
    jobs = round_jobs(bench.nrng, 30, epoch=1)
    jobs[0].cfg = (1, ALL_BEAMS)
    await bench.run(jobs, max_cycles=400_000)
    assert bench.check("after reset") > 0


async def full_rate(dut, seed, image, label):
    """Four beams and five resolutions at the full round rate."""
    bench = Bench(dut, seed=seed)
    await bench.start()
    await bench.write_plan(1, image)
    rounds = 48
    start = bench.now() + 10
    jobs = round_jobs(bench.nrng, rounds, epoch=1, pace=ROUND_CYCLES, start_cycle=start)
    jobs[0].cfg = (1, ALL_BEAMS)
    bench.put("tb_count_en", 1)
    await bench.run(jobs, max_cycles=rounds * ROUND_CYCLES * 2)
    bench.put("tb_count_en", 0)
    counters = bench.counters()
    cycles = bench.finish_cycle - start
    ops = counters["tb_lane_sum"]
    occupancy = ops / (4.0 * counters["tb_cycles"])
    busy = counters["tb_busy_cycles"] / counters["tb_cycles"]
    per_busy = ops / max(1, counters["tb_busy_cycles"])
    dut._log.info(
        "%s: %d rounds in %d cycles (budget %d), %d operations, lane occupancy %.1f%%, "
        "issuing in %.1f%% of cycles at %.2f per cycle, job-queue backpressure %d cycles, "
        "longest descriptor wait %d cycles",
        label, rounds, cycles, rounds * ROUND_CYCLES, ops, 100 * occupancy, 100 * busy, per_busy,
        counters["tb_job_stall"], bench.max_job_wait)
    bench.check(label)
    # The engine keeps up: the job queue never backs up, and the last round,
    # which completes every resolution, drains within two round times.
    assert counters["tb_job_stall"] == 0
    assert cycles <= (rounds + 2) * ROUND_CYCLES


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def throughput_full_rate(dut):
    """Four beams at the full round rate with the full-DM plan."""
    await full_rate(dut, 19, full_plan(), "full rate")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def throughput_short_plan(dut):
    """Four beams at the full round rate with the 31-sample plan."""
    await full_rate(dut, 23, short_plan(max_delay=31), "full rate, 31-sample plan")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_of_same_step_write(dut):
    """LAG-0 reads of rings written earlier in the same level and step return
    the new words, first with the state memory free, then with read stalls
    and write backpressure that keep the writes longer in flight."""
    bench = Bench(dut, seed=22)
    await bench.start()
    image, pairs = same_step_plan()
    dut._log.info("writer and reader entries: %s", pairs)
    await bench.write_plan(1, image)
    jobs = round_jobs(bench.nrng, 48, epoch=1, res_mask=0x01)
    jobs[0].cfg = (1, ALL_BEAMS)
    await bench.run(jobs, max_cycles=400_000)
    assert bench.check("same-step reads") > 0
    bench.put("tb_stall_rate", 40)
    bench.put("tb_wr_bp_rate", 120)
    jobs = round_jobs(bench.nrng, 16, epoch=1, res_mask=0x01, first_round=48)
    await bench.run(jobs, max_cycles=400_000)
    assert bench.check("same-step reads, stalled") > 0


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def one_beam_short_levels(dut):
    """One beam alone with levels of four operations and random read stalls,
    so that a level's last writes can issue after a stalled cycle with the
    next level's first operation right behind them."""
    bench = Bench(dut, seed=21)
    await bench.start()
    await bench.write_plan(1, short_plan(max_delay=1))
    bench.put("tb_stall_rate", 64)
    jobs = round_jobs(bench.nrng, 16, epoch=1, beams=0b0001, res_mask=0x01)
    jobs[0].cfg = (1, 0b0001)
    await bench.run(jobs, max_cycles=400_000)
    assert bench.check("one beam, short levels") > 0


# ============================================================================
# pytest entry
# ============================================================================
def test_engine():
    from ovf_build import REPO, TEST_SIZE as SIZE, run_cocotb
    run_cocotb(
        toplevel="ovf_engine_tb",
        filelists=["rtl/engine/engine.f", "rtl/state_mem/state_mem.f"],
        test_module="test_engine",
        build_name="engine",
        parameters=SIZE,
        extra_sources=[REPO / "dv/sva/ovf_dd_engine_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv",
                       REPO / "dv/tests/unit/engine/ovf_engine_tb.sv"],
        test_dir=HERE,
        seed=1,
    )
