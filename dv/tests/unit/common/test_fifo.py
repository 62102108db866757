# ----------------------------------------------------------------------------
# test_fifo.py: FIFO order, flags and reset under traffic
# ----------------------------------------------------------------------------
import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

WIDTH = 16
CLOCK_PS = 1667


# ============================================================================
# Reference and driver
# ============================================================================
class FifoModel:
    def __init__(self, depth):
        self.depth = depth
        self.words = deque()

    def cycle(self, push_data, pop):
        """Apply one clock edge with the handshakes that the DUT showed."""
        if pop:
            self.words.popleft()
        if push_data is not None:
            self.words.append(push_data)
        assert len(self.words) <= self.depth


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def start(dut):
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start()
    await reset(dut)


def check_outputs(dut, model, label):
    count = len(model.words)
    assert int(dut.count.value) == count, f"{label}: count {int(dut.count.value)}, model {count}"
    assert int(dut.in_ready.value) == (count < model.depth), f"{label}: in_ready"
    assert int(dut.out_valid.value) == (count > 0), f"{label}: out_valid"
    if count:
        assert int(dut.out_data.value) == model.words[0], f"{label}: head data"


async def run_traffic(dut, model, rng, cycles, push_rate, pop_rate, reset_every=None):
    """Random valid and ready; every cycle checks flags, count and head."""
    popped = 0
    for number in range(cycles):
        await FallingEdge(dut.clk)
        check_outputs(dut, model, f"cycle {number}")
        if reset_every and number and number % reset_every == 0:
            dut.rst_n.value = 0
            dut.in_valid.value = rng.random() < 0.5
            dut.out_ready.value = rng.random() < 0.5
            await FallingEdge(dut.clk)
            assert int(dut.in_ready.value) == 1 and int(dut.out_valid.value) == 0
            assert int(dut.count.value) == 0
            model.words.clear()
            dut.rst_n.value = 1
            check_outputs(dut, model, f"after reset {number}")
        valid = rng.random() < push_rate
        ready = rng.random() < pop_rate
        data = rng.getrandbits(WIDTH)
        dut.in_valid.value = int(valid)
        dut.in_data.value = data
        dut.out_ready.value = int(ready)
        push = valid and len(model.words) < model.depth
        pop = ready and len(model.words) > 0
        popped += pop
        model.cycle(data if push else None, pop)
    await FallingEdge(dut.clk)
    check_outputs(dut, model, "end")
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    return popped


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def random_traffic(dut):
    depth = int(dut.DEPTH.value)
    await start(dut)
    model = FifoModel(depth)
    rng = random.Random(21)
    popped = 0
    for push_rate, pop_rate in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0), (0.7, 0.7)):
        popped += await run_traffic(dut, model, rng, 2000, push_rate, pop_rate)
    dut._log.info("depth %d: %d words popped", depth, popped)
    assert popped > 3000


@cocotb.test()
async def fill_and_drain(dut):
    """Fill to full, a push when full is refused, then drain to empty."""
    depth = int(dut.DEPTH.value)
    await start(dut)
    model = FifoModel(depth)
    for number in range(depth + 2):
        await FallingEdge(dut.clk)
        check_outputs(dut, model, f"fill {number}")
        dut.in_valid.value = 1
        dut.in_data.value = 0x100 + number
        dut.out_ready.value = 0
        model.cycle(0x100 + number if len(model.words) < depth else None, False)
    # full: push and pop in one cycle pops only, since in_ready is low
    await FallingEdge(dut.clk)
    check_outputs(dut, model, "full")
    assert int(dut.in_ready.value) == 0
    dut.out_ready.value = 1
    model.cycle(None, True)
    await FallingEdge(dut.clk)
    check_outputs(dut, model, "after pop at full")
    dut.in_valid.value = 0
    for number in range(depth + 2):
        model.cycle(None, len(model.words) > 0)
        await FallingEdge(dut.clk)
        check_outputs(dut, model, f"drain {number}")
    assert int(dut.out_valid.value) == 0


@cocotb.test()
async def full_throughput(dut):
    """With DEPTH >= 2, one word per cycle moves while both sides are ready."""
    depth = int(dut.DEPTH.value)
    await start(dut)
    model = FifoModel(depth)
    moved = 0
    for number in range(200):
        await FallingEdge(dut.clk)
        check_outputs(dut, model, f"cycle {number}")
        dut.in_valid.value = 1
        dut.in_data.value = number
        dut.out_ready.value = 1
        push = len(model.words) < depth
        pop = len(model.words) > 0
        moved += pop
        model.cycle(number if push else None, pop)
    expected = 199 if depth >= 2 else 100
    assert moved == expected, f"{moved} words moved in 200 cycles"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-stream clears the FIFO; the first cycle after reset pushes."""
    depth = int(dut.DEPTH.value)
    await start(dut)
    model = FifoModel(depth)
    rng = random.Random(22)
    await run_traffic(dut, model, rng, 3000, 0.8, 0.5, reset_every=97)


# ============================================================================
# pytest entry points
# ============================================================================
@pytest.mark.parametrize("depth", [1, 2, 5, 8])
def test_fifo(depth):
    from ovf_build import REPO, run_cocotb
    run_cocotb(
        toplevel="ovf_fifo",
        filelists=["rtl/common/common.f"],
        test_module="test_fifo",
        build_name=f"common/fifo_{depth}",
        parameters={"WIDTH": WIDTH, "DEPTH": depth},
        extra_sources=[REPO / "dv/sva/ovf_fifo_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        test_dir=HERE,
        seed=depth,
    )
