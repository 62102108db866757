# ----------------------------------------------------------------------------
# test_top_detect.py: top-level detection target tests
# ----------------------------------------------------------------------------
import sys
import time
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ovf_top_bench import Bench, config_for, noise_rounds, q88               # noqa: E402
import ovf_detect_scenarios as scenarios                                     # noqa: E402
import ovf_top_scenarios as recipes                                          # noqa: E402
from ovfmodel import search                                                  # noqa: E402
from ovfmodel.consts import TEST_SIZE                                        # noqa: E402
from ovfmodel.detect import Record                                           # noqa: E402
from ovfmodel.plan import compile_plan                                       # noqa: E402

MID_ROUND_CYCLES = 1600


def log_time(dut, name, start):
    dut._log.info("%s took %.1f s of wall time", name, time.time() - start)


def written_records(bench):
    return [Record.from_words(words) for _, words, _ in bench.axi.bursts]


# ============================================================================
# Sensitivity
# ============================================================================
async def run_grid(dut, name, recipe):
    """Run the grid recipe and check the detection targets."""
    start = time.time()
    plan, pulses, kinds, data = recipe.plan, recipe.pulses, recipe.kinds, recipe.data
    resolutions, trial_scale = recipe.resolutions, recipe.trial_scale
    bench = await recipes.run(dut, recipe)

    # figures from the records the block wrote
    rows = scenarios.score_pulses(written_records(bench), data, plan, pulses, resolutions)
    late = await bench.check_pulses(pulses, trial_scale)
    for row, kind in zip(rows, kinds):
        dut._log.info("%-11s %s%s%s", kind, scenarios.describe(row, trial_scale),
                      "" if row["position"] else "  POSITION",
                      "  NO TRIGGER" if row["pulse"] in late else "")
    ratios = np.array([row["ratio"] for row in rows])
    weak = [row for row in rows if row["ratio"] < 0.75]
    misplaced = [row for row in rows if not row["position"]]
    dut._log.info("%s: mean ratio %.3f, lowest %.3f, %d of %d below 0.75, %d misplaced, "
                  "%d without a matching trigger in time, largest trigger latency %.1f "
                  "spectra; template ratio mean %.3f (information)", name, ratios.mean(),
                  ratios.min(), len(weak), len(rows), len(misplaced), len(late),
                  max(bench.latencies, default=0.0),
                  np.mean([row["template_ratio"] for row in rows]))
    for row in weak:
        dut._log.warning("below 75%% of the optimum: %s", scenarios.describe(row, trial_scale))
    log_time(dut, name, start)

    bench.check_jobs()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    await bench.check_trigger_latency()
    bench.check_records()
    assert not breaches, f"{len(breaches)} crossings of THRESH.TRIG without their trigger in " \
                         f"time, first {breaches[0]}"
    assert ratios.mean() >= 0.90, f"mean S/N ratio {ratios.mean():.3f} below 0.90"
    assert not weak, f"{len(weak)} pulses below 75% of the optimum"
    assert not misplaced, f"{len(misplaced)} pulses reported outside one trial and one sample"
    assert not late, f"{len(late)} pulses without a matching trigger within the bound"


@cocotb.test()
async def test_sensitivity_grid(dut):
    """Reported S/N against the float64 optimum over DM, width and phase, narrow pulses first."""
    await run_grid(dut, "sensitivity grid", recipes.sensitivity_grid())


@cocotb.test()
async def test_sensitivity_grid_shuffled(dut):
    """The same grid with the pulse order shuffled, so that wide pulses also come first."""
    await run_grid(dut, "shuffled sensitivity grid", recipes.sensitivity_grid_shuffled())


# ============================================================================
# False events
# ============================================================================
FALSE_TARGET = 100
FALSE_ROUNDS = 1200
FALSE_FIRST_ROUND = 400
FALSE_RESOLUTIONS = 0x3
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
    data = noise_rounds(FALSE_ROUNDS, plan.freqs, seed=21)
    config = config_for(plan, resolutions=FALSE_RESOLUTIONS)
    planes = {res: search.snr_planes(data, plan.delays, res, FALSE_FIRST_ROUND)
              for res in scenarios.resolution_list(FALSE_RESOLUTIONS)}
    threshold = search.threshold_for(planes, config, TEST_SIZE.n_beam, FALSE_TARGET, low=2.5)
    expected = search.count_events(search.crossings(planes, threshold), config,
                                   TEST_SIZE.n_beam)
    config = config_for(plan, resolutions=FALSE_RESOLUTIONS, cand=threshold, trig=threshold)
    await bench.setup_dma()
    await bench.commit(config)
    await bench.send(data, period=MID_ROUND_CYCLES)
    await bench.drain()

    observed = [r for r in written_records(bench) if r.time >= FALSE_FIRST_ROUND]
    expected_split, observed_split = _by_range(expected), _by_range(observed)
    dut._log.info("threshold %.3f (Q8.8 %d): float64 search expects %d events %s by DM range, "
                  "block reports %d %s", threshold, q88(threshold), len(expected),
                  expected_split, len(observed), observed_split)
    log_time(dut, "false alarm rate", start)

    bench.check_jobs()
    await bench.check_crossings()
    bench.check_triggers()
    await bench.check_trigger_latency()
    bench.check_records()
    assert len(expected) / 2 <= len(observed) <= 2 * len(expected), \
        f"{len(observed)} events, float64 search expects {len(expected)}"
    for (low, high), want, got in zip(DM_RANGES, expected_split, observed_split):
        if want >= 10:
            assert want / 2 <= got <= 2 * want, \
                f"delays {low} to {high}: {got} events, float64 search expects {want}"
