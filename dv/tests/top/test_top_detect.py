# ----------------------------------------------------------------------------
# test_top_detect.py: top-level detection target tests
# ----------------------------------------------------------------------------
import sys
import time
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ovf_top_bench import (TRIGGER_BOUND_ROUNDS, Bench, config_for,        # noqa: E402
                           noise_rounds, q88)
import ovf_detect_scenarios as scenarios                                     # noqa: E402
import ovf_top_scenarios as recipes                                          # noqa: E402
from ovfmodel import search                                                  # noqa: E402
from ovfmodel.consts import TEST_SIZE                                        # noqa: E402
from ovfmodel.detect import Record                                           # noqa: E402
from ovfmodel.plan import compile_plan                                       # noqa: E402
from test_top import check_targets, watchdog                                 # noqa: E402

MID_ROUND_CYCLES = 1600
INGEST_COUNTERS = ("SPECTRA", "ROUNDS", "GAP_FILLED", "LATE", "RESYNC", "LOST", "BAD_PACKET",
                   "DISABLED")
CLUSTER_COUNTERS = ("POINTS", "CLUSTERS", "EARLY_CLOSE", "TRIGGERS")


def log_time(dut, name, start):
    dut._log.info("%s took %.1f s of wall time", name, time.time() - start)


def written_records(bench):
    return [Record.from_words(words) for _, words, _ in bench.axi.bursts]


async def check_counters(bench):
    """Counters equal the model's, with every closed record written and none dropped."""
    model = bench.model
    expected = {f"CNT_{name}": model.ingest.counts[name] for name in INGEST_COUNTERS}
    expected.update({f"CNT_{name}": model.clusterer.counts[name] for name in CLUSTER_COUNTERS})
    expected.update({"CNT_JOBS": sum(1 for job in model.trace.jobs if job.beams),
                     "CNT_RECORDS": len(model.records), "CNT_DROPPED": 0, "CNT_AXI_ERR": 0,
                     "CNT_PLAN_ERR": 0})
    observed = {name: await bench.read_counter(name) for name in expected}
    bench.dut._log.info("counters %s, CNT_STALL %d", observed, bench.stalls)
    differ = {name: (observed[name], expected[name]) for name in expected
              if observed[name] != expected[name]}
    assert not differ, f"counters differ from the model as (block, model): {differ}"


# ============================================================================
# Sensitivity
# ============================================================================
async def run_grid(dut, testcase, name, recipe):
    """Run the grid recipe, compare it with the model, then check the detection targets."""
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
    errors, overdue = await bench.crossing_breaches()
    bench.check_triggers()
    await bench.check_trigger_latency()
    bench.check_records()
    await check_counters(bench)
    assert not errors, f"{len(errors)} crossings of THRESH.TRIG that differ from the model or " \
                       f"lack the model's trigger, first {errors[0]}"

    # detection targets
    low = ratios.mean() < 0.90 or weak

    # A pulse reported off in DM or time has no matching trigger either, so only the
    # pulses reported in place count against the trigger target.
    unplaced = {id(row["pulse"]) for row in misplaced}
    untriggered = [pulse for pulse in late if id(pulse) not in unplaced]
    check_targets(dut, bench, testcase, {
        "invariant": f"{len(overdue)} crossings of THRESH.TRIG with their trigger later than "
                     f"{TRIGGER_BOUND_ROUNDS} spectra, first {overdue[0]}" if overdue else None,
        "sensitivity": f"mean S/N ratio {ratios.mean():.3f}, {len(weak)} pulses below 75% of "
                       f"the optimum" if low else None,
        "accuracy": f"{len(misplaced)} of {len(rows)} pulses reported outside one trial and "
                    f"one sample, {len(late) - len(untriggered)} of them without a matching "
                    f"trigger" if misplaced else None,
        "trigger": f"{len(untriggered)} of {len(rows)} pulses reported in place without a "
                   f"matching trigger within the bound" if untriggered else None})


@cocotb.test(**watchdog("test_sensitivity_grid"))
async def test_sensitivity_grid(dut):
    """Reported S/N against the float64 optimum over DM, width and phase, narrow pulses first."""
    await run_grid(dut, "test_sensitivity_grid", "sensitivity grid", recipes.sensitivity_grid())


@cocotb.test(**watchdog("test_sensitivity_grid_shuffled"))
async def test_sensitivity_grid_shuffled(dut):
    """The same grid with the pulse order shuffled, so that wide pulses also come first."""
    await run_grid(dut, "test_sensitivity_grid_shuffled", "shuffled sensitivity grid",
                   recipes.sensitivity_grid_shuffled())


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


@cocotb.test(**watchdog("test_false_alarm_rate"))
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
