# ----------------------------------------------------------------------------
# test_decim.py: decimator sums, jobs, credits and time table tests
# ----------------------------------------------------------------------------
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[2] / "model"))

from ovfmodel.consts import P, TEST_SIZE  # noqa: E402
from ovfmodel.frontend import Config, Decimator  # noqa: E402

N_BEAM = TEST_SIZE.n_beam
N_CHAN = TEST_SIZE.n_chan
N_RES = 5
JOB_SLOTS = P["JOB_SLOTS"]
JOB_TAGS = P["JOB_TAGS"]
CLOCK_PS = 1667
WORDS = N_CHAN // 16
IN_FIELDS = ("mark", "cfg", "beam", "chan", "gap", "blank", "epoch", "q")


# ============================================================================
# Stimulus and expected jobs
# ============================================================================
def res_config(epoch, res_en):
    config = Config(epoch=epoch)
    config.regs["RES_EN"] = res_en
    return config


def round_time(number):
    return (0x1234_5678_0000_0000 + 977 * number) & ((1 << 64) - 1)


def build(rounds):
    """rounds: list of (config, cfg_marker, spectra) with spectra as (beam, q, gap, blank).

    Returns the input beats, the round times in marker order and the model's jobs.
    """
    model = Decimator(TEST_SIZE)
    beats, times, jobs = [], [], []
    for number, (config, cfg_marker, spectra) in enumerate(rounds):
        epoch = config.epoch
        if cfg_marker:
            beats.append({"mark": 1, "cfg": 1, "epoch": epoch, "config": config})
            jobs += model.marker(config)
        samples, flags = {}, {}
        for beam, q, gap, blank in spectra:
            samples[beam] = np.asarray(q, dtype=np.int64)
            flags[beam] = (bool(gap), bool(blank))
            for chan in range(N_CHAN):
                beats.append({"mark": 0, "cfg": 0, "beam": beam, "chan": chan, "gap": int(gap),
                              "blank": int(blank), "epoch": epoch, "q": int(q[chan])})
        beats.append({"mark": 1, "cfg": 0, "epoch": epoch})
        times.append(round_time(number))
        jobs += model.push_round(None, samples, flags, config, round_time(number))
    return beats, times, jobs


def noise_q(rng, n=N_CHAN):
    return np.clip(np.round(rng.normal(0, 2.5, n)), -8, 7).astype(np.int64)


# ============================================================================
# Bench
# ============================================================================
class Engine:
    """Takes jobs, frees slots in order and retires tags in order, after random delays."""

    def __init__(self, rng):
        self.rng = rng
        self.ready_rate = 0.7
        self.hold_jobs = False
        self.hold_slots = False
        self.hold_tags = False
        self.slot_queue = deque()
        self.tag_queue = deque()
        self.held_slots = deque()


async def start(dut, release=True):
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start()
    dut.rst_n.value = 0
    dut.test_en.value = 0
    dut.nrq_valid.value = 0
    dut.rtq_valid.value = 0
    dut.dec_job_ready.value = 0
    dut.eng_slot_free.value = 0
    dut.clu_tag_retire.value = 0
    dut.clu_time_tag.value = 0
    dut.cfg_res_en.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    if release:
        dut.rst_n.value = 1


def present(dut, beat):
    if beat.get("config") is not None:
        dut.cfg_res_en.value = beat["config"].regs["RES_EN"]
    for name in IN_FIELDS:
        handle = getattr(dut, f"nrq_{name}")
        handle.value = beat.get(name, 0) & ((1 << len(handle)) - 1)
    dut.nrq_valid.value = 1


def words_to_samples(words):
    samples = np.zeros(N_CHAN, dtype=np.int64)
    for word, data in words.items():
        for lane in range(16):
            nibble = (data >> (4 * lane)) & 0xF
            samples[16 * word + lane] = nibble - 16 if nibble & 8 else nibble
    return samples


async def run(dut, beats, times, n_jobs, rng, engine, valid_rate=0.9, phases=None, max_cycles=None,
              presented=False):
    """Drive the sample bus and the round times, play the engine and clusterer, collect jobs.

    presented tells that the first beat is already on the bus.
    """
    index, rtq_index = 0, 0
    buffer = {}
    jobs, stalls, cycles = [], [], 0
    next_slot = None
    live_tags = deque()
    time_seen = {}
    shown_tag = None
    max_cycles = max_cycles or 6 * len(beats) + 4000
    while len(jobs) < n_jobs or engine.tag_queue or live_tags:
        await FallingEdge(dut.clk)
        if phases:
            phases(cycles, engine)

        # sample bus
        if not presented and index < len(beats) and rng.random() < valid_rate:
            present(dut, beats[index])
            presented = True
        elif not presented:
            dut.nrq_valid.value = 0

        # round time queue
        rtq_on = rtq_index < len(times) and not getattr(engine, "hold_rtq", False)
        dut.rtq_valid.value = int(rtq_on)
        dut.rtq_time.value = times[rtq_index] if rtq_index < len(times) else 0

        # engine and clusterer
        job_ready = not engine.hold_jobs and rng.random() < engine.ready_rate
        dut.dec_job_ready.value = int(job_ready)
        free = bool(engine.slot_queue) and not engine.hold_slots and engine.slot_queue[0] <= cycles
        dut.eng_slot_free.value = int(free)
        # dec_time follows clu_time_tag by one cycle, so the oldest tag is
        # presented a cycle ahead and retired only once its time is out.
        head_tag = engine.tag_queue[0][1] if engine.tag_queue else None
        retire = (head_tag is not None and head_tag == shown_tag and not engine.hold_tags
                  and engine.tag_queue[0][0] <= cycles)
        dut.clu_tag_retire.value = int(retire)
        if head_tag is not None:
            dut.clu_time_tag.value = head_tag
        shown_tag = head_tag

        await ReadOnly()
        if presented and int(dut.nrq_ready.value):
            index += 1
            presented = False
        elif presented:
            stalls.append(cycles)
        if rtq_on and int(dut.rtq_ready.value):
            rtq_index += 1
        if int(dut.dec_jb_valid.value):
            slot = int(dut.dec_jb_slot.value)
            assert slot not in engine.held_slots, f"job-buffer write to slot {slot} still held by the engine"
            buffer.setdefault(slot, {}).setdefault(int(dut.dec_jb_beam.value), {})[
                int(dut.dec_jb_word.value)] = int(dut.dec_jb_data.value)
        if retire:
            _, tag = engine.tag_queue.popleft()
            assert live_tags and live_tags[0] == tag, "tags must retire in allocation order"
            live_tags.popleft()
            time_seen.setdefault(tag, deque()).append(int(dut.dec_time.value))
        if free:
            engine.slot_queue.popleft()
            engine.held_slots.popleft()
        if job_ready and int(dut.dec_job_valid.value):
            job = {name: int(getattr(dut, f"dec_job_{name}").value)
                   for name in ("slot", "res", "rnd", "tag", "epoch", "beams", "blank", "gap", "cfg")}
            job["samples"] = {}
            job["time_index"] = len(time_seen.get(job["tag"], ()))
            if job["beams"]:
                slot = job["slot"]
                assert slot not in engine.held_slots, f"job in slot {slot} already held"
                if next_slot is not None:
                    assert slot == next_slot, f"slot {slot} out of order, expected {next_slot}"
                next_slot = (slot + 1) % JOB_SLOTS
                for beam in range(N_BEAM):
                    if job["beams"] >> beam & 1:
                        words = buffer.get(slot, {}).get(beam, {})
                        assert len(words) == WORDS, f"slot {slot} beam {beam}: {len(words)} words written"
                        job["samples"][beam] = words_to_samples(words)
                buffer.pop(slot, None)
                engine.held_slots.append(slot)
                engine.slot_queue.append(cycles + rng.randrange(1, 40))
            live_tags.append(job["tag"])
            engine.tag_queue.append((cycles + rng.randrange(1, 60), job["tag"]))
            jobs.append(job)
        cycles += 1
        assert cycles < max_cycles, f"time-out: {index} of {len(beats)} beats, {len(jobs)} of {n_jobs} jobs"
    assert index == len(beats), f"only {index} of {len(beats)} beats taken"
    return jobs, stalls, time_seen


def compare(jobs, expected, time_seen):
    assert len(jobs) == len(expected), f"{len(jobs)} jobs, model {len(expected)}"
    time_order = {}
    for number, (got, want) in enumerate(zip(jobs, expected)):
        label = f"job {number} (res {want.res}, rnd {want.rnd})"
        beams = sum(1 << beam for beam in want.beams)
        assert got["res"] == want.res, f"{label}: res {got['res']}"
        assert got["rnd"] == want.rnd, f"{label}: rnd {got['rnd']}"
        assert got["epoch"] == want.epoch, f"{label}: epoch {got['epoch']}"
        assert got["cfg"] == int(want.cfg), f"{label}: cfg {got['cfg']}"
        assert got["tag"] == want.tag, f"{label}: tag {got['tag']}, model {want.tag}"
        assert got["beams"] == beams, f"{label}: beams {got['beams']:b}, model {beams:b}"
        blank = sum(int(want.blank[beam]) << beam for beam in want.beams)
        gap = sum(int(want.gap[beam]) << beam for beam in want.beams)
        assert got["blank"] == blank, f"{label}: blank {got['blank']:b}, model {blank:b}"
        assert got["gap"] == gap, f"{label}: gap {got['gap']:b}, model {gap:b}"
        for beam in want.beams:
            assert np.array_equal(got["samples"][beam], want.samples[beam]), \
                f"{label} beam {beam}: {got['samples'][beam]} != {want.samples[beam]}"
        if not want.cfg:
            seen = time_seen[got["tag"]][time_order.get(got["tag"], 0)]
            assert seen == want.time, f"{label}: dec_time {seen:#x}, model {want.time:#x}"
        time_order[got["tag"]] = time_order.get(got["tag"], 0) + 1


def rounds_with(rng, count, config_of, beams_of=lambda number: range(N_BEAM), pulse=None,
                flags_of=lambda number, beam: (False, False)):
    rounds = []
    previous = None
    for number in range(count):
        config = config_of(number)
        spectra = []
        for beam in beams_of(number):
            q = noise_q(rng)
            if pulse is not None:
                q = pulse(number, beam, q)
            gap, blank = flags_of(number, beam)
            spectra.append((beam, q, gap, blank))
        rounds.append((config, previous is None or config.epoch != previous.epoch, spectra))
        previous = config
    return rounds


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def decim_every_resolution(dut):
    """Bit-exact sums and requantization at every resolution, a pulse across a boundary."""
    rng = np.random.default_rng(31)
    pace = random.Random(31)
    await start(dut)
    config = res_config(1, 0x1F)

    # A bright pulse in rounds 7 and 8 straddles the x2, x4, x8 and x16 boundaries.
    def pulse(number, beam, q):
        if number in (7, 8) and beam in (0, 3):
            q = q.copy()
            q[10:40] = 7 if beam == 0 else -8
        return q

    def flags(number, beam):
        return (number in (5, 21) and beam == 1, number == 19 and beam == 2)

    rounds = rounds_with(rng, 34, lambda number: config, pulse=pulse, flags_of=flags)
    beats, times, expected = build(rounds)
    engine = Engine(pace)
    jobs, _, time_seen = await run(dut, beats, times, len(expected), pace, engine)
    compare(jobs, expected, time_seen)

    # round 15 completes all five resolutions, queued in ascending order
    of_round = [job["res"] for job in jobs if job["rnd"] == 15 and not job["cfg"]]
    assert of_round == [0, 1, 2, 3, 4], f"round 15 jobs {of_round}"
    pulse_job = next(job for job in jobs if job["rnd"] == 15 and job["res"] == 4)
    assert pulse_job["samples"][0][20] >= 3, "the pulse must survive x16 decimation"


@cocotb.test()
async def decim_backpressure(dut):
    """A full job queue, exhausted slots, exhausted tags and a late round time hold the input."""
    rng = np.random.default_rng(32)
    pace = random.Random(32)
    await start(dut)
    config = res_config(1, 0x1F)
    rounds = rounds_with(rng, 72, lambda number: config)
    beats, times, expected = build(rounds)
    engine = Engine(pace)
    windows = {"job queue": (500, 2500), "slots": (3500, 6500), "tags": (7500, 14500),
               "round time": (15500, 16500)}

    def phases(cycle, engine):
        engine.hold_jobs = windows["job queue"][0] <= cycle < windows["job queue"][1]
        engine.hold_slots = windows["slots"][0] <= cycle < windows["slots"][1]
        engine.hold_tags = windows["tags"][0] <= cycle < windows["tags"][1]
        engine.hold_rtq = windows["round time"][0] <= cycle < windows["round time"][1]

    jobs, stalls, time_seen = await run(dut, beats, times, len(expected), pace, engine,
                                        valid_rate=1.0, phases=phases, max_cycles=60000)
    compare(jobs, expected, time_seen)

    # Each held resource runs out within its window and then holds the input
    # for the rest of it.
    for name, (first, last) in windows.items():
        held = sum(1 for cycle in stalls if last - 200 <= cycle < last)
        assert held == 200, f"{name}: input held {held} of the last 200 cycles of its window"


@cocotb.test()
async def decim_config_and_enable(dut):
    """Configuration markers give empty jobs, and a newly enabled resolution starts blanked."""
    rng = np.random.default_rng(33)
    pace = random.Random(33)
    await start(dut)
    configs = {1: res_config(1, 0x03), 2: res_config(2, 0x1F), 3: res_config(3, 0x1D),
               4: res_config(4, 0x1F), 5: res_config(5, 0x00), 6: res_config(6, 0x15)}

    def config_of(number):
        if number < 6:
            return configs[1]
        if number < 16:
            return configs[2]
        if number < 22:
            return configs[3]
        if number < 32:
            return configs[4]
        if number < 36:
            return configs[5]
        return configs[6]

    # Rounds 48 to 63 carry no beam at all, so every period restarts together.
    def beams_of(number):
        if 48 <= number < 64:
            return []
        return range(N_BEAM) if number % 16 < 8 else (0, 2)

    rounds = rounds_with(rng, 70, config_of, beams_of=beams_of,
                         flags_of=lambda number, beam: (False, number == 40 and beam == 2))
    beats, times, expected = build(rounds)
    engine = Engine(pace)
    jobs, _, time_seen = await run(dut, beats, times, len(expected), pace, engine)
    compare(jobs, expected, time_seen)
    assert sum(job["cfg"] for job in jobs) == 6, "one empty job per configuration marker"
    reenabled = next(job for job in jobs if job["res"] == 1 and job["rnd"] >= 22 and not job["cfg"])
    assert reenabled["blank"] == reenabled["beams"] != 0, "re-enabled x2 must start blanked"


@cocotb.test()
async def decim_reset_mid_traffic(dut):
    """Reset with jobs, slots and tags in flight, then clean traffic from round zero."""
    rng = np.random.default_rng(34)
    pace = random.Random(34)
    await start(dut)
    config = res_config(1, 0x1F)
    rounds = rounds_with(rng, 10, lambda number: config)
    beats, times, expected = build(rounds)
    engine = Engine(pace)
    engine.ready_rate = 0.3
    try:
        await run(dut, beats, times, len(expected), pace, engine, max_cycles=1500)
    except AssertionError as error:
        assert "time-out" in str(error), str(error)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.nrq_ready.value) == 0 and int(dut.rtq_ready.value) == 0, "ready in reset"
    assert int(dut.dec_job_valid.value) == 0, "job valid in reset"
    await FallingEdge(dut.clk)
    dut.nrq_valid.value = 0
    dut.eng_slot_free.value = 0
    dut.clu_tag_retire.value = 0
    dut.rst_n.value = 1
    rounds = rounds_with(rng, 18, lambda number: config)
    beats, times, expected = build(rounds)
    jobs, _, time_seen = await run(dut, beats, times, len(expected), pace, Engine(pace))
    compare(jobs, expected, time_seen)


@cocotb.test()
async def decim_first_cycle_after_reset(dut):
    """A beat and a round time offered in the first cycle after reset are
    refused in that cycle, held until taken, and enter exactly once."""
    rng = np.random.default_rng(35)
    pace = random.Random(35)
    await start(dut, release=False)
    config = res_config(1, 0x1F)
    rounds = rounds_with(rng, 18, lambda number: config)
    beats, times, expected = build(rounds)

    # release and offer together
    dut.rst_n.value = 1
    present(dut, beats[0])
    dut.rtq_valid.value = 1
    dut.rtq_time.value = times[0]
    await ReadOnly()
    assert int(dut.nrq_ready.value) == 0, "nrq_ready in the first cycle after reset"
    assert int(dut.rtq_ready.value) == 0, "rtq_ready in the first cycle after reset"

    jobs, _, time_seen = await run(dut, beats, times, len(expected), pace, Engine(pace),
                                   valid_rate=1.0, presented=True)
    compare(jobs, expected, time_seen)

    # no late job from a beat taken twice
    await FallingEdge(dut.clk)
    dut.nrq_valid.value = 0
    dut.rtq_valid.value = 0
    dut.eng_slot_free.value = 0
    dut.clu_tag_retire.value = 0
    dut.dec_job_ready.value = 1
    for _ in range(200):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.dec_job_valid.value) == 0, "job beyond the model's"


# ============================================================================
# pytest entry point
# ============================================================================
def test_decim():
    from ovf_build import REPO, TEST_SIZE as SIZE, run_cocotb
    run_cocotb(
        toplevel="ovf_decimator",
        filelists=["rtl/decim/decim.f"],
        test_module="test_decim",
        build_name="decim",
        parameters=SIZE,
        extra_sources=[REPO / "dv/sva/ovf_decimator_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        test_dir=HERE,
        seed=1,
    )
