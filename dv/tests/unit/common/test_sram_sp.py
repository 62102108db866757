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


async def random_access(dut, rng, memory, cycles, write_rate=0.5, idle_rate=0.2):
    """Random reads and writes; rdata must hold the last read's word every cycle."""
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    held = None
    reads = 0
    for number in range(cycles):
        await FallingEdge(dut.clk)
        if held is not None:
            assert int(dut.rdata.value) == held, f"cycle {number}: rdata {int(dut.rdata.value):#x}, expected {held:#x}"
        address = rng.randrange(depth)
        if rng.random() < idle_rate:
            dut.ce.value = 0
            dut.we.value = rng.getrandbits(1)
            dut.addr.value = address
            continue
        dut.ce.value = 1
        dut.addr.value = address
        if rng.random() < write_rate or address not in memory:
            data = rng.getrandbits(width)
            dut.we.value = 1
            dut.wdata.value = data
            memory[address] = data
        else:
            dut.we.value = 0
            dut.wdata.value = rng.getrandbits(width)
            held = memory[address]
            reads += 1
    await FallingEdge(dut.clk)
    if held is not None:
        assert int(dut.rdata.value) == held
    dut.ce.value = 0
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
    for address in range(depth):
        dut.addr.value = address
        await FallingEdge(dut.clk)
        assert int(dut.rdata.value) == words[address], f"word {address}"
    dut.ce.value = 0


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
    for address in sorted(memory):
        dut.ce.value = 1
        dut.addr.value = address
        await FallingEdge(dut.clk)
        changed += int(dut.rdata.value) != memory[address]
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
    # width, depth, tiled with macro models
    (10, 1920, False),
    (8, 16, False),
    (10, 1920, True),
    (14, 300, True),
    (70, 130, True),
]


@pytest.mark.parametrize("width,depth,macros", CASES)
def test_sram_sp(width, depth, macros):
    from ovf_build import REPO, run_cocotb
    extra = [REPO / "dv/sva/ovf_sram_sp_chk.sv"]
    defines = {}
    if macros:
        extra.append(REPO / "dv/gls/fakeram7_models.v")
        defines["OVF_SRAM_MACROS"] = 1
    run_cocotb(
        toplevel="ovf_sram_sp",
        filelists=["rtl/common/common.f"],
        test_module="test_sram_sp",
        build_name=f"common/sram_{width}x{depth}{'_macro' if macros else ''}",
        parameters={"WIDTH": width, "DEPTH": depth},
        extra_sources=extra,
        defines=defines,
        test_dir=HERE,
    )
