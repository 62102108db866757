# ----------------------------------------------------------------------------
# test_ingest.py: ingest unit tests against the round model
# ----------------------------------------------------------------------------
import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[2] / "model"))

from ovfmodel.frontend import Config, Ingest  # noqa: E402
from ovfmodel.consts import P, TEST_SIZE  # noqa: E402

GAP_FILL_MAX = P["GAP_FILL_MAX"]
REORDER_WINDOW = P["REORDER_WINDOW"]
IDLE_ROUNDS = P["IDLE_ROUNDS"]
IDLE_FILL_MAX = P["IDLE_FILL_MAX"]

N_BEAM = TEST_SIZE.n_beam
N_CHAN = TEST_SIZE.n_chan
BEATS = N_CHAN // 8
SEQ_MOD = 1 << 48
CLOCK_NS = 10
# Quiet cycles before the bench stops sampling every edge of an idle stretch
CALM_CYCLES = 16
# Cycles of one round at full rate, rounded up
ROUND_CYCLES = -(-36621 * N_BEAM * N_CHAN // 4096)
EVENTS = ("spectra", "round", "gap_filled", "late", "resync", "lost", "bad_packet",
          "disabled", "stall")
MODEL_COUNT = {"spectra": "SPECTRA", "round": "ROUNDS", "gap_filled": "GAP_FILLED",
               "late": "LATE", "resync": "RESYNC", "lost": "LOST",
               "bad_packet": "BAD_PACKET", "disabled": "DISABLED"}


# ============================================================================
# Packets
# ============================================================================
def header(seq, beam, junk=0):
    return (seq % SEQ_MOD) | ((beam & 0xFF) << 48) | ((junk & 0xFF) << 56)


def packet_beats(seq, beam, data, junk=0, length=None, tail=0):
    """Header and data beats; length gives the number of data beats sent."""
    words = []
    for n in range(BEATS):
        word = 0
        for k in range(8):
            word |= int(data[8 * n + k]) << (8 * k)
        words.append(word)
    count = BEATS if length is None else length
    beats = [[header(seq, beam, junk), 0]]
    beats += [[words[n % BEATS], 0] for n in range(count)]
    beats += [[0xDEAD0000 + n, 0] for n in range(tail)]
    beats[-1][1] = 1
    return beats


# ============================================================================
# Expected stream
# ============================================================================
class Expect:
    """Round model plus the marker and beat layout of the sample bus."""

    def __init__(self, rng):
        self.rng = rng
        self.ingest = Ingest(TEST_SIZE)
        self.config = Config()
        self.beats = []
        self.times = []
        self.enabled_since = set()
        self.idle_closed = False

    def packet(self, seq, beam, good_length=True, data=None):
        if data is None:
            data = [self.rng.randrange(256) for _ in range(N_CHAN)]
        if self.idle_closed and good_length and beam < N_BEAM:
            # The round model has no idle close; its resynchronization of a
            # packet behind the open round is added here.
            self.idle_closed = False
            behind = (self.ingest.open_seq - seq) % SEQ_MOD
            if 1 <= behind <= REORDER_WINDOW:
                self._round(self.ingest._close(self.config))
                self.ingest.open_seq = None
                self.ingest.counts["RESYNC"] += 1
        for rnd in self.ingest.packet(beam, seq, data, self.config, good_length):
            self._round(rnd)
        return data

    def idle(self, cycles):
        """Closes of one stretch of idle input; returns how many were due."""
        if self.ingest.open_seq is None:
            return 0
        closes = min(IDLE_FILL_MAX, max(0, cycles // ROUND_CYCLES - IDLE_ROUNDS + 1))
        for _ in range(closes):
            self._round(self.ingest._close(self.config))
            self.ingest.open_seq = (self.ingest.open_seq + 1) % SEQ_MOD
            self.idle_closed = True
        return closes

    def _round(self, rnd):
        for spec in rnd.spectra:
            # The round model has no blanking on beam enable; it is added here.
            blank = spec.blank or spec.beam in self.enabled_since
            self.enabled_since.discard(spec.beam)
            for chan in range(N_CHAN):
                self.beats.append((0, 0, spec.beam, chan, int(spec.gap), int(blank),
                                   rnd.epoch, int(spec.x[chan])))
        self.beats.append((1, 0, 0, 0, 0, 0, rnd.epoch, 0))
        self.times.append(rnd.time)

    def commit(self, **regs):
        fresh = self.config.copy(epoch=(self.config.epoch + 1) % 16)
        for name, value in regs.items():
            fresh.regs[name] = value
        for beam in range(N_BEAM):
            if fresh.beam_enabled(beam) and not self.config.beam_enabled(beam):
                self.enabled_since.add(beam)
            if not fresh.beam_enabled(beam):
                self.enabled_since.discard(beam)
        self.config = fresh
        self.beats.append((1, 1, 0, 0, 0, 0, fresh.epoch, 0))
        return fresh


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.src = deque()
        self.src_idle = 0.0
        self.sink_ready = 1.0
        self.rt_depth = 8
        self.rt_pop = 1.0
        self.rt_queue = deque()
        self.out = []
        self.out_cycles = []
        self.times = []
        self.evt = Counter()
        self.held = 0
        self.in_packet = False
        self.idle_run = 0
        self.last_take = 0
        self.last_stretch = 0
        self.release_at = None
        self.quiet = False
        self.calm = 0
        self.wake = Event()
        self.edge_time = 0
        self.presented = False
        self.reset_active = False
        self.cycle = 0
        self.epoch = 0
        self.sigs = {name: getattr(dut, "ing_evt_" + name) for name in EVENTS}

    def set_config(self, config):
        dut = self.dut
        dut.cfg_epoch.value = config.epoch
        dut.cfg_beam_en.value = config.regs["BEAM_EN"]
        dut.cfg_spp.value = config.regs["SPP"]
        dut.cfg_time_epoch.value = config.time_epoch

    def send(self, beats):
        self.src.extend(beats)

    def calm_enough(self):
        return (self.quiet and self.calm >= CALM_CYCLES and not self.src and not self.presented
                and not self.rt_queue and self.sink_ready == 1.0)

    async def next_edge(self):
        """The next clock edge, or in a quiet stretch the next edge with output activity."""
        dut = self.dut
        if self.calm_enough():
            wake = self.wake.wait()
            fired = await First(RisingEdge(dut.ing_valid), RisingEdge(dut.ing_evt_gap_filled), wake)
            if fired is wake:
                await RisingEdge(dut.clk)
        else:
            await RisingEdge(dut.clk)
        now = get_sim_time("ns")
        cycles = round((now - self.edge_time) / CLOCK_NS)
        self.edge_time = now
        return cycles

    async def run(self):
        dut = self.dut
        self.edge_time = get_sim_time("ns")
        while True:
            cycles = await self.next_edge()
            self.cycle += cycles
            if self.reset_active:
                continue
            if not (self.presented or self.in_packet):
                self.idle_run += cycles - 1
            if self.rt_queue and self.rng.random() < self.rt_pop:
                self.rt_queue.popleft()
            dut.ing_rt_ready.value = int(len(self.rt_queue) < self.rt_depth)
            dut.ing_ready.value = int(self.rng.random() < self.sink_ready)
            gate_open = self.release_at is None or self.idle_run >= self.release_at
            if (not self.presented and self.src and gate_open
                    and self.rng.random() >= self.src_idle):
                self.presented = True
                if self.release_at is not None:
                    self.last_stretch = self.idle_run
                    self.release_at = None
            if self.presented:
                data, last = self.src[0]
                dut.s_axis_tdata.value = data
                dut.s_axis_tlast.value = last
                dut.s_axis_tvalid.value = 1
            else:
                dut.s_axis_tvalid.value = 0
            await ReadOnly()
            if self.presented or self.in_packet:
                self.idle_run = 0
            else:
                self.idle_run += 1
            if self.presented and int(dut.s_axis_tready.value):
                self.in_packet = not self.src.popleft()[1]
                self.presented = False
                self.last_take = self.cycle
            elif self.presented:
                self.held += 1
            if int(dut.ing_valid.value) and int(dut.ing_ready.value):
                self.out_cycles.append(self.cycle)
                self.out.append((int(dut.ing_mark.value), int(dut.ing_cfg.value),
                                 int(dut.ing_beam.value), int(dut.ing_chan.value),
                                 int(dut.ing_gap.value), int(dut.ing_blank.value),
                                 int(dut.ing_epoch.value), int(dut.ing_x.value)))
            if int(dut.ing_rt_valid.value):
                assert len(self.rt_queue) < self.rt_depth, "round time pushed into a full queue"
                self.rt_queue.append(int(dut.ing_rt_time.value))
                self.times.append(int(dut.ing_rt_time.value))
            self.calm += 1
            if int(dut.ing_valid.value):
                self.calm = 0
            for name, sig in self.sigs.items():
                if int(sig.value):
                    self.evt[name] += 1
                    self.calm = 0

    async def reset(self, cycles=5, first=None):
        """Reset with the configuration inputs at their reset values.

        first, when given, is a packet presented from the first cycle after
        reset. It must be refused in that cycle and taken in the second, when
        the unit's registered out-of-reset flag has risen.
        """
        dut = self.dut
        self.reset_active = True
        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        dut.ing_ready.value = 0
        dut.ing_rt_ready.value = 1
        dut.cfg_epoch.value = 0
        dut.cfg_beam_en.value = 0
        dut.cfg_spp.value = 1
        dut.cfg_time_epoch.value = 0
        self.src.clear()
        self.presented = False
        self.in_packet = False
        self.idle_run = 0
        self.release_at = None
        self.rt_queue.clear()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_axis_tready.value) == 0, "tready high in reset"
            assert int(dut.ing_valid.value) == 0, "ing_valid high in reset"
        await RisingEdge(dut.clk)
        self.out.clear()
        self.out_cycles.clear()
        self.times.clear()
        self.evt.clear()
        self.held = 0
        dut.rst_n.value = 1
        if first:
            self.src.extend(first)
            data, last = self.src[0]
            dut.s_axis_tdata.value = data
            dut.s_axis_tlast.value = last
            dut.s_axis_tvalid.value = 1
        await ReadOnly()
        if first:
            assert int(dut.s_axis_tready.value) == 0, "tready high in the first cycle after reset"
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_axis_tready.value) == 1, "tready low in the second cycle after reset"
            self.in_packet = not self.src.popleft()[1]
        self.reset_active = False
        await RisingEdge(dut.clk)

    async def drain(self, expect, limit=200000):
        """Wait for the source to empty and the expected output to appear."""
        start = self.cycle
        while self.src or len(self.out) < len(expect.beats) or len(self.times) < len(expect.times):
            await Timer(50, unit="ns")
            assert self.cycle - start < limit, (
                f"time-out: {len(self.out)} of {len(expect.beats)} beats, "
                f"{len(self.src)} input beats left")
        await Timer(500, unit="ns")

    async def idle(self, ns):
        """Wait with the input idle, sampling only the edges with output activity."""
        self.quiet = True
        await Timer(ns, unit="ns")
        self.quiet = False
        self.wake.set()
        for _ in range(2):
            await RisingEdge(self.dut.clk)
        self.wake.clear()
        await ReadOnly()

    def check(self, expect, counters=True):
        assert len(self.out) == len(expect.beats), (
            f"{len(self.out)} beats out, {len(expect.beats)} expected")
        for index, (got, want) in enumerate(zip(self.out, expect.beats)):
            assert got == want, f"beat {index}: got {got}, expected {want}"
        assert self.times == expect.times, f"round times {self.times} != {expect.times}"
        if counters:
            for name, model_name in MODEL_COUNT.items():
                assert self.evt[name] == expect.ingest.counts[model_name], (
                    f"event {name}: {self.evt[name]} pulses, "
                    f"model {expect.ingest.counts[model_name]}")


async def start(dut, seed=1):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    bench = Bench(dut, seed)
    dut.cfg_epoch.value = 0
    dut.cfg_beam_en.value = 0
    dut.cfg_spp.value = 1
    dut.cfg_time_epoch.value = 0
    dut.s_axis_tdata.value = 0
    dut.s_axis_tlast.value = 0
    dut.s_axis_tvalid.value = 0
    dut.ing_ready.value = 0
    dut.ing_rt_ready.value = 1
    await bench.reset()
    cocotb.start_soon(bench.run())
    expect = Expect(bench.rng)
    return bench, expect


async def commit(bench, expect, **regs):
    config = expect.commit(**regs)
    bench.set_config(config)
    await bench.drain(expect)


def send_round(bench, expect, seq, beams=range(N_BEAM), order=None):
    beams = list(beams)
    if order == "shuffle":
        bench.rng.shuffle(beams)
    for beam in beams:
        data = expect.packet(seq, beam)
        bench.send(packet_beats(seq, beam, data, junk=bench.rng.randrange(256)))


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_in_order_rounds(dut):
    """Complete rounds in order under source gaps and sink backpressure."""
    bench, expect = await start(dut, seed=11)
    await commit(bench, expect, BEAM_EN=0xF, SPP=3, TIME_EPOCH_LO=1000, TIME_EPOCH_HI=7)
    bench.src_idle = 0.3
    bench.sink_ready = 0.6
    bench.rt_pop = 0.3
    bench.rt_depth = 2
    for seq in range(100, 124):
        send_round(bench, expect, seq, order="shuffle" if seq % 3 == 0 else None)
    await bench.drain(expect)
    bench.check(expect)


@cocotb.test()
async def test_lost_packet_and_silent_beam(dut):
    """One lost packet, then a beam silent past the lost limit while the others run."""
    bench, expect = await start(dut, seed=12)
    await commit(bench, expect, BEAM_EN=0xF, SPP=2)
    bench.src_idle = 0.2
    bench.sink_ready = 0.8
    seq = 5000
    for step in range(90):
        beams = list(range(N_BEAM))
        if step == 3:
            beams.remove(2)
        if 10 <= step < 60:
            beams.remove(1)
        send_round(bench, expect, seq + step, beams)
    await bench.drain(expect)
    bench.check(expect)
    assert bench.evt["lost"] == 1
    assert expect.ingest.counts["LOST"] == 1
    assert int(dut.ing_lost.value) == 0, "beam 1 still marked lost after its return"
    spectra = [b for b in bench.out if not b[0] and b[3] == 0]
    assert sum(1 for b in spectra if not b[4]) == 90 * 4 - 1 - 50, "good packets dropped"


@cocotb.test()
async def test_lost_flag_output(dut):
    """STATUS source: ing_lost stays set while the beam is absent."""
    bench, expect = await start(dut, seed=13)
    await commit(bench, expect, BEAM_EN=0xF)
    for step in range(40):
        send_round(bench, expect, 10 + step, [0, 2, 3])
    await bench.drain(expect)
    bench.check(expect)
    assert int(dut.ing_lost.value) == 0b0010


@cocotb.test()
async def test_sequence_restart(dut):
    """Sequence restart at 0 in mid-run resynchronizes and blanks every stream."""
    bench, expect = await start(dut, seed=14)
    await commit(bench, expect, BEAM_EN=0xF, SPP=5, TIME_EPOCH_LO=0xFFFFFFF0,
                 TIME_EPOCH_HI=0xFFFFFFFF)
    bench.src_idle = 0.1
    bench.sink_ready = 0.7
    for seq in range(58982400, 58982410):
        send_round(bench, expect, seq)
    send_round(bench, expect, 58982410, [0, 1])
    for seq in range(0, 8):
        send_round(bench, expect, seq)
    await bench.drain(expect)
    bench.check(expect)
    assert bench.evt["resync"] == 1


@cocotb.test()
async def test_late_duplicate_wrong_length(dut):
    """Late, duplicate, short, long, header-only and bad-beam packets."""
    bench, expect = await start(dut, seed=15)
    await commit(bench, expect, BEAM_EN=0xF, SPP=1)
    bench.src_idle = 0.2
    bench.sink_ready = 0.5
    rng = bench.rng

    def bad(seq, beam, **shape):
        data = [rng.randrange(256) for _ in range(N_CHAN)]
        bench.send(packet_beats(seq, beam, data, **shape))
        expect.packet(seq, beam, good_length=False, data=data)

    send_round(bench, expect, 200)
    send_round(bench, expect, 201, [0, 1])
    send_round(bench, expect, 201, [1])                  # duplicate
    send_round(bench, expect, 200, [2])                  # late, one behind
    send_round(bench, expect, 197, [3])                  # late, four behind of 201
    bad(201, 2, length=3)                                # short
    bad(201, 3, length=BEATS, tail=2)                    # long
    bad(201, 2, length=0)                                # header only
    bench.send([[header(201, 5), 0], [1, 0], [2, 1]])    # beam out of range
    expect.ingest.counts["BAD_PACKET"] += 1
    bench.send([[header(201, 4), 1]])                    # out of range, one beat
    expect.ingest.counts["BAD_PACKET"] += 1
    send_round(bench, expect, 201, [2, 3])
    send_round(bench, expect, 202, [3, 0, 1, 2])
    send_round(bench, expect, 203)
    send_round(bench, expect, 204, [0])
    await bench.drain(expect)
    bench.check(expect)
    assert bench.evt["late"] == 3
    assert bench.evt["bad_packet"] == 5


@cocotb.test()
async def test_forward_jump(dut):
    """A jump within GAP_FILL_MAX fills rounds with their own times; a larger one resyncs."""
    bench, expect = await start(dut, seed=16)
    await commit(bench, expect, BEAM_EN=0xB, SPP=7, TIME_EPOCH_LO=123)
    bench.sink_ready = 0.9
    send_round(bench, expect, 1000)
    send_round(bench, expect, 1001, [0, 1])
    send_round(bench, expect, 1011, [2])                 # ahead by 10
    send_round(bench, expect, 1011, [0, 1, 3])
    send_round(bench, expect, 1012)
    top = 1012 + GAP_FILL_MAX
    send_round(bench, expect, top, [1, 0])               # ahead by exactly GAP_FILL_MAX
    send_round(bench, expect, top + GAP_FILL_MAX + 1, [3])   # one past: resync
    send_round(bench, expect, top + GAP_FILL_MAX + 2)
    await bench.drain(expect)
    bench.check(expect)
    assert bench.evt["resync"] == 1


@cocotb.test()
async def test_random_traffic(dut):
    """Random losses, reorders, duplicates and stalls on every interface."""
    bench, expect = await start(dut, seed=17)
    rng = bench.rng
    await commit(bench, expect, BEAM_EN=0xF, SPP=rng.randrange(1, 1 << 32),
                 TIME_EPOCH_LO=rng.randrange(1 << 32), TIME_EPOCH_HI=rng.randrange(1 << 32))
    bench.src_idle = 0.4
    bench.sink_ready = 0.6
    bench.rt_pop = 0.05
    bench.rt_depth = 4
    seq = rng.randrange(SEQ_MOD)
    for _ in range(60):
        beams = [b for b in range(N_BEAM) if rng.random() > 0.1]
        rng.shuffle(beams)
        for beam in beams:
            choice = rng.random()
            if choice < 0.05:
                bench.send(packet_beats(seq, beam, [0] * N_CHAN, length=rng.randrange(BEATS)))
                expect.packet(seq, beam, good_length=False)
                continue
            data = expect.packet(seq, beam)
            bench.send(packet_beats(seq, beam, data))
            if choice > 0.95:
                data = expect.packet(seq, beam)
                bench.send(packet_beats(seq, beam, data))
        seq = (seq + (rng.randrange(2, 5) if rng.random() < 0.1 else 1)) % SEQ_MOD
    await bench.drain(expect)
    bench.check(expect)


@cocotb.test()
async def test_reset_mid_packet(dut):
    """Reset in mid-packet, then a packet in the first cycle after reset."""
    bench, expect = await start(dut, seed=18)
    await commit(bench, expect, BEAM_EN=0xF)
    send_round(bench, expect, 40)
    bench.send(packet_beats(41, 0, [1] * N_CHAN))
    while len(bench.src) > 4:
        await RisingEdge(dut.clk)
    expect = Expect(bench.rng)
    data = expect.packet(77, 2)
    await bench.reset(3, first=packet_beats(77, 2, data))
    for beam in (0, 1, 3):
        data = expect.packet(77, beam)
        bench.send(packet_beats(77, beam, data))
    await bench.drain(expect)
    await commit(bench, expect, BEAM_EN=0xF, SPP=4)
    for seq in (78, 79):
        send_round(bench, expect, seq)
    await bench.drain(expect)
    bench.check(expect)


@cocotb.test()
async def test_commit_markers(dut):
    """Markers with no beam enabled, with no input traffic and during fill rounds."""
    bench, expect = await start(dut, seed=19)
    await commit(bench, expect, BEAM_EN=0x0, SPP=9)
    await commit(bench, expect, BEAM_EN=0x0, SPP=9, TIME_EPOCH_LO=5)
    for seq in range(300, 306):
        send_round(bench, expect, seq)
    await bench.drain(expect)
    await commit(bench, expect, BEAM_EN=0x5, SPP=9)
    for seq in range(306, 310):
        send_round(bench, expect, seq)
    send_round(bench, expect, 310, [0, 1])
    await bench.drain(expect)
    bench.check(expect)
    assert bench.evt["disabled"] == 6 * 4 + 4 * 2 + 1
    # A commit while a long fill run is emitted: closed rounds keep the old epoch.
    bench.sink_ready = 0.3
    fill_end = 310 + GAP_FILL_MAX
    send_round(bench, expect, fill_end, [0])
    while len(bench.out) < len(expect.beats) - (GAP_FILL_MAX // 2) * 2 * N_CHAN:
        await RisingEdge(dut.clk)
    await commit(bench, expect, BEAM_EN=0xF, SPP=2)
    send_round(bench, expect, fill_end, [1, 2, 3])
    await bench.drain(expect)
    bench.check(expect)


@cocotb.test()
async def test_stall_and_resume(dut):
    """A blocked sink holds tready low and counts stalls; nothing is lost."""
    bench, expect = await start(dut, seed=20)
    await commit(bench, expect, BEAM_EN=0xF)
    bench.sink_ready = 0.0
    for seq in range(8):
        send_round(bench, expect, seq)
    await Timer(20, unit="us")
    assert bench.evt["stall"] > 0, "no stall counted behind a blocked sink"
    assert bench.src, "input kept flowing behind a blocked sink"
    bench.sink_ready = 1.0
    await bench.drain(expect)
    bench.check(expect)


@cocotb.test()
async def test_ready_from_register(dut):
    """s_axis_tready never follows s_axis_tvalid within a cycle, under stalls."""
    bench, expect = await start(dut, seed=21)
    await commit(bench, expect, BEAM_EN=0xF, SPP=11)
    bench.src_idle = 0.3
    bench.sink_ready = 0.2
    probes = {"cycles": 0, "held": 0}

    async def probe():
        # Flip tvalid for a nanosecond in mid-cycle and put it back before
        # the next edge, so the handshake seen at the edge is unchanged.
        while True:
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            before = int(dut.s_axis_tready.value)
            valid = int(dut.s_axis_tvalid.value)
            dut.s_axis_tvalid.value = 1 - valid
            await Timer(1, unit="ns")
            after = int(dut.s_axis_tready.value)
            dut.s_axis_tvalid.value = valid
            assert before == after, "s_axis_tready changed with s_axis_tvalid in one cycle"
            probes["cycles"] += 1
            probes["held"] += int(valid and not before)

    task = cocotb.start_soon(probe())
    for seq in range(40, 52):
        send_round(bench, expect, seq, order="shuffle")
    await bench.drain(expect)
    task.cancel()
    bench.check(expect)
    assert probes["held"] > 0, "the port never held a valid beat"


@cocotb.test()
async def test_time_across_sequence_wrap(dut):
    """Round times after SEQ wraps to 0, in order and across a filled forward step."""
    bench, expect = await start(dut, seed=22)
    await commit(bench, expect, BEAM_EN=0xF, SPP=16, TIME_EPOCH_LO=0, TIME_EPOCH_HI=1)
    bench.src_idle = 0.1
    bench.sink_ready = 0.8
    for seq in range(SEQ_MOD - 41, SEQ_MOD + 20):
        send_round(bench, expect, seq % SEQ_MOD)
    send_round(bench, expect, SEQ_MOD - 6)              # large step back: resync
    send_round(bench, expect, SEQ_MOD - 5, [0, 1])
    send_round(bench, expect, 3, [2])                   # ahead by 8 across the wrap
    send_round(bench, expect, 3, [0, 1, 3])
    for seq in range(4, 10):
        send_round(bench, expect, seq)
    await bench.drain(expect)
    bench.check(expect)
    assert 6 * 16 + (1 << 32) in bench.times, "round of SEQ 6 after the wrap missing"


@cocotb.test()
async def test_stall_pacing_and_backpressure(dut):
    """Input held for pacing counts no stall, input held behind a blocked sink counts each cycle."""
    bench, expect = await start(dut, seed=23)

    # pacing alone, four beams and then one
    for beam_en in (0xF, 0x1):
        await commit(bench, expect, BEAM_EN=beam_en, SPP=3)
        held = bench.held
        for seq in range(40):
            send_round(bench, expect, 600 + 40 * beam_en + seq)
        await bench.drain(expect)
        bench.check(expect)
        assert bench.held - held > 40, "the port was never held for pacing"
        assert bench.evt["stall"] == 0, (
            f"{bench.evt['stall']} stall cycles counted for pacing at BEAM_EN {beam_en:#x}")

    # blocked sink
    await commit(bench, expect, BEAM_EN=0xF, SPP=3)
    bench.sink_ready = 0.0
    for seq in range(1000, 1016):
        send_round(bench, expect, seq)
    await Timer(5, unit="us")
    held, stall = bench.held, bench.evt["stall"]
    await Timer(20, unit="us")
    assert bench.src, "input kept flowing behind a blocked sink"
    assert bench.held - held >= 1900, "the port was not held behind the blocked sink"
    assert abs((bench.evt["stall"] - stall) - (bench.held - held)) <= 1, (
        f"{bench.evt['stall'] - stall} stall cycles for {bench.held - held} held cycles "
        "behind a blocked sink")
    bench.sink_ready = 1.0
    await bench.drain(expect)
    bench.check(expect)

    # a sink that takes half the beats
    bench.sink_ready = 0.5
    held, stall = bench.held, bench.evt["stall"]
    for seq in range(1016, 1040):
        send_round(bench, expect, seq)
    await bench.drain(expect)
    bench.check(expect)
    assert 0 < bench.evt["stall"] - stall <= bench.held - held


async def idle_for(bench, expect, cycles):
    """Hold the input idle until the stretch is about cycles long; return the closes due."""
    while bench.src or bench.presented:
        await Timer(50, unit="ns")
    await bench.idle(CLOCK_NS * max(0, cycles - bench.idle_run))
    stretch = bench.idle_run
    assert abs(stretch - cycles) < ROUND_CYCLES // 4, f"idle stretch of {stretch} cycles"
    return stretch, expect.idle(stretch)


def check_close_times(bench, expect, first_beat, stretch_start, closes):
    """Every idle close's round starts within its due cycle and a short pipeline delay."""
    spectra = N_CHAN * bin(expect.config.regs["BEAM_EN"] & 0xF).count("1")
    for k in range(1, closes + 1):
        beat = first_beat + (k - 1) * (spectra + 1)
        due = (IDLE_ROUNDS + k - 1) * ROUND_CYCLES
        late = bench.out_cycles[beat] - stretch_start
        assert due <= late <= due + 64, f"idle close {k} began {late} cycles into the stretch"


@cocotb.test()
async def test_idle_close(dut):
    """The open round closes after idle input, and a packet behind it then resynchronizes."""
    bench, expect = await start(dut, seed=24)
    await commit(bench, expect, BEAM_EN=0xF, SPP=5, TIME_EPOCH_LO=77)

    # idle after reset and after a bad packet: nothing closes
    bad = [bench.rng.randrange(256) for _ in range(N_CHAN)]
    bench.send(packet_beats(90, 1, bad, length=3))
    expect.packet(90, 1, good_length=False, data=bad)
    _, closes = await idle_for(bench, expect, (IDLE_ROUNDS + 2) * ROUND_CYCLES)
    assert closes == 0
    await bench.drain(expect)
    bench.check(expect)

    # a partial round, then idle for three closes
    for seq in range(100, 106):
        send_round(bench, expect, seq)
    send_round(bench, expect, 106, [2, 0])
    await bench.drain(expect)
    first_beat = len(expect.beats)
    stretch_start = bench.last_take
    _, closes = await idle_for(bench, expect, (IDLE_ROUNDS + 2) * ROUND_CYCLES + ROUND_CYCLES // 2)
    assert closes == 3
    await bench.drain(expect)
    bench.check(expect)
    check_close_times(bench, expect, first_beat, stretch_start, closes)

    # a short packet does not end the idle close's hold; the next good one resyncs
    bench.send(packet_beats(107, 3, bad, length=BEATS - 1))
    expect.packet(107, 3, good_length=False, data=bad)
    for seq in range(107, 112):
        send_round(bench, expect, seq)
    await bench.drain(expect)
    bench.check(expect)
    assert bench.evt["resync"] == 1

    # a pause inside a packet is not idle
    data = expect.packet(112, 0)
    beats = packet_beats(112, 0, data)
    bench.send(beats[:4])
    while bench.src or bench.presented:
        await Timer(50, unit="ns")
    await bench.idle(CLOCK_NS * (IDLE_ROUNDS + 2) * ROUND_CYCLES)
    bench.send(beats[4:])
    for beam in (1, 2, 3):
        data = expect.packet(112, beam)
        bench.send(packet_beats(112, beam, data))
    await bench.drain(expect)
    bench.check(expect)

    # one close after a complete round, then a packet ahead of the new open round
    _, closes = await idle_for(bench, expect, IDLE_ROUNDS * ROUND_CYCLES + ROUND_CYCLES // 2)
    assert closes == 1
    send_round(bench, expect, 115, [1, 3])
    send_round(bench, expect, 116)
    await bench.drain(expect)
    bench.check(expect)
    assert bench.evt["resync"] == 1


@cocotb.test()
async def test_idle_close_boundary(dut):
    """Stretches one cycle short of a close's due count and exactly at it."""
    bench, expect = await start(dut, seed=26)
    await commit(bench, expect, BEAM_EN=0xF, SPP=2)
    seq = 300
    for closes in (1, 2):
        due = (IDLE_ROUNDS + closes - 1) * ROUND_CYCLES
        for stretch in (due - 1, due):
            send_round(bench, expect, seq)
            await bench.drain(expect)
            await bench.idle(CLOCK_NS * (stretch - bench.idle_run - 100))
            bench.release_at = stretch
            assert expect.idle(stretch) == closes - (stretch < due)
            send_round(bench, expect, seq + 1)
            await bench.drain(expect)
            assert bench.last_stretch == stretch
            bench.check(expect)
            seq += 2
    assert bench.evt["resync"] == 3


@cocotb.test()
async def test_idle_close_waits_for_room(dut):
    """Idle closes behind a blocked sink wait for queue room, and a packet waits behind them."""
    bench, expect = await start(dut, seed=27)
    await commit(bench, expect, BEAM_EN=0xF, SPP=6)
    for seq in range(500, 503):
        send_round(bench, expect, seq)
    await bench.drain(expect)
    bench.sink_ready = 0.0
    _, closes = await idle_for(bench, expect, (IDLE_ROUNDS + 6) * ROUND_CYCLES + ROUND_CYCLES // 2)
    assert closes == 7
    send_round(bench, expect, 510)
    await Timer(2, unit="us")
    held, stall = bench.held, bench.evt["stall"]
    await Timer(10, unit="us")
    assert bench.held - held >= 900, "the port was not held behind the owed closes"
    assert abs((bench.evt["stall"] - stall) - (bench.held - held)) <= 1, (
        f"{bench.evt['stall'] - stall} stall cycles for {bench.held - held} held cycles "
        "behind owed closes and a blocked sink")
    bench.sink_ready = 1.0
    await bench.drain(expect)
    bench.check(expect)
    assert bench.evt["resync"] == 0

@cocotb.test()
async def test_idle_close_limit(dut):
    """A long idle stretch closes IDLE_FILL_MAX rounds, marking silent beams lost."""
    bench, expect = await start(dut, seed=25)
    await commit(bench, expect, BEAM_EN=0xD, SPP=3, TIME_EPOCH_HI=9)
    for seq in range(SEQ_MOD - 3, SEQ_MOD + 2):
        send_round(bench, expect, seq % SEQ_MOD)
    send_round(bench, expect, 2, [1])
    await bench.drain(expect)
    first_beat = len(expect.beats)
    stretch_start = bench.last_take
    stretch, closes = await idle_for(bench, expect,
                                     (IDLE_ROUNDS + IDLE_FILL_MAX + 2) * ROUND_CYCLES)
    assert closes == IDLE_FILL_MAX
    await bench.drain(expect)
    await bench.idle(CLOCK_NS * 3 * ROUND_CYCLES)
    bench.check(expect)
    check_close_times(bench, expect, first_beat, stretch_start, closes)
    assert int(dut.ing_lost.value) == 0b1101
    assert bench.evt["lost"] == 3
    for seq in range(IDLE_FILL_MAX + 3, IDLE_FILL_MAX + 6):
        send_round(bench, expect, seq)
    await bench.drain(expect)
    bench.check(expect)
    assert int(dut.ing_lost.value) == 0


# ============================================================================
# pytest entry
# ============================================================================
def test_ingest():
    from ovf_build import TEST_SIZE as SIZE, run_cocotb
    run_cocotb(
        toplevel="ovf_ingest",
        filelists=["rtl/ingest/ingest.f"],
        test_module="test_ingest",
        build_name="ingest",
        parameters=SIZE,
        extra_sources=[HERE.parents[2] / "sva" / "ovf_ingest_chk.sv",
                       HERE.parents[2] / "sva" / "ovf_chk_arm.sv"],
        test_dir=HERE,
    )
