# ----------------------------------------------------------------------------
# ovf_bfm_util.py: signal access and cycle counting helpers
# ----------------------------------------------------------------------------
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

CLOCK_PS = 1667


def value(signal):
    """Integer value of a signal; X or Z raise."""
    return int(signal.value)


def cycle():
    """Clock cycles since time zero."""
    return int(get_sim_time("ps")) // CLOCK_PS


async def wait_cycles(count):
    """Let count clock periods pass without waking Python on each edge."""
    if count > 0:
        await Timer(count * CLOCK_PS, unit="ps")


async def wait_until_cycle(target):
    await wait_cycles(target - cycle())
