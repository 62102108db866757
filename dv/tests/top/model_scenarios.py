#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# model_scenarios.py: pulse scenarios through the reference model alone
# ----------------------------------------------------------------------------
"""Print the reported point and accuracy verdict of every scenario pulse.

Each pulse scenario of test_top.py, test_top_detect.py and test_top_rules.py
is fed to the reference model from the recipe its bench runs
(ovf_top_scenarios.py and PULSE_RULES of test_top_rules.py), with the same
packets, drops, sequence numbers, commits and model seed, without the RTL.
Because the records and triggers of the block equal the model's in every
scenario, the verdicts are those of the top-level test. For each judged
pulse the script prints the reported point (resolution, trial, time and
S/N), its DM error in trials and time error in samples, the ratio of its
S/N to the float64 optimum over the scenario's resolutions, and the first
model trigger that matches the pulse with the input round at which the model
raised it. The pulses of a test_top_rules.py scenario are also judged as
that test judges them (pulse_events and OWN_RULES): the triggers and the
records at or above THRESH.TRIG near the pulse, whether all of them lie
within one trial and one sample (accuracy), and the scenario's own rule.
Give scenario names to run only some (test_ prefix optional), -j for
parallel runs, and --points to list the points near every pulse that is off.
"""
import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parents[1] / "model", HERE.parents[1] / "bfm"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import numpy as np                                                       # noqa: E402

import ovf_detect_scenarios as scenarios                                 # noqa: E402
import ovf_top_scenarios as recipes                                      # noqa: E402
import test_top_rules as rules                                           # noqa: E402
from ovf_top_bench import (LINK_DELAY, Bench, completing_round,        # noqa: E402
                           event_near, pulse_matches, reported_point)
from ovfmodel import search                                              # noqa: E402
from ovfmodel.consts import TEST_SIZE                                    # noqa: E402
from ovfmodel.frontend import Config                                     # noqa: E402
from ovfmodel.top import TopModel                                        # noqa: E402

N_BEAM = TEST_SIZE.n_beam
TRIGGER_BOUND_ROUNDS = 64
RECIPES = {**recipes.RECIPES, **{name: rule.recipe for name, rule in rules.PULSE_RULES.items()}}


# ============================================================================
# Model feed
# ============================================================================
class ModelFeed:
    """The model side of Bench: packets and commits in input order."""

    def __init__(self, seed):
        self.model = TopModel(TEST_SIZE, Config(), seed)
        self.raised = []           # input round at which each model trigger appeared

    def commit(self, config):
        self.model.commit(config)

    def send(self, data, first_seq=0, drop=(), rounds=None, seq_of=None):
        rounds = range(data.shape[0]) if rounds is None else rounds
        for index in rounds:
            seq = seq_of(index) if seq_of else first_seq + index
            for beam in range(N_BEAM):
                if (index, beam) not in drop:
                    self.model.packet(beam, seq, data[index, beam])
            self.raised += [index] * (len(self.model.triggers) - len(self.raised))

    def check_accuracy(self, pulses, trial_scale, slack=48, until=None):
        return Bench.check_accuracy(self, pulses, trial_scale, slack, until)


# ============================================================================
# Scenarios
# ============================================================================
class Scenario:
    """A finished model run of one recipe."""

    def __init__(self, name):
        self.recipe = recipe = RECIPES[name]()
        self.feed = ModelFeed(recipe.seed)
        recipes.feed(self.feed, recipe)
        self.plan = recipe.plan
        self.data = recipe.data
        self.pulses = recipe.pulses
        self.trial_scale = recipe.trial_scale
        self.resolutions = recipe.resolutions
        self.slack = recipe.slack
        self.grid = name in recipes.GRIDS
        self.until = recipe.until or {}
        self.rule = rules.PULSE_RULES.get(name)


# ============================================================================
# Scoring
# ============================================================================
def first_trigger(scenario, pulse):
    """(trigger, latency in input rounds) of the first matching model trigger."""
    feed = scenario.feed
    for trigger, rnd in zip(feed.model.triggers, feed.raised):
        if pulse_matches(trigger, pulse, scenario.trial_scale):
            return trigger, rnd - completing_round(pulse, trigger.res)
    return None, None


def score(scenario):
    """One row per judged pulse, and the pulses the test counts as off."""
    model = scenario.feed.model
    resolutions = scenarios.resolution_list(scenario.resolutions)
    if scenario.grid:
        graded = scenarios.score_pulses(model.records, scenario.data, scenario.plan,
                                        scenario.pulses, scenario.resolutions)
        points = [row["record"] for row in graded]
        off = {id(row["pulse"]) for row in graded if not row["position"]}
        optima = [row["optimum"] for row in graded]
    else:
        wrong = scenario.feed.check_accuracy(scenario.pulses, scenario.trial_scale,
                                             scenario.slack, scenario.until or None)
        off = {id(pulse) for pulse, _ in wrong}
        limits = [scenario.until.get(id(pulse)) for pulse in scenario.pulses]
        points = [reported_point(model, pulse, scenario.trial_scale, scenario.slack, limit)
                  for pulse, limit in zip(scenario.pulses, limits)]
        optima = [search.pulse_optimum(scenario.data[:limit], scenario.plan, pulse,
                                       resolutions)[0]
                  for pulse, limit in zip(scenario.pulses, limits)]
    rows = []
    for pulse, point, optimum in zip(scenario.pulses, points, optima):
        row = {"pulse": pulse, "point": point, "optimum": optimum, "off": id(pulse) in off}
        if point is not None:
            step = 1 << point.res
            row["trial_error"] = point.trial - pulse.dm_delay / step / scenario.trial_scale
            row["time_error"] = (point.time - completing_round(pulse, point.res)) / step
            row["ratio"] = point.snr / 256.0 / optimum if optimum > 0 else 0.0
        row["trigger"], row["latency"] = first_trigger(scenario, pulse)
        rows.append(row)
    if scenario.rule is not None:
        judge_rules(scenario, rows)
    return rows


def judge_rules(scenario, rows):
    """The verdicts of the scenario's test_top_rules.py test on each row.

    A pulse is off when a trigger or a counted record near it lies outside one
    trial and one sample (accuracy) or when it fails the scenario's own rule.
    """
    rule = scenario.rule
    model = scenario.feed.model
    judged = rules.pulse_events(model.triggers, model.records, scenario.pulses,
                                scenario.trial_scale, rule.half, rule.trig)
    failed, _ = rules.OWN_RULES[rule.rule]
    for row, events in zip(rows, judged):
        row["events"] = events
        row["rule"] = failed(events)
        row["rule_name"] = rule.rule
        row["off"] = row["rule"] or not events.placed


def nearby_points(scenario, row):
    """Points of the pulse's beam and time within the delay span it could link."""
    pulse = row["pulse"]
    return [point for point in scenario.feed.model.trace.points
            if event_near(point, pulse, scenario.slack)
            and abs((point.trial << point.res) * scenario.trial_scale - pulse.dm_delay)
            <= 2 * LINK_DELAY]


def run(name, points=False):
    start = time.time()
    scenario = Scenario(name)
    rows = score(scenario)
    for row in rows:
        row["points"] = nearby_points(scenario, row) if points and row["off"] else []
    return name, scenario.trial_scale, rows, time.time() - start


# ============================================================================
# Report
# ============================================================================
def pulse_text(row, trial_scale):
    pulse, point = row["pulse"], row["point"]
    text = (f"b{pulse.beam} delay {pulse.dm_delay:6.1f} width {pulse.width:4.1f} "
            f"end {pulse.t_end:7.2f}")
    if point is None:
        return text + "  no record or trigger"
    kind = "record" if hasattr(point, "members") else "trigger"
    text += (f"  {kind} x{1 << point.res:<2d} trial {point.trial:3d} ({row['trial_error']:+5.2f})"
             f" time {point.time:5d} ({row['time_error']:+5.2f}) S/N {point.snr / 256:5.2f}"
             f" ratio {row['ratio']:.2f}")
    if row["trigger"] is None:
        text += "  no matching trigger"
    else:
        text += f"  trigger +{row['latency']}"
    if "events" in row:
        events = row["events"]
        misses = [name for name, missed in (("accuracy", not events.placed),
                                            ("own rule", row["rule"])) if missed]
        text += (f"  [{len(events.triggers)} triggers, {len(events.records)} records"
                 + (f", {' and '.join(misses)} missed" if misses else "") + "]")
    return text + ("  OFF" if row["off"] else "")


def report(name, trial_scale, rows, wall):
    tolerance = max(1.0, 1.0 / trial_scale)
    print(f"{name} ({wall:.0f} s, one trial = {trial_scale:.3f} base samples of delay, "
          f"DM tolerance {tolerance:.2f} trials)")
    for row in rows:
        print("  " + pulse_text(row, trial_scale))
        for point in row["points"]:
            print(f"      point x{1 << point.res:<2d} round {point.rnd:5d} trial {point.trial:3d} "
                  f"run {point.run_lo:3d}-{point.run_hi:<3d} width {point.width:2d} S/N {point.snr / 256:5.2f}")
    if not rows:
        print("  no pulse judged")
        return
    ratios = np.array([row.get("ratio", 0.0) for row in rows])
    off = sum(row["off"] for row in rows)
    untriggered = sum(row["trigger"] is None for row in rows)
    late = sum(row["latency"] is not None and row["latency"] > TRIGGER_BOUND_ROUNDS
               for row in rows)
    if "events" in rows[0]:
        rule = sum(row["rule"] for row in rows)
        wrong = sum(not row["events"].placed for row in rows)
        print(f"  {rule} of {len(rows)} fail the own rule ({rows[0]['rule_name']}), {wrong} "
              f"have a trigger or record outside one trial and one sample, {off} off")
    else:
        print(f"  {off} of {len(rows)} off by more than one trial or one sample")
    print(f"  {untriggered} without a matching trigger, {late} later than "
          f"{TRIGGER_BOUND_ROUNDS} input rounds, ratio mean {ratios.mean():.3f} "
          f"lowest {ratios.min():.3f}")


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("names", nargs="*", help="scenarios, every short one when none")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--long", action="store_true", help="add the sensitivity grids")
    parser.add_argument("--points", action="store_true", help="list points near pulses off")
    args = parser.parse_args(argv)
    names = [n if n.startswith("test_") else "test_" + n for n in args.names]
    if not names:
        names = [n for n in RECIPES if args.long or n not in recipes.GRIDS]
    unknown = [n for n in names if n not in RECIPES]
    if unknown:
        parser.error(f"unknown scenarios {unknown}, known {sorted(RECIPES)}")
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for result in pool.map(run, names, [args.points] * len(names)):
            report(*result)


if __name__ == "__main__":
    main(sys.argv[1:])
