# ----------------------------------------------------------------------------
# test_rsqrt.py: reciprocal square root against the specification
# ----------------------------------------------------------------------------
import math
import random
import re
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

TAG_WIDTH = 8
CLOCK_PS = 1667
REL_ERROR_MAX = 4.0e-4


# ============================================================================
# Reference
# ============================================================================
def shared_latency():
    params = (HERE.parents[3] / "rtl" / "include" / "ovf_params.vh").read_text()
    match = re.search(r"RSQRT_LATENCY\s*=\s*(\d+)\s*;", params)
    assert match, "RSQRT_LATENCY not found in ovf_params.vh"
    return int(match.group(1))


SEED = {i: math.floor(2.0 ** 15 / math.sqrt((i + 0.5) / 16) + 0.5) for i in range(16, 64)}


def reference(value):
    """Mantissa and shift by the steps of the specification."""
    if value == 0:
        return 65535, 0
    msb = value.bit_length() - 1
    shift = msb >> 1
    if 2 * shift <= 14:
        norm = value << (14 - 2 * shift)
    else:
        norm = value >> (2 * shift - 14)
    assert (1 << 14) <= norm < (1 << 16)
    y0 = SEED[norm >> 10]
    t = (norm * y0 * y0) >> 30
    mant = min(65535, (y0 * (49152 - t)) >> 15)
    return mant, shift


def edge_values():
    values = [0, 1, 2, 3, 4, 5, 0xFFFFFFFF, 0xFFFFFFFE, 0x80000000, 0x7FFFFFFF]
    for bit in range(32):
        for delta in (-1, 0, 1):
            value = (1 << bit) + delta
            if 0 <= value < (1 << 32):
                values.append(value)
    # table index boundaries at each normalizing shift
    for shift in (0, 3, 7, 8, 12, 15):
        for index in range(16, 64):
            for offset in (0, 1023):
                norm = (index << 10) + offset
                value = norm >> (14 - 2 * shift) if 2 * shift <= 14 else norm << (2 * shift - 14)
                if 0 < value < (1 << 32):
                    values.append(value)
    return values


# ============================================================================
# Driver
# ============================================================================
async def reset(dut):
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_value.value = 0
    dut.in_tag.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def stream(dut, beats, reset_at=None):
    """Drive (valid, value, tag) beats one per cycle and check every output cycle.

    With reset_at, rst_n is pulled low for three cycles from that beat; results
    of inputs that were in flight must never appear.
    """
    latency = shared_latency()
    pending = deque([None] * latency)
    checked = 0
    in_reset = 0
    beats = list(beats) + [(0, 0, 0)] * (latency + 1)
    for number, (valid, value, tag) in enumerate(beats):
        await FallingEdge(dut.clk)
        expected = pending.popleft()
        out_valid = int(dut.out_valid.value)
        if in_reset:
            assert out_valid == 0, f"beat {number}: out_valid during reset"
        elif expected is None:
            assert out_valid == 0, f"beat {number}: unexpected output"
        else:
            assert out_valid == 1, f"beat {number}: missing output for {expected[0]:#x}"
            mant, shift = reference(expected[0])
            got = (int(dut.out_mant.value), int(dut.out_shift.value), int(dut.out_tag.value))
            assert got == (mant, shift, expected[1]), (
                f"V={expected[0]:#x}: got mant {got[0]} shift {got[1]} tag {got[2]}, "
                f"expected {mant} {shift} {expected[1]}")
            checked += 1
        if reset_at is not None and number == reset_at:
            dut.rst_n.value = 0
            in_reset = 3
            pending = deque([None] * (latency - 1))
        elif in_reset:
            in_reset -= 1
            if in_reset == 0:
                dut.rst_n.value = 1
        drive = valid and not in_reset
        dut.in_valid.value = 1 if drive else 0
        dut.in_value.value = value
        dut.in_tag.value = tag
        pending.append((value, tag) if drive else None)
    return checked


def tagged(values, rng, fill=1.0):
    beats = []
    for value in values:
        while rng.random() > fill:
            beats.append((0, rng.getrandbits(32), rng.getrandbits(TAG_WIDTH)))
        beats.append((1, value, rng.getrandbits(TAG_WIDTH)))
    return beats


async def start(dut):
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start()
    await reset(dut)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def table_matches_generator(dut):
    """The committed table equals the spec's rounding of every entry."""
    sys.path.insert(0, str(HERE.parents[3] / "scripts"))
    import gen_rsqrt_table
    for index, y0 in SEED.items():
        assert gen_rsqrt_table.seed(index) == y0, f"entry {index}"
    text = (HERE.parents[3] / "rtl" / "common" / "ovf_rsqrt_table.vh").read_text()
    assert text == gen_rsqrt_table.render(), "ovf_rsqrt_table.vh is out of date"


@cocotb.test()
async def edge_cases(dut):
    await start(dut)
    rng = random.Random(11)
    checked = await stream(dut, tagged(edge_values(), rng))
    dut._log.info("%d edge values checked", checked)


@cocotb.test()
async def every_mantissa(dut):
    """Every normalized M (V from 2^14 to 2^16 - 1), back to back."""
    await start(dut)
    rng = random.Random(12)
    checked = await stream(dut, tagged(range(1 << 14, 1 << 16), rng))
    assert checked == (1 << 16) - (1 << 14)


@cocotb.test()
async def random_values(dut):
    """Random values of every magnitude with bubbles, and the error bound."""
    await start(dut)
    rng = random.Random(13)
    values = [rng.getrandbits(rng.randint(1, 32)) for _ in range(20000)]
    checked = await stream(dut, tagged(values, rng, fill=0.8))
    assert checked == len(values)
    worst = 0.0
    for value in values:
        if value:
            mant, shift = reference(value)
            worst = max(worst, abs(mant * 2.0 ** -(15 + shift) * math.sqrt(value) - 1.0))
    dut._log.info("worst relative error %.3g", worst)
    assert worst < REL_ERROR_MAX


@cocotb.test()
async def reset_mid_stream(dut):
    """A reset drops every result in flight, and the first input after it works."""
    await start(dut)
    rng = random.Random(14)
    values = [rng.getrandbits(32) for _ in range(60)]
    beats = tagged(values, rng)
    checked = await stream(dut, beats, reset_at=20)
    assert checked > 0


@cocotb.test()
async def relative_error_exhaustive(dut):
    """Model check over every M: the error bound holds for every input."""
    worst = 0.0
    for norm in range(1 << 14, 1 << 16):
        mant, shift = reference(norm)
        worst = max(worst, abs(mant * 2.0 ** -(15 + shift) * math.sqrt(norm) - 1.0))
    dut._log.info("worst relative error over every M %.3g", worst)
    assert worst < REL_ERROR_MAX


# ============================================================================
# pytest entry point
# ============================================================================
def test_rsqrt():
    from ovf_build import REPO, TEST_SIZE, run_cocotb
    run_cocotb(
        toplevel="ovf_rsqrt",
        filelists=["rtl/common/common.f"],
        test_module="test_rsqrt",
        build_name="common/rsqrt",
        parameters=dict(TEST_SIZE, TAG_WIDTH=TAG_WIDTH),
        extra_sources=[REPO / "dv/sva/ovf_rsqrt_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        test_dir=HERE,
    )
