# ----------------------------------------------------------------------------
# test_sram_sp.py: RAM wrapper reads, writes, hold and sleep
# ----------------------------------------------------------------------------
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

CLOCK_PS = 1667


# ============================================================================
# Driver
# ============================================================================
async def start(dut):
    dut.sleep.value = 0
    dut.ce.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False)
    await FallingEdge(dut.clk)


def latency(dut):
    return 1 + int(dut.IN_STAGES.value) + int(dut.OUT_STAGES.value)


class ReadCheck:
    """rdata shows the word of the latest read presented at least the read
    latency ago, and holds it until the next read's word arrives."""

    def __init__(self, dut):
        self.dut = dut
        self.delay = latency(dut)
        self.cycle = 0
        self.due = []
        self.held = None

    def step(self, read_value=None):
        """Check rdata at this falling edge, then note a read presented now."""
        while self.due and self.due[0][0] <= self.cycle:
            self.held = self.due.pop(0)[1]
        if self.held is not None:
            value = int(self.dut.rdata.value)
            assert value == self.held, f"cycle {self.cycle}: rdata {value:#x}, expected {self.held:#x}"
        if read_value is not None:
            self.due.append((self.cycle + self.delay, read_value))
        self.cycle += 1

    async def flush(self):
        self.dut.ce.value = 0
        for _ in range(self.delay + 1):
            await FallingEdge(self.dut.clk)
            self.step()


async def random_access(dut, rng, memory, cycles, write_rate=0.5, idle_rate=0.2):
    """Random reads and writes over at most 1,024 words, so that most reads
    find a written word, checked against the read latency and hold."""
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    pool = rng.sample(range(depth), min(depth, 1024))
    check = ReadCheck(dut)
    reads = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        address = rng.choice(pool)
        if rng.random() < idle_rate:
            check.step()
            dut.ce.value = 0
            dut.we.value = rng.getrandbits(1)
            dut.addr.value = address
            continue
        dut.ce.value = 1
        dut.addr.value = address
        if rng.random() < write_rate or address not in memory:
            data = rng.getrandbits(width)
            check.step()
            dut.we.value = 1
            dut.wdata.value = data
            memory[address] = data
        else:
            check.step(memory[address])
            dut.we.value = 0
            dut.wdata.value = rng.getrandbits(width)
            reads += 1
    await FallingEdge(dut.clk)
    check.step()
    await check.flush()
    return reads


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def read_write_hold(dut):
    await start(dut)
    rng = random.Random(31)
    memory = {}
    reads = await random_access(dut, rng, memory, 6000)
    assert reads > 1000


@cocotb.test()
async def every_word(dut):
    """Write every word, then read every word back."""
    await start(dut)
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    rng = random.Random(32)
    words = [rng.getrandbits(width) for _ in range(depth)]
    for address, data in enumerate(words):
        dut.ce.value = 1
        dut.we.value = 1
        dut.addr.value = address
        dut.wdata.value = data
        await FallingEdge(dut.clk)
    dut.we.value = 0
    check = ReadCheck(dut)
    for address in range(depth):
        dut.addr.value = address
        check.step(words[address])
        await FallingEdge(dut.clk)
    check.step()
    await check.flush()


@cocotb.test()
async def sleep_loses_contents(dut):
    """After sleep the words are scrambled (behavioural model only)."""
    await start(dut)
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    rng = random.Random(33)
    memory = {}
    await random_access(dut, rng, memory, 2000, write_rate=0.9)
    await FallingEdge(dut.clk)
    dut.sleep.value = 1
    for _ in range(5):
        await FallingEdge(dut.clk)
    dut.sleep.value = 0
    await FallingEdge(dut.clk)
    changed = 0
    dut.we.value = 0
    delay = latency(dut)
    addresses = sorted(memory)
    for number in range(len(addresses) + delay - 1):
        if number < len(addresses):
            dut.ce.value = 1
            dut.addr.value = addresses[number]
        else:
            dut.ce.value = 0
        await FallingEdge(dut.clk)
        if number + 1 >= delay:
            changed += int(dut.rdata.value) != memory[addresses[number + 1 - delay]]
    dut.ce.value = 0
    dut._log.info("%d of %d words changed by sleep", changed, len(memory))
    if width >= 8 and not int(dut.USE_MACROS.value):
        assert changed > len(memory) // 2, "sleep did not scramble the array"
    # the RAM works again after the wake
    memory.clear()
    reads = await random_access(dut, rng, memory, 1000)
    assert reads > 0
    assert depth > 0


# ============================================================================
# pytest entry points
# ============================================================================
CASES = [
    # width, depth, tiled with macro models, request stages, read data stages
    (10, 1920, False, 0, 0),
    (8, 16, False, 0, 0),
    (10, 1920, True, 0, 0),
    (14, 300, True, 0, 0),
    (70, 130, True, 0, 0),
    (10, 1920, False, 1, 1),
    (8, 16, False, 2, 2),
    (14, 300, True, 1, 2),
    (70, 130, True, 1, 1),
    (40, 1500, True, 1, 1),
    (14, 6480, True, 2, 2),
    (14, 6480, True, 1, 0),
    (256, 32, True, 1, 0),
    (32, 256, True, 0, 1),
    (34, 256, True, 1, 1),
    (256, 256, True, 0, 0),
]


@pytest.mark.parametrize("width,depth,macros,in_stages,out_stages", CASES)
def test_sram_sp(width, depth, macros, in_stages, out_stages):
    from ovf_build import REPO, run_cocotb
    extra = [REPO / "dv/sva/ovf_sram_sp_chk.sv"]
    defines = {}
    if macros:
        extra += [REPO / "dv/gls/fakeram7_models.v", REPO / "dv/sva/macros/ovf_fakeram_chk.sv"]
        defines["OVF_SRAM_MACROS"] = 1
    run_cocotb(
        toplevel="ovf_sram_sp",
        filelists=["rtl/common/common.f"],
        test_module="test_sram_sp",
        build_name=f"common/sram_{width}x{depth}{'_macro' if macros else ''}_{in_stages}{out_stages}",
        parameters={"WIDTH": width, "DEPTH": depth, "IN_STAGES": in_stages, "OUT_STAGES": out_stages},
        extra_sources=extra,
        defines=defines,
        test_dir=HERE,
    )


# The footprint choice never selects fakeram7_64x256, because ten
# fakeram7_64x28 macros (64 words of 280 bits) hold any slice that it would
# hold, in 1,860 um^2 against its 1,892. Its instance is therefore run directly.
def test_sram_macro_64x256():
    from ovf_build import REPO, run_cocotb
    run_cocotb(
        toplevel="ovf_sram_macro_tb",
        filelists=["rtl/common/common.f"],
        test_module="test_sram_sp",
        build_name="common/sram_macro_64x256",
        parameters={"WIDTH": 256, "DEPTH": 64},
        extra_sources=[HERE / "ovf_sram_macro_tb.sv", REPO / "dv/sva/ovf_sram_sp_chk.sv",
                       REPO / "dv/gls/fakeram7_models.v",
                       REPO / "dv/sva/macros/ovf_fakeram_chk.sv"],
        test_dir=HERE,
    )
