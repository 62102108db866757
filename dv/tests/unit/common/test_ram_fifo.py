# ----------------------------------------------------------------------------
# test_ram_fifo.py: RAM FIFO order, flags, rates and reset under traffic
# ----------------------------------------------------------------------------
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
DEPTH = 12
CLOCK_PS = 1667


# ============================================================================
# Reference and driver
# ============================================================================
class FifoModel:
    """Contents follow the handshakes that the DUT showed. The head may lag
    the count while words wait in the RAM, so out_valid is checked only
    against the words stored."""

    def __init__(self, depth):
        self.depth = depth
        self.words = deque()

    def cycle(self, push_data, pop):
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
    valid = int(dut.out_valid.value)
    assert not valid or count > 0, f"{label}: out_valid with nothing stored"
    if valid:
        assert int(dut.out_data.value) == model.words[0], f"{label}: head data"
    return valid


async def run_traffic(dut, model, rng, cycles, push_rate, pop_rate, reset_every=None):
    """Random valid and ready; every cycle checks flags, count and head."""
    popped = 0
    for number in range(cycles):
        await FallingEdge(dut.clk)
        valid_out = check_outputs(dut, model, f"cycle {number}")
        if reset_every and number and number % reset_every == 0:
            dut.rst_n.value = 0
            dut.in_valid.value = rng.random() < 0.5
            dut.out_ready.value = rng.random() < 0.5
            await FallingEdge(dut.clk)
            assert int(dut.in_ready.value) == 1 and int(dut.out_valid.value) == 0
            assert int(dut.count.value) == 0
            model.words.clear()
            dut.rst_n.value = 1
            valid_out = check_outputs(dut, model, f"after reset {number}")
        valid = rng.random() < push_rate
        ready = rng.random() < pop_rate
        data = rng.getrandbits(WIDTH)
        dut.in_valid.value = int(valid)
        dut.in_data.value = data
        dut.out_ready.value = int(ready)
        push = valid and len(model.words) < model.depth
        pop = ready and valid_out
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
    await start(dut)
    model = FifoModel(DEPTH)
    rng = random.Random(41)
    popped = 0
    for push_rate, pop_rate in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0), (0.7, 0.7),
                                (1.0, 0.2), (0.4, 1.0)):
        popped += await run_traffic(dut, model, rng, 2000, push_rate, pop_rate)
    dut._log.info("%d words popped", popped)
    assert popped > 4000


@cocotb.test()
async def full_throughput(dut):
    """An empty FIFO with both sides ready moves one word per cycle."""
    await start(dut)
    model = FifoModel(DEPTH)
    moved = 0
    for number in range(200):
        await FallingEdge(dut.clk)
        valid_out = check_outputs(dut, model, f"cycle {number}")
        dut.in_valid.value = 1
        dut.in_data.value = number
        dut.out_ready.value = 1
        moved += valid_out
        model.cycle(number if len(model.words) < DEPTH else None, bool(valid_out))
    assert moved == 199, f"{moved} words moved in 200 cycles"


@cocotb.test()
async def fill_and_drain(dut):
    """Fill to full with a refused push, then drain one word per cycle
    without a gap, the RAM reads keeping the head supplied."""
    await start(dut)
    model = FifoModel(DEPTH)
    for number in range(DEPTH + 3):
        await FallingEdge(dut.clk)
        check_outputs(dut, model, f"fill {number}")
        dut.in_valid.value = 1
        dut.in_data.value = 0x100 + number
        dut.out_ready.value = 0
        model.cycle(0x100 + number if len(model.words) < DEPTH else None, False)
    await FallingEdge(dut.clk)
    check_outputs(dut, model, "full")
    assert int(dut.in_ready.value) == 0 and int(dut.out_valid.value) == 1
    # full: a push beside a pop is refused, since in_ready is low
    dut.out_ready.value = 1
    model.cycle(None, True)
    await FallingEdge(dut.clk)
    check_outputs(dut, model, "after pop at full")
    dut.in_valid.value = 0
    for number in range(DEPTH - 1):
        assert int(dut.out_valid.value) == 1, f"drain {number}: gap in the head"
        model.cycle(None, True)
        await FallingEdge(dut.clk)
        check_outputs(dut, model, f"drain {number}")
    assert int(dut.out_valid.value) == 0 and int(dut.count.value) == 0


@cocotb.test()
async def spaced_traffic(dut):
    """Pushes at most every other cycle and pops at most every fourth, the
    rates of the record FIFO in the DMA: the head is valid whenever a word is
    stored, although words pass through the RAM."""
    await start(dut)
    model = FifoModel(DEPTH)
    rng = random.Random(42)
    # start from a full FIFO so that words pass through the RAM
    dut.in_valid.value = 1
    for number in range(DEPTH):
        dut.in_data.value = number
        model.cycle(number, False)
        await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    await FallingEdge(dut.clk)
    last_push = True
    since_pop = 0
    for number in range(3000):
        valid_out = check_outputs(dut, model, f"cycle {number}")
        assert valid_out == (len(model.words) > 0), f"cycle {number}: head empty with words stored"
        push = not last_push and rng.random() < 0.6
        ready = since_pop >= 3 and rng.random() < 0.7
        pop = ready and bool(valid_out)
        data = rng.getrandbits(WIDTH)
        dut.in_valid.value = int(push)
        dut.in_data.value = data
        dut.out_ready.value = int(ready)
        model.cycle(data if push and len(model.words) < DEPTH else None, pop)
        last_push = push
        since_pop = 0 if pop else since_pop + 1
        await FallingEdge(dut.clk)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-stream clears the FIFO; the first cycle after reset pushes."""
    await start(dut)
    model = FifoModel(DEPTH)
    rng = random.Random(43)
    await run_traffic(dut, model, rng, 3000, 0.8, 0.5, reset_every=97)


# ============================================================================
# pytest entry points
# ============================================================================
@pytest.mark.parametrize("stages", [(0, 0), (1, 0), (1, 1), (0, 2)])
def test_ram_fifo(stages):
    from ovf_build import REPO, run_cocotb
    in_stages, out_stages = stages
    run_cocotb(
        toplevel="ovf_ram_fifo",
        filelists=["rtl/common/common.f"],
        test_module="test_ram_fifo",
        build_name=f"common/ram_fifo_{in_stages}{out_stages}",
        parameters={"WIDTH": WIDTH, "DEPTH": DEPTH, "IN_STAGES": in_stages,
                    "OUT_STAGES": out_stages},
        extra_sources=[REPO / "dv/sva/ovf_ram_fifo_chk.sv", REPO / "dv/sva/ovf_sram_sp_chk.sv",
                       REPO / "dv/sva/ovf_chk_arm.sv"],
        test_dir=HERE,
        seed=1 + in_stages + 2 * out_stages,
    )
