# ----------------------------------------------------------------------------
# test_dma.py: DMA ring writer and trigger port tests
# ----------------------------------------------------------------------------
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[2] / "model"))

from ovfmodel.dma import DmaModel  # noqa: E402

# ============================================================================
# Constants
# ============================================================================
BEATS = 4
RECORD_BYTES = 32
OUTSTANDING = 4
FIFO_DEPTH = 32
IDX_MASK = 0xFFFF
RESP_OKAY = 0
RESP_SLVERR = 2
MASK64 = (1 << 64) - 1


def make_record(tag, rng):
    """Four words with the tag in RECORD_SEQ (word 3, bits 63:48)."""
    words = [rng.getrandbits(64) for _ in range(3)]
    words.append((rng.getrandbits(48)) | (tag << 48))
    return words


def record_value(words):
    value = 0
    for index, word in enumerate(words):
        value |= word << (64 * index)
    return value


# ============================================================================
# AXI4 write slave
# ============================================================================
class WriteSlave:
    """Write-only AXI4 slave with random ready, in-order responses after a
    random delay, and a response plan per burst number."""

    def __init__(self, rng, aw_rate=0.7, w_rate=0.7, delay=(1, 12)):
        self.rng = rng
        self.aw_rate = aw_rate
        self.w_rate = w_rate
        self.delay = delay
        self.errors = set()
        self.memory = {}
        self.reset()

    def reset(self):
        self.aw_queue = []
        self.beats = []
        self.responses = []
        self.burst_count = 0
        self.b_hold = None
        self.last_due = 0
        self.awready = 0
        self.wready = 0

    def choose(self, now):
        self.awready = int(self.rng.random() < self.aw_rate)
        self.wready = int(self.rng.random() < self.w_rate)
        if self.b_hold is None and self.responses and self.responses[0][0] <= now:
            self.b_hold = self.responses.pop(0)
        return self.awready, self.wready, self.b_hold

    def complete(self, now, bench):
        """Bursts with an address and four beats are written to memory."""
        while self.aw_queue and len(self.beats) >= BEATS:
            addr = self.aw_queue.pop(0)
            beats = self.beats[:BEATS]
            del self.beats[:BEATS]
            assert [b[1] for b in beats] == [0, 0, 0, 1], "WLAST not on the fourth beat only"
            bench.on_burst_written(addr, [b[0] for b in beats])
            for index, (data, _) in enumerate(beats):
                self.memory[addr + 8 * index] = data
            resp = RESP_SLVERR if self.burst_count in self.errors else RESP_OKAY
            due = max(self.last_due, now + self.rng.randint(*self.delay))
            self.last_due = due
            self.responses.append((due, resp, self.burst_count))
            self.burst_count += 1


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed, log2=3, slave=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.slave = slave or WriteSlave(self.rng)
        self.log2 = log2
        self.base = (0x0000_1234_5000_0000 + (self.rng.getrandbits(12) << 20)) & MASK64
        self.enable = 1
        self.rd_idx = 0
        self.now = 0
        self.tag = 0
        self.records = {}
        self.arrivals = []
        self.published = []
        self.last_pos = -1
        self.count = {"record": 0, "drop": 0, "axi_err": 0, "aw": 0}
        self.responses_taken = 0
        self.max_outstanding = 0
        self.clear_pulse = 0
        self.burst_addrs = []
        self.auto_read = True
        self.read_rate = 0.2
        self.auto_clear = False

    # ------------------------------------------------------------------ setup
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3, first_record=False):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            assert int(dut.m_axi_awvalid.value) == 0
            assert int(dut.m_axi_wvalid.value) == 0
            assert int(dut.m_axi_bready.value) == 0
            for event in ("dma_evt_record", "dma_evt_drop", "dma_evt_axi_err"):
                assert int(getattr(dut, event).value) == 0, f"{event} in reset"
        self.slave.reset()
        self.rd_idx = 0
        self.model = DmaModel(base=self.base, log2=self.log2, enabled=bool(self.enable))
        self.drive_registers()
        if first_record:
            tag, words = self.new_record()
            self.arrivals.append(tag)
            dut.clu_rec_valid.value = 1
            dut.clu_rec_data.value = record_value(words)
        dut.rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.clu_rec_valid.value = 0
        dut.clu_rec_data.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_bresp.value = 0
        dut.m_axi_bid.value = 0
        dut.reg_dma_err_clear.value = 0
        self.drive_registers()

    def drive_registers(self):
        dut = self.dut
        if hasattr(self, "model"):
            self.model.rd_idx = self.rd_idx
            self.model.enabled = bool(self.enable)
        dut.reg_dma_ctrl.value = self.enable | (self.log2 << 8)
        dut.reg_dma_base.value = self.base
        dut.reg_dma_rd_idx.value = self.rd_idx

    @property
    def size(self):
        return 1 << self.log2

    # ---------------------------------------------------------------- checks
    def on_burst_written(self, addr, words):
        offset = addr - self.base
        assert offset % RECORD_BYTES == 0 and 0 <= offset < self.size * RECORD_BYTES, \
            f"burst at {addr:#x} outside the ring"
        slot = offset // RECORD_BYTES
        published = int(self.dut.dma_wr_idx.value)
        for index in range(self.rd_idx, self.rd_idx + ((published - self.rd_idx) & IDX_MASK)):
            assert slot != index % self.size, \
                f"burst overwrote unread slot {slot} (read {self.rd_idx}, published {published})"

    def software_read(self, limit=None):
        """Read published records, check order and content, free them."""
        published = int(self.dut.dma_wr_idx.value)
        while self.rd_idx != published and limit != 0:
            if limit is not None:
                limit -= 1
            slot = self.rd_idx % self.size
            words = [self.slave.memory.get(self.base + slot * RECORD_BYTES + 8 * i)
                     for i in range(BEATS)]
            assert None not in words, f"published slot {slot} was never written"
            tag = words[3] >> 48
            assert tag in self.records, f"slot {slot} holds no known record"
            assert words == self.records[tag], f"record {tag} corrupted in slot {slot}"
            position = self.arrivals.index(tag)
            assert position > self.last_pos, f"record {tag} published out of order"
            self.last_pos = position
            self.published.append(tag)
            self.rd_idx = (self.rd_idx + 1) & IDX_MASK

    # ----------------------------------------------------------------- cycle
    def new_record(self):
        self.tag = (self.tag + 1) & 0xFFFF
        words = make_record(self.tag, self.rng)
        self.records[self.tag] = words
        return self.tag, words

    async def step(self, send=False, clear=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.now += 1
        # sample the registered outputs
        awvalid = int(dut.m_axi_awvalid.value)
        wvalid = int(dut.m_axi_wvalid.value)
        bready = int(dut.m_axi_bready.value)
        self.count["record"] += int(dut.dma_evt_record.value)
        self.count["drop"] += int(dut.dma_evt_drop.value)
        self.count["axi_err"] += int(dut.dma_evt_axi_err.value)

        # the reference ring follows the port events of the previous cycle
        assert int(dut.dma_wr_idx.value) == self.model.wr_idx, \
            f"DMA_WR_IDX {int(dut.dma_wr_idx.value)}, model {self.model.wr_idx}"
        assert int(dut.dma_err.value) == int(self.model.err), "DMA_STATUS.ERR differs from the model"
        assert int(dut.dma_drain.value) == int(self.model.drain > 0), \
            "DMA_STATUS.DRAIN differs from the model"

        awready, wready, b_hold = self.slave.choose(self.now)
        if callable(clear):
            clear = clear(b_hold)
        dut.m_axi_awready.value = awready
        dut.m_axi_wready.value = wready
        dut.m_axi_bvalid.value = int(b_hold is not None)
        dut.m_axi_bresp.value = b_hold[1] if b_hold else 0

        if awvalid and awready:
            addr = int(dut.m_axi_awaddr.value)
            expected = self.model.burst([])
            assert addr == expected, f"burst to {addr:#x}, model slot at {expected:#x}"
            self.slave.aw_queue.append(addr)
            self.burst_addrs.append(addr)
            self.count["aw"] += 1
        if wvalid and wready:
            self.slave.beats.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wlast.value)))
        if b_hold is not None and bready:
            self.model.response(b_hold[1])
            self.slave.b_hold = None
            self.responses_taken += 1
        self.max_outstanding = max(self.max_outstanding, self.count["aw"] - self.responses_taken)
        self.slave.complete(self.now, self)

        if self.auto_read and self.rng.random() < self.read_rate:
            self.software_read()
        dut.reg_dma_err_clear.value = int(clear)
        if clear:
            self.model.clear_error()
        if send:
            tag, words = self.new_record()
            self.arrivals.append(tag)
            dut.clu_rec_valid.value = 1
            dut.clu_rec_data.value = record_value(words)
        else:
            dut.clu_rec_valid.value = 0
        self.drive_registers()

    async def run(self, cycles, rate=0.0):
        for _ in range(cycles):
            await self.step(send=self.rng.random() < rate)

    async def quiesce(self, limit=4000):
        """Run with software reading until every record is published or
        dropped and no burst is outstanding."""
        self.auto_read = True
        self.read_rate = 1.0
        for _ in range(limit):
            await self.step(clear=self.auto_clear and bool(int(self.dut.dma_err.value)))
            idle = (not self.slave.responses and self.slave.b_hold is None
                    and int(self.dut.m_axi_awvalid.value) == 0
                    and int(self.dut.m_axi_wvalid.value) == 0)
            if idle and len(self.published) + self.count["drop"] == len(self.arrivals):
                break
        for _ in range(10):
            await self.step()
        self.software_read()

    def account(self):
        dut = self.dut
        dut._log.info("end state: err %s drain %s wr_idx %s rd_idx %d fifo %s outstanding %s issue %s",
                      dut.dma_err.value, dut.dma_drain.value, int(dut.dma_wr_idx.value), self.rd_idx,
                      int(dut.fifo_count.value), int(dut.dma_outstanding.value),
                      int(dut.dma_issue_ptr.value))
        arrived = len(self.arrivals)
        self.dut._log.info("%d records: %d published, %d dropped, %d AXI errors, %d bursts",
                           arrived, len(self.published), self.count["drop"],
                           self.count["axi_err"], self.count["aw"])
        assert self.count["record"] == len(self.published), "CNT_RECORDS events differ from publications"
        assert len(self.published) + self.count["drop"] == arrived, \
            "a record was neither published nor dropped"

        # Records that never got a burst are dropped at the FIFO, and the
        # model names every burst whose response publishes nothing.
        expected = (arrived - self.count["aw"]) + self.model.dropped
        assert self.count["drop"] == expected, \
            f"{self.count['drop']} drop events, model {expected} ({self.model.dropped} after a burst)"
        assert self.count["axi_err"] == self.model.axi_errors, "CNT_AXI_ERR events differ from the model"


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def random_backpressure(dut):
    """Records at random times under random AXI backpressure and delays."""
    bench = Bench(dut, seed=21, log2=4)
    await bench.start()
    await bench.run(3000, rate=0.15)
    await bench.quiesce()
    bench.account()
    assert bench.count["drop"] < len(bench.arrivals) // 4


@cocotb.test()
async def random_errors(dut):
    """A small ring, slow software, and error responses at random: software
    clears each error after a random wait. Order, content, accounting and
    the unread slots are checked throughout."""
    rng = random.Random(29)
    slave = WriteSlave(rng, aw_rate=0.6, w_rate=0.6, delay=(1, 25))
    slave.errors = set(rng.sample(range(400), 12))
    bench = Bench(dut, seed=29, log2=2, slave=slave)
    bench.read_rate = 0.05
    await bench.start()
    wait = None
    for _ in range(4000):
        clear = False
        if int(dut.dma_err.value):
            if wait is None:
                wait = rng.randint(0, 40)
            elif wait == 0:
                clear = True
                wait = None
            else:
                wait -= 1
        await bench.step(send=rng.random() < 0.2, clear=clear)
    bench.auto_clear = True
    await bench.quiesce()
    bench.account()
    assert bench.count["axi_err"] >= 4, "too few error responses reached"
    assert len(bench.published) > 100


@cocotb.test()
async def ring_nearly_full(dut):
    """Ring of 8, software read index 0, three records published. Six more
    records arrive back to back with slow responses: four bursts go out at
    once, the last free slot is filled, the record that reaches the head of
    the FIFO with the ring full by the issue pointer is dropped, and no unread
    slot is written while software frees the ring two slots at a time."""
    slave = WriteSlave(random.Random(22), aw_rate=0.8, w_rate=0.8, delay=(20, 40))
    bench = Bench(dut, seed=22, log2=3, slave=slave)
    await bench.start()
    bench.auto_read = False
    for _ in range(3):
        await bench.step(send=True)
    await bench.run(150)
    assert int(dut.dma_wr_idx.value) == 3
    for _ in range(6):
        await bench.step(send=True)
    for _ in range(250):
        await bench.step()
    assert bench.max_outstanding == OUTSTANDING, "four bursts were never outstanding"
    assert int(dut.dma_wr_idx.value) == 8, "the ring was not filled"
    assert bench.count["aw"] == 8, "a burst was issued into a full ring"
    for _ in range(3):
        bench.software_read(limit=2)
        await bench.run(150)
    await bench.quiesce()
    bench.account()
    assert bench.count["drop"] == 1, "the record that met the full ring was not dropped"
    assert len(bench.published) == 8


@cocotb.test()
async def error_mid_stream(dut):
    """SLVERR on burst 5 with OKAY after it: the index freezes at slot 5,
    later records drop until the error is cleared, then writing restarts
    at slot 5."""
    slave = WriteSlave(random.Random(23), delay=(2, 8))
    slave.errors = {5}
    bench = Bench(dut, seed=23, log2=4, slave=slave)
    await bench.start()
    for _ in range(12):
        await bench.step(send=True)
        await bench.run(2)
    await bench.run(100)
    assert int(dut.dma_err.value) == 1, "the error response did not set ERR"
    assert int(dut.dma_wr_idx.value) == 5, "the index did not freeze at the failed slot"
    assert bench.count["axi_err"] == 1
    bursts = bench.count["aw"]
    for _ in range(5):
        await bench.step(send=True)
    await bench.run(50)
    assert bench.count["aw"] == bursts, "a burst was issued while ERR was set"
    assert int(dut.dma_wr_idx.value) == 5
    await bench.step(clear=True)
    await bench.run(40)
    assert int(dut.dma_err.value) == 0 and int(dut.dma_drain.value) == 0
    for _ in range(3):
        await bench.step(send=True)
        await bench.run(4)
    await bench.run(60)
    first = bench.burst_addrs[bursts]
    assert first == bench.base + 5 * RECORD_BYTES, "writing did not restart at the failed slot"
    await bench.quiesce()
    bench.account()
    assert int(dut.dma_wr_idx.value) == len(bench.published) >= 8


@cocotb.test()
async def clear_with_outstanding(dut):
    """The error is cleared while older bursts still wait for responses. No
    old response publishes, records that meet the drain are dropped, and the
    restart uses the published index."""
    slave = WriteSlave(random.Random(24), aw_rate=1.0, w_rate=1.0, delay=(30, 30))
    slave.errors = {2}
    bench = Bench(dut, seed=24, log2=4, slave=slave)
    await bench.start()
    for _ in range(8):
        await bench.step(send=True)
    for _ in range(200):
        await bench.step()
        if int(dut.dma_err.value):
            break
    assert int(dut.dma_err.value) == 1
    frozen = int(dut.dma_wr_idx.value)
    assert frozen == 2
    outstanding = len(slave.responses) + (slave.b_hold is not None)
    assert outstanding > 0, "no burst left outstanding at the clear"
    bursts = bench.count["aw"]
    await bench.step(clear=True)
    await bench.step(send=True)
    saw_drain = False
    for _ in range(200):
        await bench.step()
        saw_drain |= bool(int(dut.dma_drain.value))
        assert int(dut.dma_wr_idx.value) == frozen or not int(dut.dma_drain.value)
        if int(dut.dma_drain.value):
            assert bench.count["aw"] == bursts, "a burst was issued during the drain"
    assert saw_drain, "DRAIN was never seen"
    assert bench.count["aw"] == bursts, "a record that met the drain was written"
    expected = (len(bench.arrivals) - bursts) + bench.model.dropped
    assert bench.count["drop"] == expected, \
        f"{bench.count['drop']} drops after the drain, model {expected}"
    assert bench.model.dropped >= outstanding, "the drained bursts were not counted as dropped"
    for _ in range(2):
        await bench.step(send=True)
    await bench.run(80)
    assert bench.burst_addrs[bursts] == bench.base + frozen * RECORD_BYTES
    await bench.quiesce()
    bench.account()


@cocotb.test()
async def clear_with_new_error(dut):
    """A clear in the cycle of an error response from a burst outstanding
    after the first error: the response is discarded, ERR stays clear and
    only the first error counts."""
    slave = WriteSlave(random.Random(25), aw_rate=1.0, w_rate=1.0, delay=(10, 10))
    slave.errors = {1, 2}
    bench = Bench(dut, seed=25, log2=4, slave=slave)
    await bench.start()
    for _ in range(4):
        await bench.step(send=True)
    cleared = []

    def clear_on_second(hold):
        hit = hold is not None and hold[2] == 2 and int(dut.dma_err.value) == 1
        if hit:
            cleared.append(bench.now)
        return hit

    for _ in range(200):
        await bench.step(clear=clear_on_second)
        if cleared:
            break
    assert cleared, "the clear never met the second error response"
    await bench.run(3)
    assert int(dut.dma_err.value) == 0, "a discarded response set ERR again"
    assert bench.count["axi_err"] == 1
    await bench.quiesce()
    bench.account()
    assert bench.count["axi_err"] == 1


@cocotb.test()
async def fifo_overflow(dut):
    """AWREADY held low: the FIFO fills and later records are dropped."""
    slave = WriteSlave(random.Random(26), aw_rate=0.0, w_rate=1.0)
    bench = Bench(dut, seed=26, log2=6, slave=slave)
    await bench.start()
    for _ in range(60):
        await bench.step(send=True)
    await bench.run(20)
    assert bench.count["drop"] >= 60 - FIFO_DEPTH - 2, "the full FIFO did not drop records"
    slave.aw_rate = 0.6
    await bench.quiesce()
    bench.account()


@cocotb.test()
async def disabled_drops(dut):
    """Records that reach the head of the FIFO while the DMA is disabled are
    dropped and counted, whether they were queued before or arrived after."""
    slave = WriteSlave(random.Random(27), aw_rate=0.0, w_rate=1.0)
    bench = Bench(dut, seed=27, log2=4, slave=slave)
    await bench.start()
    for _ in range(6):
        await bench.step(send=True)
    await bench.run(5)
    bench.enable = 0
    await bench.run(30)
    for _ in range(3):
        await bench.step(send=True)
    slave.aw_rate = 1.0
    await bench.run(40)
    bench.enable = 1
    await bench.quiesce()
    bench.account()
    assert len(bench.published) == 1, "only the launched record should be written"


@cocotb.test()
async def reset_mid_burst(dut):
    """Reset with bursts outstanding and beats half sent, then a record in the
    first cycle after reset lands in slot 0."""
    slave = WriteSlave(random.Random(28), aw_rate=0.5, w_rate=0.3, delay=(5, 20))
    bench = Bench(dut, seed=28, log2=3, slave=slave)
    await bench.start()
    for _ in range(6):
        await bench.step(send=True)
    for _ in range(200):
        await bench.step()
        if int(dut.m_axi_wvalid.value) and slave.beats:
            break
    # the interconnect is reset with the block
    bench.arrivals.clear()
    bench.published.clear()
    bench.last_pos = -1
    bench.count = {"record": 0, "drop": 0, "axi_err": 0, "aw": 0}
    bench.burst_addrs.clear()
    slave.memory.clear()
    await bench.reset(cycles=2, first_record=True)
    await bench.run(100)
    assert bench.burst_addrs and bench.burst_addrs[0] == bench.base, "first record not in slot 0"
    await bench.quiesce()
    bench.account()
    assert len(bench.published) == 1


@cocotb.test()
async def back_to_back_stalls(dut):
    """Runs of back-to-back records while the host stalls AW, W and B at
    random. Order, content and accounting are checked, and records pass the
    FIFO's RAM as well as its head."""
    rng = random.Random(32)
    slave = WriteSlave(rng, aw_rate=0.5, w_rate=0.5, delay=(1, 30))
    bench = Bench(dut, seed=32, log2=6, slave=slave)
    await bench.start()
    peak = 0
    for _ in range(40):
        slave.aw_rate = rng.choice((0.1, 0.5, 0.9))
        slave.w_rate = rng.choice((0.2, 0.6, 1.0))
        for _ in range(rng.randint(2, 20)):
            await bench.step(send=True)
            peak = max(peak, int(dut.fifo_count.value))
        for _ in range(rng.randint(20, 120)):
            await bench.step()
            peak = max(peak, int(dut.fifo_count.value))
    await bench.quiesce()
    bench.account()
    dut._log.info("FIFO peak %d records", peak)
    assert peak > 8, "the FIFO never held more than its head"
    assert len(bench.published) > len(bench.arrivals) // 2


@cocotb.test()
async def fifo_runs_full(dut):
    """AWREADY low: one record launches, the FIFO fills to exactly
    RECORD_FIFO_DEPTH behind it and every later record is dropped. With the
    FIFO full, AW opens while records keep arriving back to back, and the
    FIFO refills as each record leaves."""
    slave = WriteSlave(random.Random(33), aw_rate=0.0, w_rate=1.0, delay=(1, 8))
    bench = Bench(dut, seed=33, log2=7, slave=slave)
    await bench.start()
    extra = 7
    for _ in range(FIFO_DEPTH + 1 + extra):
        await bench.step(send=True)
    await bench.run(10)
    assert int(dut.fifo_count.value) == FIFO_DEPTH, "the FIFO did not fill"
    assert bench.count["drop"] == extra, f"{bench.count['drop']} drops, expected {extra}"
    full_cycles = 0
    slave.aw_rate = 0.7
    slave.w_rate = 0.7
    for _ in range(300):
        await bench.step(send=True)
        full_cycles += int(dut.fifo_count.value) == FIFO_DEPTH
    assert full_cycles > 200, "the FIFO did not stay full under back-to-back records"
    await bench.quiesce()
    bench.account()
    assert bench.published[:FIFO_DEPTH + 1] == bench.arrivals[:FIFO_DEPTH + 1], \
        "the records queued behind the stall were not written first and in order"


# ============================================================================
# Trigger
# ============================================================================
@cocotb.test()
async def trigger_port(dut):
    """Each request appears on the port in the next cycle, back to back and
    at random, and trig_valid is low in reset."""
    rng = random.Random(31)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.clu_trg_valid.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.trig_valid.value) == 0, "trigger in reset"
    dut.clu_trg_valid.value = 0
    dut.rst_n.value = 1
    fields = ["beam", "res", "trial", "width", "snr", "time"]
    widths = {name: len(getattr(dut, f"clu_trg_{name}")) for name in fields}
    previous = None
    triggers = 0
    for cycle in range(600):
        await FallingEdge(dut.clk)
        if previous is not None:
            assert int(dut.trig_valid.value) == 1, f"cycle {cycle}: trigger missing"
            for name in fields:
                assert int(getattr(dut, f"trig_{name}").value) == previous[name], name
            assert int(dut.trg_evt_trigger.value) == 1
            triggers += 1
        else:
            assert int(dut.trig_valid.value) == 0, f"cycle {cycle}: spurious trigger"
        valid = cycle < 20 or rng.random() < 0.3
        if valid:
            previous = {name: rng.getrandbits(widths[name]) for name in fields}
            for name in fields:
                getattr(dut, f"clu_trg_{name}").value = previous[name]
        else:
            previous = None
        dut.clu_trg_valid.value = int(valid)
    assert triggers > 150


# ============================================================================
# pytest entry points
# ============================================================================
DMA_TESTS = ["random_backpressure", "random_errors", "ring_nearly_full", "error_mid_stream",
             "clear_with_outstanding", "clear_with_new_error", "fifo_overflow",
             "disabled_drops", "reset_mid_burst", "back_to_back_stalls", "fifo_runs_full"]


def test_dma():
    from ovf_build import REPO, TEST_SIZE, run_cocotb
    run_cocotb(
        toplevel="ovf_dma",
        filelists=["rtl/output/output.f"],
        test_module="test_dma",
        build_name="output/dma",
        parameters=TEST_SIZE,
        extra_sources=[REPO / "dv/sva/ovf_dma_chk.sv", REPO / "dv/sva/ovf_ram_fifo_chk.sv",
                       REPO / "dv/sva/ovf_sram_sp_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        testcase=DMA_TESTS,
        test_dir=HERE,
    )


def test_trigger():
    from ovf_build import REPO, TEST_SIZE, run_cocotb
    run_cocotb(
        toplevel="ovf_trigger",
        filelists=["rtl/output/output.f"],
        test_module="test_dma",
        build_name="output/trigger",
        parameters=TEST_SIZE,
        extra_sources=[REPO / "dv/sva/ovf_trigger_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        testcase=["trigger_port"],
        test_dir=HERE,
    )
