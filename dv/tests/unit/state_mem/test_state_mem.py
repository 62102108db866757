# ----------------------------------------------------------------------------
# test_state_mem.py: state-memory ordering, delay and hash tests
# ----------------------------------------------------------------------------
import json
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from ovf_build import TEST_SIZE  # noqa: E402

# ============================================================================
# Sizes
# ============================================================================
# parameters of the state memory's layout (PNR_PARAMS_ovf_state_mem)
LAYOUT_SIZE = {"N_BEAM": 2, "N_CHAN": 64, "N_DM": 64, "STREAM_WORDS": 1536,
               "SM_LANES": 2, "SM_BANKS": 4, "SM_WBUF_DEPTH": 4}

# The pytest entry passes the build's parameters in OVF_STATE_MEM_SIZE, so
# that the bench and the simulator agree. Without it the test size applies.
SIZE = json.loads(os.environ.get("OVF_STATE_MEM_SIZE", "null")) or TEST_SIZE
N_BEAM = SIZE["N_BEAM"]
N_CHAN = SIZE["N_CHAN"]
STREAM_WORDS = SIZE["STREAM_WORDS"]
N_RES = 5
LANES = SIZE.get("SM_LANES", 4)
BANKS = SIZE.get("SM_BANKS", 16)
WBUF_DEPTH = SIZE.get("SM_WBUF_DEPTH", 8)
READ_DELAY = 10
BEAM_W = max(1, (N_BEAM - 1).bit_length())
BANK_W = (BANKS - 1).bit_length()
STATE_W = 4 + (N_CHAN - 1).bit_length()
BEAMS = list(range(N_BEAM))
WORDS = N_RES * STREAM_WORDS
ADDR_W = (WORDS - 1).bit_length()
ROWS = WORDS // BANKS
CHIP_ADDR_W = (N_RES * 331776 - 1).bit_length()


# ============================================================================
# Reference
# ============================================================================
def fold(value, bank_w=BANK_W):
    """XOR of every bank_w-bit group of value."""
    result = 0
    while value:
        result ^= value & ((1 << bank_w) - 1)
        value >>= bank_w
    return result


def bank_of(addr):
    return (addr & (BANKS - 1)) ^ fold(addr >> BANK_W)


def addr_of(bank, row):
    """Word address that the XOR matrix maps to bank and row."""
    return (row << BANK_W) | (bank ^ fold(row))


class RefMemory:
    """Word store of the interface: reads see the memory before the cycle's
    writes, writes of one cycle apply in lane order, sleep forgets a beam."""

    def __init__(self):
        self.words = {}

    def read(self, beam, addr):
        return self.words.get((beam, addr))

    def write(self, beam, addr, data):
        self.words[(beam, addr)] = data

    def sleep(self, beam):
        for key in [k for k in self.words if k[0] == beam]:
            del self.words[key]

    def reset(self):
        self.words.clear()


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


# ============================================================================
# Bench
# ============================================================================
class Bench:
    """Drives requests at the falling edge and checks returns against the
    reference. A generator gives, per cycle, the requests to present; a
    request not accepted is presented again, as an engine would."""

    def __init__(self, dut):
        self.dut = dut
        self.ref = RefMemory()
        self.expect = {}
        self.cycle = 0
        self.sleep = 0
        self.rd_pending = [None] * LANES
        self.wr_pending = [None] * LANES
        self.stats = {"cycles": 0, "stall": 0, "not_ready": 0, "reads": 0,
                      "writes": 0, "checked": 0, "undefined": 0, "longest_stall": 0}
        self.stall_run = 0
        self.watch_buffers = False
        self.deepest_buffer = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        dut.eng_sm_sleep.value = self.sleep
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            assert int(dut.sm_rd_stall.value) == 1, "stall low in reset"
            assert int(dut.sm_wr_ready.value) == 0, "write ready in reset"
            assert int(dut.sm_rd_data_valid.value) == 0, "read data in reset"
        dut.rst_n.value = 1
        self.ref.reset()
        self.expect.clear()
        self.rd_pending = [None] * LANES
        self.wr_pending = [None] * LANES

    def idle_inputs(self):
        dut = self.dut
        dut.eng_sm_rd_valid.value = 0
        dut.eng_sm_rd_beam.value = 0
        dut.eng_sm_rd_addr.value = 0
        dut.eng_sm_wr_valid.value = 0
        dut.eng_sm_wr_beam.value = 0
        dut.eng_sm_wr_addr.value = 0
        dut.eng_sm_wr_data.value = 0

    def check_returns(self):
        dut = self.dut
        valid = int(dut.sm_rd_data_valid.value)
        data = unpack(int(dut.sm_rd_data.value), STATE_W, LANES)
        due = self.expect.pop(self.cycle, [None] * LANES)
        for lane in range(LANES):
            if due[lane] is None:
                assert not (valid >> lane) & 1, \
                    f"cycle {self.cycle} lane {lane}: read data without a read"
                continue
            assert (valid >> lane) & 1, \
                f"cycle {self.cycle} lane {lane}: read data missing at its delay"
            beam, addr, value = due[lane]
            if value is None:
                self.stats["undefined"] += 1
                continue
            assert data[lane] == value, (
                f"cycle {self.cycle} lane {lane}: beam {beam} word {addr} read "
                f"{data[lane]:#x}, expected {value:#x}")
            self.stats["checked"] += 1

    async def run(self, generator, cycles):
        """generator(bench) returns (reads, writes, sleep) for the cycle, each
        list indexed by lane holding None or a tuple, consulted only for lanes
        without a pending request."""
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.check_returns()
            if self.watch_buffers:
                for bank in range(BANKS):
                    occupancy = int(dut.g_bank[bank].u_bank.wb_count.value)
                    self.deepest_buffer = max(self.deepest_buffer, occupancy)
            stall = int(dut.sm_rd_stall.value)
            ready = int(dut.sm_wr_ready.value)
            reads, writes, sleep = generator(self)
            for lane in range(LANES):
                if self.rd_pending[lane] is None:
                    self.rd_pending[lane] = reads[lane]
                if self.wr_pending[lane] is None:
                    self.wr_pending[lane] = writes[lane]
            if sleep != self.sleep:
                for beam in range(N_BEAM):
                    if (sleep >> beam) & 1:
                        self.rd_pending = [r if r is None or r[0] != beam else None
                                           for r in self.rd_pending]
                        self.wr_pending = [w if w is None or w[0] != beam else None
                                           for w in self.wr_pending]
            self.sleep = sleep

            rd_valid = sum(1 << lane for lane in range(LANES) if self.rd_pending[lane])
            wr_valid = sum(1 << lane for lane in range(LANES) if self.wr_pending[lane])
            dut.eng_sm_rd_valid.value = rd_valid
            dut.eng_sm_rd_beam.value = pack([r[0] if r else 0 for r in self.rd_pending], BEAM_W)
            dut.eng_sm_rd_addr.value = pack([r[1] if r else 0 for r in self.rd_pending], ADDR_W)
            dut.eng_sm_wr_valid.value = wr_valid
            dut.eng_sm_wr_beam.value = pack([w[0] if w else 0 for w in self.wr_pending], BEAM_W)
            dut.eng_sm_wr_addr.value = pack([w[1] if w else 0 for w in self.wr_pending], ADDR_W)
            dut.eng_sm_wr_data.value = pack([w[2] if w else 0 for w in self.wr_pending], STATE_W)
            dut.eng_sm_sleep.value = sleep

            # acceptance at the coming rising edge
            due = [None] * LANES
            if not stall:
                for lane in range(LANES):
                    request = self.rd_pending[lane]
                    if request:
                        due[lane] = (request[0], request[1], self.ref.read(request[0], request[1]))
                        self.rd_pending[lane] = None
                        self.stats["reads"] += 1
            if any(d is not None for d in due):
                self.expect[self.cycle + READ_DELAY] = due
            for lane in range(LANES):
                request = self.wr_pending[lane]
                if request and (ready >> lane) & 1:
                    self.ref.write(*request)
                    self.wr_pending[lane] = None
                    self.stats["writes"] += 1
            for beam in range(N_BEAM):
                if (sleep >> beam) & 1:
                    self.ref.sleep(beam)

            self.stats["cycles"] += 1
            self.stats["stall"] += stall
            self.stats["not_ready"] += int(ready != (1 << LANES) - 1)
            self.stall_run = self.stall_run + 1 if stall else 0
            self.stats["longest_stall"] = max(self.stats["longest_stall"], self.stall_run)
            self.cycle += 1

    async def drain(self):
        quiet = ([None] * LANES, [None] * LANES)
        while any(self.rd_pending) or any(self.wr_pending) or self.expect:
            await self.run(lambda bench: (quiet[0], quiet[1], bench.sleep), 1)
        await self.run(lambda bench: (quiet[0], quiet[1], bench.sleep), READ_DELAY + 2)

    def report(self, name):
        stats = self.stats
        self.dut._log.info(
            "%s: %d cycles, %d reads (%d checked, %d undefined), %d writes, "
            "stall %.1f%%, write not ready %.1f%%, longest stall %d",
            name, stats["cycles"], stats["reads"], stats["checked"], stats["undefined"],
            stats["writes"], 100.0 * stats["stall"] / max(1, stats["cycles"]),
            100.0 * stats["not_ready"] / max(1, stats["cycles"]), stats["longest_stall"])
        assert stats["checked"] > 0, "no read was checked"


def random_data(rng):
    return rng.randrange(1 << STATE_W)


# ============================================================================
# Traffic
# ============================================================================
def random_traffic(rng, rd_rate, wr_rate, addrs, beams):
    def generator(bench):
        reads = [None] * LANES
        writes = [None] * LANES
        for lane in range(LANES):
            if rng.random() < rd_rate:
                reads[lane] = (rng.choice(beams), rng.choice(addrs))
            if rng.random() < wr_rate:
                writes[lane] = (rng.choice(beams), rng.choice(addrs), random_data(rng))
        return reads, writes, bench.sleep
    return generator


@cocotb.test()
async def random_mixed(dut):
    """Random reads and writes over a small working set and the full range."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    hot = [rng.randrange(WORDS) for _ in range(96)]
    await bench.run(random_traffic(rng, 0.6, 0.6, hot, BEAMS), 6000)
    await bench.run(random_traffic(rng, 0.8, 0.8, list(range(WORDS)), [0, N_BEAM - 1]), 3000)
    await bench.run(random_traffic(rng, 0.3, 0.9, hot[:8], [min(2, N_BEAM - 1)]), 3000)
    await bench.drain()
    bench.report("random_mixed")


@cocotb.test()
async def one_bank(dut):
    """Every lane reads and writes words of one bank, so the bank's read queue
    and write buffer run full and the stall holds for long periods."""
    rng = random.Random(12)
    bench = Bench(dut)
    await bench.start()
    for bank in (0, 5 % BANKS, BANKS - 1):
        addrs = [addr_of(bank, rng.randrange(ROWS)) for _ in range(24)]
        assert all(bank_of(a) == bank for a in addrs)
        await bench.run(random_traffic(rng, 1.0, 1.0, addrs, [1]), 1500)
        await bench.run(random_traffic(rng, 1.0, 0.0, addrs, [1]), 300)
        await bench.run(random_traffic(rng, 0.0, 1.0, addrs, [1]), 300)
    await bench.drain()
    bench.report("one_bank")
    assert bench.stats["longest_stall"] >= 4, "one-bank traffic never stalled for long"


@cocotb.test()
async def ring_strides(dut):
    """Lanes walk rings with strides of 2^k and 3 x 2^k words, writing the
    slot of the step and reading the slot one lag back, as the engine does."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    for stride in (1, 2, 4, 16, 64, 256, 3, 12, 48, 96, 384):
        count = max(1, min(256, WORDS // stride - 1))
        base = rng.randrange(WORDS - stride * count)
        state = {"step": 0}

        def generator(b, stride=stride, base=base, count=count, state=state):
            reads = [None] * LANES
            writes = [None] * LANES
            for lane in range(LANES):
                index = (state["step"] * LANES + lane) % count
                writes[lane] = (lane & 1, base + stride * index, random_data(rng))
                back = (index - 5) % count
                reads[lane] = (lane & 1, base + stride * back)
            state["step"] += 1
            return reads, writes, b.sleep

        before = dict(bench.stats)
        await bench.run(generator, 400)
        stalls = bench.stats["stall"] - before["stall"]
        dut._log.info("stride %d: stall %.1f%%", stride, 100.0 * stalls / 400)
    await bench.drain()
    bench.report("ring_strides")


@cocotb.test()
async def read_after_write(dut):
    """Reads of a word in the cycle of its write, and 1 to 12 cycles after,
    with several lanes writing the same word in one cycle."""
    rng = random.Random(14)
    bench = Bench(dut)
    await bench.start()
    beam = min(2, N_BEAM - 1)
    words = [addr_of(3, rng.randrange(ROWS)) for _ in range(4)] + [rng.randrange(WORDS)]
    for gap in range(0, 13):
        for word in words:
            script = {0: "write", gap: "read"}
            if gap == 0:
                script = {0: "both"}
            state = {"step": 0}

            def generator(b, word=word, script=script, state=state):
                step = state["step"]
                state["step"] += 1
                action = script.get(step)
                reads = [None] * LANES
                writes = [None] * LANES
                if action in ("write", "both"):
                    writes = [(beam, word, random_data(rng)) for _ in range(LANES)]
                if action in ("read", "both"):
                    reads = [(beam, word)] * LANES
                # a read one cycle after as well
                if step == gap + 1:
                    reads[0] = (beam, word)
                return reads, writes, b.sleep

            await bench.run(generator, gap + 3)
    await bench.drain()
    bench.report("read_after_write")


@cocotb.test()
async def full_write_buffers(dut):
    """Write bursts fill every write buffer while reads keep some banks busy,
    then reads check every word."""
    rng = random.Random(15)
    bench = Bench(dut)
    bench.watch_buffers = True
    await bench.start()
    words = [addr_of(bank, row) for bank in range(BANKS) for row in rng.sample(range(ROWS), 12)]
    queue = list(words)
    rng.shuffle(queue)

    def burst(b):
        writes = [None] * LANES
        for lane in range(LANES):
            if queue:
                writes[lane] = (0, queue.pop(), random_data(rng))
        reads = [(0, addr_of(7 % BANKS, rng.randrange(ROWS))) for _ in range(LANES)]
        return reads, writes, b.sleep

    await bench.run(burst, 200)
    await bench.run(random_traffic(rng, 0.0, 1.0, [addr_of(2, r) for r in range(10)], [0]), 200)
    await bench.run(random_traffic(rng, 1.0, 0.0, words, [0]), 600)
    await bench.drain()
    bench.report("full_write_buffers")
    dut._log.info("deepest write buffer %d of %d", bench.deepest_buffer, WBUF_DEPTH)
    assert bench.stats["not_ready"] > 20, "write buffers never filled"
    assert bench.deepest_buffer == WBUF_DEPTH, "no write buffer reached its depth"


@cocotb.test()
async def sleep_wake(dut):
    """Beam 1 sleeps and wakes while the other beams carry traffic. Words
    written before the sleep are undefined after it, later writes are read
    back."""
    rng = random.Random(16)
    bench = Bench(dut)
    await bench.start()
    addrs = [rng.randrange(WORDS) for _ in range(64)]
    awake = [beam for beam in BEAMS if beam != 1]
    await bench.run(random_traffic(rng, 0.5, 0.8, addrs, BEAMS), 1000)

    def others(b):
        reads, writes, _ = random_traffic(rng, 0.5, 0.5, addrs, awake)(b)
        return reads, writes, 0b0010

    await bench.run(others, 300)

    def wake(b):
        reads, writes, _ = random_traffic(rng, 0.5, 0.5, addrs, awake)(b)
        return reads, writes, 0

    await bench.run(wake, 1)
    undefined_before = bench.stats["undefined"]
    await bench.run(random_traffic(rng, 0.6, 0.3, addrs, [1]), 300)
    assert bench.stats["undefined"] > undefined_before, "no read of a lost word"
    await bench.run(random_traffic(rng, 0.5, 0.8, addrs, BEAMS), 1500)
    await bench.drain()
    bench.report("sleep_wake")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then requests from the first cycle after it."""
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.start()
    addrs = [rng.randrange(WORDS) for _ in range(40)]
    for length in (500, 37, 3):
        await bench.run(random_traffic(rng, 0.9, 0.9, addrs, [0, 1]), length)
        await bench.reset(cycles=2)
        bench.cycle += 2
    await bench.run(random_traffic(rng, 0.9, 0.9, addrs, [0, 1]), 1500)
    await bench.drain()
    bench.report("reset_in_traffic")


# ============================================================================
# Hash
# ============================================================================
async def probe_hash(dut, addr):
    dut.addr.value = addr
    await Timer(1, unit="ns")
    return int(dut.bank.value), int(dut.row.value)


@cocotb.test()
async def hash_exhaustive(dut):
    """Test size: every address maps to a distinct bank and row, matching the
    reference matrix."""
    addr_w = len(dut.addr)
    assert addr_w == ADDR_W
    seen = set()
    for addr in range(1 << addr_w):
        bank, row = await probe_hash(dut, addr)
        assert (bank, row) == (bank_of(addr), addr >> BANK_W), f"address {addr:#x}"
        seen.add((bank, row))
    assert len(seen) == 1 << addr_w, "the XOR matrix is not invertible"


@cocotb.test()
async def hash_rank(dut):
    """Chip size: the map is linear over GF(2) and its matrix has full rank."""
    addr_w = len(dut.addr)
    assert addr_w == CHIP_ADDR_W
    columns = []
    for bit in range(addr_w):
        bank, row = await probe_hash(dut, 1 << bit)
        columns.append(bank | (row << BANK_W))
    rng = random.Random(18)
    for _ in range(4000):
        addr = rng.randrange(1 << addr_w)
        bank, row = await probe_hash(dut, addr)
        image = 0
        for bit in range(addr_w):
            if (addr >> bit) & 1:
                image ^= columns[bit]
        assert bank | (row << BANK_W) == image, f"not linear at {addr:#x}"
    # Gaussian elimination on the columns
    basis = {}
    for column in columns:
        while column:
            top = column.bit_length() - 1
            if top not in basis:
                basis[top] = column
                break
            column ^= basis[top]
        else:
            raise AssertionError("the XOR matrix is singular")
    assert len(basis) == addr_w


# ============================================================================
# pytest entry points
# ============================================================================
MEMORY_TESTS = ["random_mixed", "one_bank", "ring_strides", "read_after_write",
                "full_write_buffers", "sleep_wake", "reset_in_traffic"]


def run_memory(build_name, size):
    from ovf_build import REPO, run_cocotb
    run_cocotb(
        toplevel="ovf_state_mem",
        filelists=["rtl/state_mem/state_mem.f"],
        test_module="test_state_mem",
        build_name=build_name,
        parameters=size,
        extra_sources=[REPO / "dv/sva/ovf_state_mem_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        testcase=MEMORY_TESTS,
        test_dir=HERE,
        extra_env={"OVF_STATE_MEM_SIZE": json.dumps(size)},
    )


def run_hash(build_name, size):
    from ovf_build import run_cocotb
    hash_size = {name: value for name, value in size.items()
                 if name not in ("SM_LANES", "SM_WBUF_DEPTH")}
    run_cocotb(
        toplevel="ovf_xor_hash",
        filelists=["rtl/state_mem/state_mem.f"],
        test_module="test_state_mem",
        build_name=build_name,
        parameters=hash_size,
        testcase=["hash_exhaustive"],
        test_dir=HERE,
        extra_env={"OVF_STATE_MEM_SIZE": json.dumps(size)},
    )


def test_state_mem():
    run_memory("state_mem/sim", TEST_SIZE)


def test_state_mem_layout_size():
    run_memory("state_mem/sim_layout", LAYOUT_SIZE)


def test_xor_hash_test_size():
    run_hash("state_mem/hash_test", TEST_SIZE)


def test_xor_hash_layout_size():
    run_hash("state_mem/hash_layout", LAYOUT_SIZE)


def test_xor_hash_chip_size():
    from ovf_build import run_cocotb
    run_cocotb(
        toplevel="ovf_xor_hash",
        filelists=["rtl/state_mem/state_mem.f"],
        test_module="test_state_mem",
        build_name="state_mem/hash_chip",
        parameters={"N_BEAM": 4, "N_CHAN": 1024, "N_DM": 1024, "STREAM_WORDS": 331776},
        testcase=["hash_rank"],
        test_dir=HERE,
    )
