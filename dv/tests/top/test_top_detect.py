# ----------------------------------------------------------------------------
# test_top_detect.py: top-level detection target tests
# ----------------------------------------------------------------------------
import sys
import time
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ovf_top_bench import (LIGHT_ROUND_CYCLES, Bench, config_for, event_near,  # noqa: E402
                           grid_scenario, noise_rounds, q88)
from ovfmodel import search                                                  # noqa: E402
from ovfmodel.consts import TEST_SIZE                                        # noqa: E402
from ovfmodel.plan import compile_plan                                       # noqa: E402

MID_ROUND_CYCLES = 1600


def log_time(dut, name, start):
    dut._log.info("%s took %.1f s of wall time", name, time.time() - start)


# ============================================================================
# Sensitivity and false events
# ============================================================================
@cocotb.test()
async def test_sensitivity_grid(dut):
    """Reported S/N against the float64 optimum over DM, width and arrival phase."""
    start = time.time()
    bench = Bench(dut, seed=31)
    await bench.start()
    plan, pulses, kinds, data = grid_scenario()
    await bench.setup_dma()
    await bench.commit(config_for(plan, resolutions=0x1))
    await bench.send(data, period=LIGHT_ROUND_CYCLES)
    await bench.drain()
    bench.check_jobs()
    bench.check_triggers()
    bench.check_records()

    ratios, misses = [], []
    for pulse, kind in zip(pulses, kinds):
        found = [r for r in bench.model.records if event_near(r, pulse)]
        best = max((r.snr for r in found), default=0) / 256.0
        ratio = best / pulse.optimum
        ratios.append(ratio)
        dut._log.info("%-11s beam %d delay %6.1f width %4.1f phase %.2f optimum %5.1f "
                      "reported %5.1f ratio %.2f", kind, pulse.beam, pulse.dm_delay,
                      pulse.width, pulse.t_end % 1.0, pulse.optimum, best, ratio)
        if ratio < 0.75:
            misses.append((kind, pulse.dm_delay, pulse.width, round(ratio, 2)))
    mean = float(np.mean(ratios))
    dut._log.info("mean ratio %.3f over %d pulses, %d below 0.75", mean, len(ratios),
                  len(misses))
    for miss in misses:
        dut._log.warning("below 75%% of the optimum: %s", miss)
    log_time(dut, "sensitivity grid", start)
    assert mean >= 0.90, f"mean S/N ratio {mean:.3f} below 0.90"
    assert not misses, f"{len(misses)} pulses below 75% of the optimum"


FALSE_TARGET = 100
FALSE_FIRST_ROUND = 400
DM_RANGES = ((0, 16), (16, 64), (64, 1 << 16))


def _by_range(records):
    counts = [0] * len(DM_RANGES)
    for record in records:
        delay = record.trial << record.res
        for index, (low, high) in enumerate(DM_RANGES):
            if low <= delay < high:
                counts[index] += 1
    return counts


@cocotb.test()
async def test_false_alarm_rate(dut):
    """Pure Gaussian noise at the threshold where the float64 search expects 100 events."""
    start = time.time()
    bench = Bench(dut, seed=21)
    await bench.start()
    plan = compile_plan()
    data = noise_rounds(1200, plan.freqs, seed=21)
    config = config_for(plan, resolutions=0x3)
    planes = {res: search.snr_planes(data, plan.delays, res, FALSE_FIRST_ROUND)
              for res in (0, 1)}
    threshold = search.threshold_for(planes, config, TEST_SIZE.n_beam, FALSE_TARGET, low=2.5)
    expected = search.count_events(search.crossings(planes, threshold), config,
                                   TEST_SIZE.n_beam)
    config = config_for(plan, resolutions=0x3, cand=threshold, trig=threshold)
    await bench.setup_dma()
    await bench.commit(config)
    await bench.send(data, period=MID_ROUND_CYCLES)
    await bench.drain()
    bench.check_jobs()
    bench.check_triggers()
    bench.check_records()

    observed = [r for r in bench.model.records if r.time >= FALSE_FIRST_ROUND]
    expected_split, observed_split = _by_range(expected), _by_range(observed)
    dut._log.info("threshold %.3f (Q8.8 %d): float64 search expects %d events %s by DM range, "
                  "block reports %d %s", threshold, q88(threshold), len(expected),
                  expected_split, len(observed), observed_split)
    log_time(dut, "false alarm rate", start)
    assert len(expected) / 2 <= len(observed) <= 2 * len(expected), \
        f"{len(observed)} events, float64 search expects {len(expected)}"
    for (low, high), want, got in zip(DM_RANGES, expected_split, observed_split):
        if want >= 10:
            assert want / 2 <= got <= 2 * want, \
                f"delays {low} to {high}: {got} events, float64 search expects {want}"
