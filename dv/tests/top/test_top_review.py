# ----------------------------------------------------------------------------
# test_top_review.py: open review findings shown at the ports
# ----------------------------------------------------------------------------
import sys
import time
from pathlib import Path

import pytest
import cocotb

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "common"))
import ovf_top_scenarios as recipes                                          # noqa: E402
from ovf_top_bench import LIGHT_ROUND_CYCLES, config_for, noise_rounds       # noqa: E402
from ovf_bfm_util import CLOCK_PS                                           # noqa: E402
from ovf_build import build_dir_of, run_sim                                   # noqa: E402
from ovf_top_build import (BUILD_NAME, build_top_unless_built, scenario_pool,  # noqa: E402
                           selected)
from ovfmodel.detect import FLAG_EARLY, Record                              # noqa: E402
from ovfmodel.plan import compile_plan                                      # noqa: E402
from ovfmodel.stimulus import Pulse                                         # noqa: E402

# Simulated cycles of each scenario, with its plan writes
RUN_CYCLES = {
    "test_early_close_in_pulse": 520_000,
}


def watchdog(testcase):
    """Cycle watchdog: the scenario fails once it runs past twice its simulated length."""
    return {"timeout_time": 2 * RUN_CYCLES[testcase] * CLOCK_PS // 1_000_000,
            "timeout_unit": "us"}


def assert_invariant(breaches):
    assert not breaches, f"{len(breaches)} crossings of THRESH.TRIG without their trigger in " \
                         f"time, first {breaches[0]}"


def assert_input_rate(bench):
    stalled = bench.input_rate_failure()
    assert not stalled, stalled


def written_records(bench):
    return [Record.from_words(words) for _, words, _ in bench.axi.bursts]


# ============================================================================
# Full cluster table in the middle of a pulse
# ============================================================================
# A bright pulse at a high DM in beam 0 opens its cluster first. Narrow pulses in four
# low-DM lanes of the same beam then open eight clusters, four ending before the pulse
# and four after it, so that the last of them closes the pulse's cluster early while the
# rest of the pulse still crosses THRESH.TRIG. Every cluster of the pulse lies above
# EARLY_FLOOR in base trials and every lane cluster below it.
EARLY_SEED = 8
EARLY_END = 260
EARLY_PULSE = (110.0, 4.0, 25.0)        # delay, width, S/N
EARLY_LANES = (4.0, 22.0, 40.0, 58.0)
EARLY_WAVES = (-4, 14)                   # lane pulse ends after EARLY_END
EARLY_LANE_SNR = 12.0
EARLY_FLOOR = 70
EARLY_ROUNDS = EARLY_END + 70


def early_close_in_pulse():
    plan = compile_plan()
    delay, width, snr = EARLY_PULSE
    pulse = Pulse(0, delay, width, EARLY_END + 0.5, snr)
    lanes = [Pulse(0, lane, 1.0, EARLY_END + wave + 0.5, EARLY_LANE_SNR)
             for wave in EARLY_WAVES for lane in EARLY_LANES]
    data = noise_rounds(EARLY_ROUNDS, plan.freqs, [pulse] + lanes, seed=EARLY_SEED)
    steps = [recipes.Commit(config_for(plan, resolutions=0x1)),
             recipes.Send()]
    return recipes.Recipe(EARLY_SEED, plan, data, [pulse], recipes.FULL_SCALE, 0x1, steps,
                          period=LIGHT_ROUND_CYCLES, injected=[pulse] + lanes)


def in_early_pulse(event):
    return event["beam"] == 0 and event["trial"] << event["res"] >= EARLY_FLOOR


@cocotb.test(**watchdog("test_early_close_in_pulse"))
async def test_early_close_in_pulse(dut):
    """A full cluster table closes a pulse's cluster early, and the pulse is reported twice."""
    start = time.time()
    recipe = early_close_in_pulse()
    bench = await recipes.run(dut, recipe)
    bench.check_jobs()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    bench.check_records()
    counts = bench.model.clusterer.counts
    early = await bench.read_counter("CNT_EARLY_CLOSE")
    triggers = [t for t in bench.triggers.events if in_early_pulse(t)]
    records = [r for r in written_records(bench)
               if r.beam == 0 and r.delay_max >= EARLY_FLOOR]
    for event in triggers:
        dut._log.info("trigger of the pulse at cycle %d: %s", event["cycle"], event)
    for record in records:
        dut._log.info("record of the pulse: %s", record)
    dut._log.info("%d early closes (model %d), %d clusters, CNT_STALL %d, %.1f s of wall time",
                  early, counts["EARLY_CLOSE"], counts["CLUSTERS"], bench.stalls,
                  time.time() - start)
    assert early == counts["EARLY_CLOSE"], f"CNT_EARLY_CLOSE {early}, model " \
                                           f"{counts['EARLY_CLOSE']}"
    assert_input_rate(bench)
    assert_invariant(breaches)
    assert any(r.flags & FLAG_EARLY for r in records), \
        "the lanes did not fill the table while the pulse's cluster was open"
    assert len(triggers) == 1 and len(records) == 1, \
        f"FR-8: the pulse gave {len(triggers)} triggers and {len(records)} records"


# ============================================================================
# pytest entries
# ============================================================================
# Scenarios that show an open finding of the design review, by finding
FINDINGS = {
    "test_early_close_in_pulse": ("FR-8", "a full cluster table closes the pulse's cluster "
                                          "early, and the rest of the pulse opens a second "
                                          "cluster, so the pulse gives two triggers and two "
                                          "records"),
}


class FindingShown(AssertionError):
    """The scenario ran to its end and failed only on its finding's check."""


def _run_scenario(testcase):
    """Run one scenario in its own simulator process; return (failure, wall time).

    Only a failure of the check named after the finding is a FindingShown. A failed
    model comparison or scenario check, a dead simulator or the cycle watchdog gives a
    RuntimeError, which no expected-failure mark excuses.
    """
    finding = FINDINGS[testcase][0]
    run_dir = build_dir_of(BUILD_NAME) / "runs" / testcase
    log = run_dir / "sim.log"
    start = time.time()
    total = failed = 0
    try:
        total, failed = run_sim("ovf_top", ["test_top_review"], BUILD_NAME, testcase=testcase,
                                test_dir=HERE, run_dir=run_dir, log_file=log)
        kind = None if total and not failed else RuntimeError
        message = f"{testcase}: {failed} of {total} cocotb tests failed"
    except BaseException as error:      # the runner exits when the simulator dies
        kind, message = RuntimeError, f"{testcase}: simulator run ended with {error!r}"
    wall = time.time() - start
    if kind is None:
        return None, wall
    text = log.read_text(errors="replace") if log.exists() else ""
    if total == 1 and failed == 1 and f"AssertionError: {finding}:" in text \
            and "SimTimeoutError" not in text:
        kind = FindingShown
    tail = "\n".join(text.splitlines()[-40:])
    return kind(f"{message} after {wall:.0f} s, log {log}\n{tail}"), wall


@pytest.fixture(scope="module")
def review_runs(request):
    """Run the selected scenarios in parallel on the top build of test_top.py."""
    build_top_unless_built(request)
    with scenario_pool() as pool:
        yield {name: pool.submit(_run_scenario, name) for name in selected(request, "testcase")}


def review_param(testcase):
    finding, reason = FINDINGS[testcase]
    mark = pytest.mark.xfail(reason=f"{finding}: {reason}", strict=True, raises=FindingShown)
    return pytest.param(testcase, marks=[mark], id=testcase)


@pytest.mark.parametrize("testcase", [review_param(name) for name in FINDINGS])
def test_review_finding(review_runs, testcase):
    failure, wall = review_runs[testcase].result()
    print(f"{testcase}: {wall:.1f} s of wall time")
    if failure is not None:
        raise failure
