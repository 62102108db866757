# ----------------------------------------------------------------------------
# test_top_rules.py: engine and clustering rules at the ports
# ----------------------------------------------------------------------------
import sys
import time
from collections import Counter
from dataclasses import replace
from functools import partial
from pathlib import Path
from typing import NamedTuple

import numpy as np
import pytest
import cocotb

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "common"))
import ovf_top_scenarios as recipes                                          # noqa: E402
from ovf_top_bench import (LIGHT_ROUND_CYCLES, N_BEAM, N_DM, ROUND_CYCLES,   # noqa: E402
                           SNR_ONE, TRIGGER_BOUND_ROUNDS, config_for, live_round,
                           noise_rounds, pulse_matches, q88)
from ovf_bfm_util import CLOCK_PS                                           # noqa: E402
from ovf_top_build import build_top_unless_built, scenario_pool, selected    # noqa: E402
from ovfmodel.consts import BOX_MAX, N_RES, R, TEST_SIZE                    # noqa: E402
from ovfmodel.detect import RES_LAG, Record                                 # noqa: E402
from ovfmodel.plan import (DST_FIFO, DST_RING, DST_TRIAL, KIND_ADD,         # noqa: E402
                           compile_plan, decode_entry, encode_add)
from ovfmodel.stimulus import Pulse                                         # noqa: E402
from test_top import check_targets, log_time, run_scenario, top_param       # noqa: E402
from test_top_detect import check_counters                                  # noqa: E402

# Simulated cycles of each scenario, with its plan writes
RUN_CYCLES = {
    "test_ring_read_after_write": 730_000,
    "test_one_record_per_pulse": 1_910_000,
    "test_wide_pulse_position": 900_000,
    "test_wide_pulses_x4": 2_740_000,
    "test_wide_pulses_x1_to_x8": 4_780_000,
    "test_bright_wide_pulses": 1_480_000,
    "test_bright_wide_pulses_x1_to_x8": 3_560_000,
    "test_wide_pulse_dm_bright": 1_710_000,
    "test_wide_pulse_dm_middle": 1_710_000,
}


def watchdog(testcase):
    """Cycle watchdog: the scenario fails once it runs past twice its simulated length."""
    return {"timeout_time": 2 * RUN_CYCLES[testcase] * CLOCK_PS // 1_000_000,
            "timeout_unit": "us"}


def written_records(bench):
    return [Record.from_words(words) for _, words, _ in bench.axi.bursts]


async def model_checks(bench):
    """Jobs first, then the comparisons with the model and the third invariant.

    Returns (failures, overdue). failures holds a message for each comparison that
    failed, gathered rather than raised, so that a scenario that fails on its own rule
    still logs how far the block agreed with the model. overdue holds the crossings of
    THRESH.TRIG whose trigger equals the model's but comes later than the bound.
    """
    bench.check_jobs()
    failures = []
    errors, overdue = await bench.crossing_breaches()
    if errors:
        failures.append(f"{len(errors)} crossings of THRESH.TRIG that differ from the model "
                        f"or lack the model's trigger, first {errors[0]}")
    for check in (bench.check_triggers, bench.check_records):
        try:
            check()
        except AssertionError as error:
            failures.append(str(error))
    return failures, overdue


def invariant_miss(overdue):
    if not overdue:
        return None
    return f"{len(overdue)} crossings of THRESH.TRIG with their trigger later than " \
           f"{TRIGGER_BOUND_ROUNDS} spectra, first {overdue[0]}"


# ============================================================================
# Ring read after a write of the same step
# ============================================================================
# One plan per level holds four readers, each rewritten to read, with LAG 0, the ring
# that an earlier ADD of its level writes in the same step, 12, 4, 2 and 1 entries
# before it. Every other field of the plan is the compiler's.
RAW_SEED = 33
RAW_LEVELS = (1, 2, 4)
RAW_DISTANCES = (12, 4, 2, 1)
RAW_SPAN = 150                  # rounds under each plan
RAW_TAIL = 60                   # rounds after the last plan's span
RAW_WATCH = (40, 30)            # first round of the trial window after a swap, rounds
RAW_PULSE_END = 100             # round after a swap at which beam 0's pulse ends
RAW_PULSE_DELAYS = (6.0, 13.0, 20.0, 27.0)
RAW_CAND = 3.0


def level_span(plan, level):
    return range(plan.level_end[level - 1] + 1, plan.level_end[level] + 1)


def same_step_cases(plan, level, distances):
    """(writer, reader) entry pairs of one level, one per distance, no entry in two pairs."""
    entries = [decode_entry(entry) for entry in plan.entries]
    span = level_span(plan, level)
    used, cases = set(), []
    for distance in distances:
        for writer in span:
            reader = writer + distance
            if reader not in span or {writer, reader} & used:
                continue
            if entries[writer]["kind"] == KIND_ADD and entries[writer]["dst"] == DST_RING \
                    and entries[reader]["kind"] == KIND_ADD:
                cases.append((writer, reader))
                used |= {writer, reader}
                break
        else:
            raise ValueError(f"level {level} has no ring writer {distance} entries before an ADD")
    return cases


def read_after_write(plan, cases):
    """The plan with each reader's delayed operand on its writer's ring at LAG 0."""
    entries = list(plan.entries)
    for writer, reader in cases:
        source, target = decode_entry(entries[writer]), decode_entry(entries[reader])
        entries[reader] = encode_add(target["pop"], target["dst"], source["wr_base"],
                                     source["wr_len"], 0, target["wr_base"], target["wr_len"])
    return replace(plan, entries=entries)


def trials_reached(plan):
    """Set of trials that depend on each entry, through the level FIFO and the rings."""
    entries = [decode_entry(entry) for entry in plan.entries]
    reached = [set() for _ in entries]
    starts = [0] + [end + 1 for end in plan.level_end[:-1]]
    levels = [range(start, end + 1) for start, end in zip(starts, plan.level_end)]
    readers = {}
    for index, entry in enumerate(entries):
        if entry["kind"] == KIND_ADD:
            readers.setdefault(entry["rd_base"], []).append(index)
    for number in range(len(levels) - 1, -1, -1):
        above = levels[number + 1] if number + 1 < len(levels) else range(0)
        taken, current = [], -1
        for index in above:
            current += entries[index]["pop"]
            taken.append(current)
        pushes = [index for index in levels[number] if entries[index]["dst"] == DST_FIFO]
        push_of = {index: order for order, index in enumerate(pushes)}

        # later entries first, so a reader of the same level is done before its writer
        for index in reversed(levels[number]):
            entry = entries[index]
            if entry["dst"] == DST_TRIAL:
                reached[index].add(entry["wr_base"])
            elif entry["dst"] == DST_FIFO:
                for consumer, value in zip(above, taken):
                    if value == push_of[index]:
                        reached[index] |= reached[consumer]
            elif entry["dst"] == DST_RING:
                for consumer in readers.get(entry["wr_base"], []):
                    if consumer > index:
                        reached[index] |= reached[consumer]
    return reached


def ring_read_after_write():
    base = compile_plan(max_delay=31)
    plans = []
    for level in RAW_LEVELS:
        cases = same_step_cases(base, level, RAW_DISTANCES)
        plans.append((level, cases, read_after_write(base, cases)))
    n_rounds = len(plans) * RAW_SPAN + RAW_TAIL
    pulses = [Pulse(beam, delay, 2.0, index * RAW_SPAN + RAW_PULSE_END + 7 * beam + 0.5, 20.0)
              for index in range(len(plans)) for beam, delay in enumerate(RAW_PULSE_DELAYS)]
    data = noise_rounds(n_rounds, base.freqs, pulses, seed=RAW_SEED)
    steps = []
    for index, (_, _, plan) in enumerate(plans):
        first = index * RAW_SPAN
        last = n_rounds if index == len(plans) - 1 else first + RAW_SPAN
        steps += [recipes.Commit(config_for(plan, resolutions=0x1, cand=RAW_CAND),
                                 wait=index == 0),
                  recipes.Watch(first + RAW_WATCH[0], RAW_WATCH[1]),
                  recipes.Send(range(first, last))]
    recipe = recipes.Recipe(RAW_SEED, base, data, pulses, recipes.SHORT_SCALE, 0x1, steps,
                            period=LIGHT_ROUND_CYCLES)
    return recipe, plans


def trial_differences(beats, model):
    """Complete trial blocks seen, by epoch, and every way they differ from the model."""
    expected = model.warm_trials()
    half = 1 << (TEST_SIZE.state_w - 1)
    blocks = {}
    for beat in beats:
        if beat["mark"]:
            continue
        key = (beat["beam"], beat["res"], beat["rnd"])
        raw = beat["value"]
        signed = raw - 2 * half if raw >= half else raw
        blocks.setdefault(key, {})[beat["trial"]] = (signed, beat["warm"], beat["epoch"])
    compared, wrong, flags = Counter(), [], []
    for key, trials in blocks.items():
        if len(trials) != N_DM:
            continue
        warm = all(flag for _, flag, _ in trials.values())
        epoch = next(iter(trials.values()))[2]
        if key not in expected:
            if warm:
                flags.append(f"block {key} warm, model not warm")
            continue
        if not warm:
            flags.append(f"block {key} not warm, model warm")
            continue
        compared[epoch] += 1
        for trial, (observed, _, _) in sorted(trials.items()):
            if observed != expected[key][trial]:
                wrong.append((epoch, key, trial, observed, int(expected[key][trial])))
    return compared, wrong, flags


@cocotb.test(**watchdog("test_ring_read_after_write"))
async def test_ring_read_after_write(dut):
    """A ring read returns a word that an earlier ADD of its level wrote in the same step."""
    start = time.time()
    recipe, plans = ring_read_after_write()
    bench = await recipes.run(dut, recipe)
    failures, overdue = await model_checks(bench)
    plan_errors = await bench.read_counter("CNT_PLAN_ERR")

    # trials of each plan against the model, by the case they depend on
    compared, wrong, flags = trial_differences(bench.trials.beats, bench.model)
    for epoch, (level, cases, plan) in enumerate(plans, start=1):
        reached = trials_reached(plan)
        readers = [reached[reader] for _, reader in cases]
        assert all(readers), f"level {level}: a rewritten reader reaches no trial"
        differ = {(key, trial) for number, key, trial, _, _ in wrong if number == epoch}
        blocks = compared[epoch]
        dut._log.info("level %d plan (epoch %d): %d warm blocks compared, %d trial values "
                      "differ from the model", level, epoch, blocks, len(differ))
        wrong_trials = {trial for _, trial in differ}
        for (writer, reader), trials in zip(cases, readers):
            alone = trials - set().union(*(r for r in readers if r is not trials))
            dut._log.info("  writer %d, reader %d (%d entries after it): %d trials depend on "
                          "it, %d of them differ, %d on it alone, %d of those differ", writer,
                          reader, reader - writer, len(trials), len(trials & wrong_trials),
                          len(alone), len(alone & wrong_trials))
        untouched = set(range(N_DM)) - set().union(*readers)
        dut._log.info("  %d trials depend on no rewritten reader, %d of them differ",
                      len(untouched), len(untouched & wrong_trials))
        assert blocks > 0, f"no warm trial block of the level-{level} plan was compared"
    for epoch, key, trial, observed, expected in wrong[:10]:
        dut._log.error("epoch %d block %s trial %d: %d, model %d", epoch, key, trial,
                       observed, expected)
    log_time(dut, "ring read after write", start)
    assert plan_errors == bench.model.engine.plan_errors == 0, \
        f"CNT_PLAN_ERR {plan_errors}, model {bench.model.engine.plan_errors}"
    assert not flags, f"{len(flags)} warm flags unlike the model, first {flags[0]}"
    if wrong:
        failures.insert(0, f"{len(wrong)} trial values differ from the model over "
                           f"{len({(e, k) for e, k, _, _, _ in wrong})} blocks, first epoch "
                           f"{wrong[0][0]} block {wrong[0][1]} trial {wrong[0][2]}: "
                           f"{wrong[0][3]}, model {wrong[0][4]}")
    check_targets(dut, bench, "test_ring_read_after_write", {
        "model": "; ".join(failures) or None,
        "invariant": invariant_miss(overdue)}, KNOWN_MISSES)


# ============================================================================
# Pulse position and one record per event
# ============================================================================
def event_window(events, pulse, half):
    """Events of the pulse's beam whose time lies within half rounds of its last round."""
    return [event for event in events
            if _field(event, "beam") == pulse.beam
            and abs(_field(event, "time") - pulse.last_round) <= half]


def _field(event, name):
    return event[name] if isinstance(event, dict) else getattr(event, name)


class PulseEvents(NamedTuple):
    pulse: Pulse
    triggers: list
    records: list
    placed: bool
    text: str

    @property
    def one_each(self):
        return len(self.triggers) == 1 and len(self.records) == 1


def judge_events(dut, bench, pulses, trial_scale, half, trig):
    """Triggers and records of each pulse's beam within half rounds of its last round.

    Records below THRESH.TRIG are not counted, because at the ports a noise event near
    THRESH.CAND cannot be told from a weak part of the pulse. Returns one row per pulse:
    the pulse, its triggers, its records, whether every one of them lies within one
    trial and one sample of it, and their description (PulseEvents).
    """
    rows = pulse_events(bench.triggers.events, written_records(bench), pulses, trial_scale,
                        half, trig)
    for row in rows:
        dut._log.info("beam %d delay %.1f width %.1f last round %d: %s", row.pulse.beam,
                      row.pulse.dm_delay, row.pulse.width, row.pulse.last_round, row.text)
    return rows


def pulse_events(triggers, records, pulses, trial_scale, half, trig):
    """The rows of judge_events from triggers and records of the block or of the model."""
    records = [r for r in records if r.snr >= trig]
    rows = []
    for pulse in pulses:
        near = event_window(triggers, pulse, half)
        found = event_window(records, pulse, half)
        text = ", ".join(
            [f"trigger x{1 << _field(t, 'res')} trial {_field(t, 'trial')} time "
             f"{_field(t, 'time')} S/N {_field(t, 'snr') / SNR_ONE:.2f}" for t in near]
            + [f"record x{1 << r.res} trial {r.trial} time {r.time} S/N {r.snr / SNR_ONE:.2f} "
               f"delays {r.delay_min} to {r.delay_max}, {r.members} members" for r in found]) \
            or "nothing"
        placed = all(pulse_matches(event, pulse, trial_scale) for event in near + found)
        rows.append(PulseEvents(pulse, near, found, placed, text))
    return rows


def event_miss(rows, failed, what):
    """Message for the rows that fail, or None."""
    bad = [row for row in rows if failed(row)]
    if not bad:
        return None
    return f"{len(bad)} of {len(rows)} pulses {what}: " + "; ".join(
        f"beam {row.pulse.beam} delay {row.pulse.dm_delay:.1f} last round "
        f"{row.pulse.last_round} gives {len(row.triggers)} triggers and {len(row.records)} "
        f"records ({row.text})" for row in bad)


OWN_RULES = {
    "one record per event": (lambda row: not row.one_each,
                             "without exactly one trigger and one record"),
    "position": (lambda row: not (row.one_each and row.placed),
                 "without exactly one trigger and one record, both within one trial and one "
                 "sample"),
}


def own_rule_miss(rule, rows):
    """Message for the pulses that fail the scenario's own rule, or None."""
    failed, what = OWN_RULES[rule]
    return event_miss(rows, failed, what)


async def pulse_targets(dut, bench, recipe, half, trig):
    """The rows of judge_events, with the accuracy and trigger targets of every pulse.

    A pulse with a trigger or record off in DM or time has no matching trigger either,
    so only the pulses reported in place count against the trigger target.
    """
    late = await bench.check_pulses(recipe.pulses, recipe.trial_scale)
    rows = judge_events(dut, bench, recipe.pulses, recipe.trial_scale, half, trig)
    off = {id(row.pulse) for row in rows if not row.placed}
    untriggered = [pulse for pulse in late if id(pulse) not in off]
    targets = {
        "accuracy": event_miss(rows, lambda row: not row.placed,
                               "with a trigger or record outside one trial and one sample"),
        "trigger": f"{len(untriggered)} of {len(rows)} pulses reported in place without a "
                   f"matching trigger within {TRIGGER_BOUND_ROUNDS} spectra"
                   if untriggered else None}
    return rows, targets


# ============================================================================
# Isolated pulses
# ============================================================================
# The beams take the pulses in turn, so pulses of one beam end N_BEAM x ISO_STAGGER
# rounds apart, well beyond the reach of a cluster's links and closing. A split is
# rare, so each beam's input is taken from one beam of a run of the generator with its
# own seed. Beams are processed apart, so a beam keeps the split of its source run.
ISO_SOURCES = ((202, 0), (202, 1), (202, 2), (307, 3))     # seed and beam of each beam
ISO_SEED = 202
ISO_FIRST_END = 260
ISO_STAGGER = 50
ISO_ROUNDS = 1500
ISO_TAIL = 100
ISO_SNR = (11.0, 20.0)
ISO_WIDTHS = (5.0, 9.0)
ISO_DELAYS = (4.0, 40.0)
ISO_CAND = 6.0
ISO_TRIG = 8.0


def isolated_run(plan, seed):
    """Pulses and input of one run of the isolated-pulse generator."""
    rng = np.random.default_rng(seed)
    pulses = []
    for index, end in enumerate(range(ISO_FIRST_END, ISO_ROUNDS - ISO_TAIL, ISO_STAGGER)):
        pulses.append(Pulse(index % N_BEAM, float(rng.uniform(*ISO_DELAYS)),
                            float(rng.uniform(*ISO_WIDTHS)), end + float(rng.uniform(0.0, 1.0)),
                            float(rng.uniform(*ISO_SNR))))
    return pulses, noise_rounds(ISO_ROUNDS, plan.freqs, pulses, seed=seed)


def isolated_pulses():
    plan = compile_plan()
    runs = {seed: isolated_run(plan, seed) for seed, _ in ISO_SOURCES}
    data = np.empty_like(runs[ISO_SEED][1])
    pulses = []
    for beam, (seed, source) in enumerate(ISO_SOURCES):
        run_pulses, run_data = runs[seed]
        data[:, beam] = run_data[:, source]
        pulses += [replace(pulse, beam=beam) for pulse in run_pulses if pulse.beam == source]
    pulses.sort(key=lambda pulse: pulse.t_end)
    config = config_for(plan, resolutions=0x1, cand=ISO_CAND, trig=ISO_TRIG,
                        cluster_ctrl=R["RST_CLUSTER_CTRL"])
    steps = [recipes.Commit(config), recipes.Send()]
    return recipes.Recipe(ISO_SEED, plan, data, pulses, recipes.FULL_SCALE, 0x1, steps,
                          period=LIGHT_ROUND_CYCLES)


@cocotb.test(**watchdog("test_one_record_per_pulse"))
async def test_one_record_per_pulse(dut):
    """Isolated pulses of widths 5 to 9: one trigger and one record each, in place."""
    start = time.time()
    rule = PULSE_RULES["test_one_record_per_pulse"]
    recipe = rule.recipe()
    bench = await recipes.run(dut, recipe)
    failures, overdue = await model_checks(bench)
    rows, targets = await pulse_targets(dut, bench, recipe, rule.half, rule.trig)
    log_time(dut, "isolated pulses", start)
    check_targets(dut, bench, "test_one_record_per_pulse", {
        "model": "; ".join(failures) or None,
        rule.rule: own_rule_miss(rule.rule, rows),
        **targets,
        "invariant": invariant_miss(overdue)}, KNOWN_MISSES)


# ============================================================================
# Bright wide pulses along a trial's path delays
# ============================================================================
WIDE_SEED = 19
WIDE_PULSES = ((0, 105, 2.1), (1, 116, 2.2), (2, 123, 2.3), (3, 108, 2.2))  # beam, trial, sigma
WIDE_FIRST_END = 380
WIDE_SPACING = 40
WIDE_WIDTH = 32
WIDE_ROUNDS = 660
WIDE_MEAN = 100.0
WIDE_SIGMA = 10.0
WIDE_CAND = 6.0
WIDE_TRIG = 10.0
WIDE_WINDOW = 100


def path_pulse_data(plan, shapes, n_rounds, seed, res=0):
    """Gaussian noise with top-hat pulses laid on the plan's path delays of one trial.

    shapes holds (beam, trial, last round, width in base samples, height in noise sigma),
    and the trial is taken at resolution res, so its path delays count 2^res base samples.
    """
    rng = np.random.default_rng(seed)
    values = rng.normal(0.0, 1.0, size=(n_rounds, N_BEAM, len(plan.freqs)))
    for beam, trial, end, width, sigma in shapes:
        for channel, delay in enumerate(plan.delays[trial]):
            last = end - (int(delay) << res)
            values[last - width + 1:last + 1, beam, channel] += sigma
    return np.clip(np.floor(WIDE_MEAN + WIDE_SIGMA * values + 0.5), 0, 255).astype(np.int64)


def wide_config(plan):
    """x1 alone with THRESH.CAND 6.0, THRESH.TRIG 10.0 and NORM_CTRL and CLUSTER_CTRL at reset."""
    return config_for(plan, resolutions=0x1, cand=WIDE_CAND, trig=WIDE_TRIG,
                      norm_ctrl=R["RST_NORM_CTRL"], cluster_ctrl=R["RST_CLUSTER_CTRL"])


def bright_wide_pulses():
    plan = compile_plan()
    shapes = [(beam, trial, WIDE_FIRST_END + WIDE_SPACING * beam, WIDE_WIDTH, sigma)
              for beam, trial, sigma in WIDE_PULSES]
    data = path_pulse_data(plan, shapes, WIDE_ROUNDS, WIDE_SEED)
    pulses = [Pulse(beam, float(plan.trial_delay[trial]), float(WIDE_WIDTH), end + 1.0, 0.0)
              for beam, trial, end, _, _ in shapes]
    steps = [recipes.Commit(wide_config(plan)), recipes.Send()]
    return recipes.Recipe(WIDE_SEED, plan, data, pulses, recipes.FULL_SCALE, 0x1, steps,
                          period=LIGHT_ROUND_CYCLES)


@cocotb.test(**watchdog("test_wide_pulse_position"))
async def test_wide_pulse_position(dut):
    """Bright 32-sample pulses at high DM: one trigger and record each, in place."""
    start = time.time()
    rule = PULSE_RULES["test_wide_pulse_position"]
    recipe = rule.recipe()
    bench = await recipes.run(dut, recipe)
    failures, overdue = await model_checks(bench)
    rows, targets = await pulse_targets(dut, bench, recipe, rule.half, rule.trig)
    log_time(dut, "bright wide pulses", start)
    check_targets(dut, bench, "test_wide_pulse_position", {
        "model": "; ".join(failures) or None,
        rule.rule: own_rule_miss(rule.rule, rows),
        **targets,
        "invariant": invariant_miss(overdue)}, KNOWN_MISSES)


# ============================================================================
# Wide pulses found at x4
# ============================================================================
# Each pulse is a top-hat of X4_COUNTS counts in every channel, laid on the path delays
# of one x4 trial, so that a box of that trial holds the whole pulse. In one round the
# local maxima of such a pulse still spread over several x4 trials, about as far in
# delay as its box is long. The pulses end X4_STAGGER rounds apart, the beams taking
# them in turn, and the first starts once the x4 streams are live.
#
# NORM_CTRL.SHIFT is 4 here, not the deployed 12, so the running mean takes up a pulse
# within about 16 spectra and the block sees mostly its leading edge. The records then
# lie on that edge, well before the pulse's end.
X4_RES = 2
X4_TRIALS = (40, 110)
X4_WIDTHS = (64, 96)            # base samples
X4_COUNTS = 8
X4_STAGGER = 160
X4_MARGIN = 16                  # rounds from the x4 live round to the first pulse
X4_NORM_CTRL = (0x60 << R["NORM_CLIP_LSB"]) | 4
X4_RFI_CTRL = 0x060 << R["RFI_CHAN_THR_LSB"]
X4_WATCH = 16                   # rounds of the trial window at the first pulse's end


def x4_close_rounds(resolutions):
    """Rounds after a pulse's end for the last box of its coarsest stream to close."""
    step = 1 << max(r for r in range(N_RES) if (resolutions >> r) & 1)
    link_t = (R["RST_CLUSTER_CTRL"] >> R["CLU_LINK_T_LSB"]) & 0xFF
    return BOX_MAX * step + link_t + 2 * RES_LAG + 64


def wide_x4_pulses(seed, resolutions, count, period):
    """Noise of the test-size plan with count wide pulses on x4 trials, one beam in turn."""
    plan = compile_plan()
    rng = np.random.default_rng(seed)
    first_end = live_round(plan, X4_RES) + X4_WIDTHS[1] + X4_MARGIN
    shapes = []
    for index in range(count):
        trial = int(rng.integers(X4_TRIALS[0], X4_TRIALS[1] + 1))
        width = int(rng.integers(X4_WIDTHS[0], X4_WIDTHS[1] + 1))
        shapes.append((index % N_BEAM, trial, first_end + index * X4_STAGGER, width,
                       X4_COUNTS / WIDE_SIGMA))
    n_rounds = shapes[-1][2] + x4_close_rounds(resolutions)
    data = path_pulse_data(plan, shapes, n_rounds, seed, res=X4_RES)
    pulses = [Pulse(beam, float(plan.trial_delay[trial]) * (1 << X4_RES), float(width),
                    end + 1.0, 0.0) for beam, trial, end, width, _ in shapes]
    config = config_for(plan, resolutions=resolutions, norm_ctrl=X4_NORM_CTRL,
                        rfi_ctrl=X4_RFI_CTRL, thresh=R["RST_THRESH"],
                        cluster_ctrl=R["RST_CLUSTER_CTRL"])
    steps = [recipes.Commit(config),
             recipes.Watch(first_end - X4_WATCH // 2, X4_WATCH),
             recipes.Send()]
    return recipes.Recipe(seed, plan, data, pulses, recipes.FULL_SCALE, resolutions, steps,
                          period=period)


async def run_wide_x4(dut, testcase):
    """One trigger and one record for each pulse, each within one trial and one sample."""
    start = time.time()
    rule = PULSE_RULES[testcase]
    recipe = rule.recipe()
    bench = await recipes.run(dut, recipe)
    failures, overdue = await model_checks(bench)
    compared = 0
    try:
        compared = bench.check_trials()
    except AssertionError as error:
        failures.append(str(error))
    try:
        await check_counters(bench)
    except AssertionError as error:
        failures.append(str(error))
    rows, targets = await pulse_targets(dut, bench, recipe, rule.half, rule.trig)
    dut._log.info("%d warm trial blocks equal the model's", compared)
    log_time(dut, testcase, start)
    assert compared > 0 or failures, "no warm trial block was compared"
    check_targets(dut, bench, testcase, {
        "model": "; ".join(failures) or None,
        rule.rule: own_rule_miss(rule.rule, rows),
        **targets,
        "invariant": invariant_miss(overdue)}, KNOWN_MISSES)


X4_ALONE_SEED = 83
X4_ALONE_PULSES = 8


@cocotb.test(**watchdog("test_wide_pulses_x4"))
async def test_wide_pulses_x4(dut):
    """Pulses of 64 to 96 samples at x4 alone: one trigger and one record each, in place."""
    await run_wide_x4(dut, "test_wide_pulses_x4")


X4_MIXED_SEED = 84
X4_MIXED_PULSES = 6


@cocotb.test(**watchdog("test_wide_pulses_x1_to_x8"))
async def test_wide_pulses_x1_to_x8(dut):
    """The same kind of pulses with x1 to x8 enabled, at full rate."""
    await run_wide_x4(dut, "test_wide_pulses_x1_to_x8")


# ============================================================================
# Bright wide pulses over the upper trials
# ============================================================================
# Sets of the input of test_wide_pulse_position with the trial and the height of each
# pulse drawn at random. Each set gives every beam one pulse, the pulses ending
# WIDE_SPACING rounds apart, and a beam's next pulse reaches the top of the band only
# after its previous cluster has closed.
BRIGHT_SEED = 47
BRIGHT_SETS = 3
BRIGHT_TRIALS = (96, 127)
BRIGHT_SIGMAS = (2.0, 2.4)
BRIGHT_SET_ROUNDS = 240
BRIGHT_TAIL = 160


def path_recipe(seed, plan, shapes, n_rounds, config, steps, period):
    """Recipe of top-hat pulses on the path delays of x1 trials (see path_pulse_data)."""
    data = path_pulse_data(plan, shapes, n_rounds, seed)
    pulses = [Pulse(beam, float(plan.trial_delay[trial]), float(width), end + 1.0, 0.0)
              for beam, trial, end, width, _ in shapes]
    return recipes.Recipe(seed, plan, data, pulses, recipes.FULL_SCALE,
                          config.regs["RES_EN"], [recipes.Commit(config)] + steps,
                          period=period)


def drawn_shape(rng, beam, end, sigmas):
    """A 32-sample pulse at a trial drawn from BRIGHT_TRIALS, its height drawn from sigmas."""
    trial = int(rng.integers(BRIGHT_TRIALS[0], BRIGHT_TRIALS[1] + 1))
    return (beam, trial, end, WIDE_WIDTH, float(rng.uniform(*sigmas)))


def bright_wide_sets():
    plan = compile_plan()
    rng = np.random.default_rng(BRIGHT_SEED)
    shapes = []
    for index in range(BRIGHT_SETS * N_BEAM):
        end = WIDE_FIRST_END + (index // N_BEAM) * BRIGHT_SET_ROUNDS \
            + (index % N_BEAM) * WIDE_SPACING
        shapes.append(drawn_shape(rng, index % N_BEAM, end, BRIGHT_SIGMAS))
    return path_recipe(BRIGHT_SEED, plan, shapes, shapes[-1][2] + BRIGHT_TAIL,
                       wide_config(plan), [recipes.Send()], LIGHT_ROUND_CYCLES)


# The same kind of pulses with x1 to x8 searched at full rate, once the x4 streams are
# live. Beams 0 and 1 carry pulses at trials 89 and 90, whose delays fall between x4
# trials 22 and 23, and beams 2 and 3 pulses at trials drawn from MIXED_TRIALS. The x4
# trials of larger delay still reach a pulse of delay D up to 4 x (N_DM - 1) - D rounds
# after its end, and their points keep its cluster open, so the input runs on until
# that round of every pulse and the cluster's close have passed.
MIXED_SEED = 54
MIXED_NEAR = (89, 90)
MIXED_TRIALS = (64, 127)
MIXED_MARGIN = 16               # rounds from the x4 live round to the first sweep
MIXED_WATCH = 16                # rounds of the trial window at the first pulse's end


def bright_wide_mixed():
    plan = compile_plan()
    rng = np.random.default_rng(MIXED_SEED)
    first_end = live_round(plan, X4_RES) + MIXED_MARGIN + max(MIXED_NEAR) + WIDE_WIDTH
    shapes = []
    for beam in range(N_BEAM):
        trial = MIXED_NEAR[beam] if beam < len(MIXED_NEAR) else \
            int(rng.integers(MIXED_TRIALS[0], MIXED_TRIALS[1] + 1))
        shapes.append((beam, trial, first_end + beam * WIDE_SPACING, WIDE_WIDTH,
                       float(rng.uniform(*BRIGHT_SIGMAS))))
    link_t = (R["RST_CLUSTER_CTRL"] >> R["CLU_LINK_T_LSB"]) & 0xFF
    reach = max(end + (int(plan.trial_delay[-1]) << X4_RES) - int(plan.trial_delay[trial])
                for _, trial, end, _, _ in shapes)
    config = config_for(plan, resolutions=0xF, thresh=R["RST_THRESH"],
                        norm_ctrl=R["RST_NORM_CTRL"], cluster_ctrl=R["RST_CLUSTER_CTRL"])
    steps = [recipes.Watch(first_end - MIXED_WATCH // 2, MIXED_WATCH), recipes.Send()]
    return path_recipe(MIXED_SEED, plan, shapes, reach + link_t + 2 * RES_LAG, config, steps,
                       ROUND_CYCLES)


@cocotb.test(**watchdog("test_bright_wide_pulses"))
async def test_bright_wide_pulses(dut):
    """Bright 32-sample pulses at trials 96 to 127: one trigger and one record each, in place."""
    await run_bright_wide(dut, "test_bright_wide_pulses")


@cocotb.test(**watchdog("test_bright_wide_pulses_x1_to_x8"))
async def test_bright_wide_pulses_x1_to_x8(dut):
    """The same kind of pulses with x1 to x8 at full rate, found at x4."""
    await run_bright_wide(dut, "test_bright_wide_pulses_x1_to_x8")


async def run_bright_wide(dut, testcase):
    """Position of every pulse, with the jobs, trials, counters and events against the model."""
    start = time.time()
    rule = PULSE_RULES[testcase]
    recipe = rule.recipe()
    bench = await recipes.run(dut, recipe)
    failures, overdue = await model_checks(bench)
    if any(isinstance(step, recipes.Watch) for step in recipe.steps):
        try:
            compared = bench.check_trials()
            dut._log.info("%d warm trial blocks equal the model's", compared)
            assert compared > 0, "no warm trial block was compared"
        except AssertionError as error:
            failures.append(str(error))
    try:
        await check_counters(bench)
    except AssertionError as error:
        failures.append(str(error))
    rows, targets = await pulse_targets(dut, bench, recipe, rule.half, rule.trig)
    log_time(dut, testcase, start)
    check_targets(dut, bench, testcase, {
        "model": "; ".join(failures) or None,
        rule.rule: own_rule_miss(rule.rule, rows),
        **targets,
        "invariant": invariant_miss(overdue)}, KNOWN_MISSES)


# ============================================================================
# DM of wide pulses over the upper trials
# ============================================================================
# One set of pulses built as in test_bright_wide_pulses, at full rate, ending where the
# pulses of test_wide_pulse_position end, with heights in one of two bands. The bright band
# gives a reported S/N of about 59 to 73 and the middle band about 32 to 43, around
# AMP_GATE. The bright seed holds a pulse whose ridge keeps its amplitude within 0.6%
# over three rounds, and the middle seed one whose point at the pulse's end lies just
# below AMP_GATE while a point four rounds earlier lies just above it.
DM_BRIGHT_SEED = 61
DM_MIDDLE_SEED = 56
DM_MIDDLE_SIGMAS = (0.95, 1.15)
DM_WATCH = 16                   # rounds of the trial window at the first pulse's end


def wide_dm_pulses(seed, sigmas):
    plan = compile_plan()
    rng = np.random.default_rng(seed)
    shapes = [drawn_shape(rng, beam, WIDE_FIRST_END + WIDE_SPACING * beam, sigmas)
              for beam in range(N_BEAM)]
    steps = [recipes.Watch(WIDE_FIRST_END - DM_WATCH // 2, DM_WATCH), recipes.Send()]
    return path_recipe(seed, plan, shapes, WIDE_ROUNDS, wide_config(plan), steps,
                       ROUND_CYCLES)


@cocotb.test(**watchdog("test_wide_pulse_dm_bright"))
async def test_wide_pulse_dm_bright(dut):
    """Bright 32-sample pulses at trials 96 to 127, each within one trial and one sample."""
    await run_bright_wide(dut, "test_wide_pulse_dm_bright")


@cocotb.test(**watchdog("test_wide_pulse_dm_middle"))
async def test_wide_pulse_dm_middle(dut):
    """Such pulses at about 1 sigma a sample, around AMP_GATE, from another seed."""
    await run_bright_wide(dut, "test_wide_pulse_dm_middle")


# ============================================================================
# Judging of the pulse scenarios
# ============================================================================
# model_scenarios.py runs the same recipes through the model alone and judges them with
# pulse_events and OWN_RULES.
class PulseRule(NamedTuple):
    recipe: object              # function that returns the scenario's Recipe
    half: int                   # rounds judged on each side of a pulse's last round
    trig: int                   # THRESH.TRIG (Q8.8), below which records are not counted
    rule: str                   # the scenario's own rule, a key of OWN_RULES


RESET_TRIG = (R["RST_THRESH"] >> R["THR_TRIG_LSB"]) & 0xFFFF
X4_HALF = N_BEAM * X4_STAGGER // 2 - 20

PULSE_RULES = {
    "test_one_record_per_pulse": PulseRule(isolated_pulses, N_BEAM * ISO_STAGGER // 2 - 5,
                                           q88(ISO_TRIG), "one record per event"),
    "test_wide_pulse_position": PulseRule(bright_wide_pulses, WIDE_WINDOW, q88(WIDE_TRIG),
                                          "position"),
    "test_wide_pulses_x4": PulseRule(partial(wide_x4_pulses, X4_ALONE_SEED, 1 << X4_RES,
                                             X4_ALONE_PULSES, LIGHT_ROUND_CYCLES),
                                     X4_HALF, RESET_TRIG, "one record per event"),
    "test_wide_pulses_x1_to_x8": PulseRule(partial(wide_x4_pulses, X4_MIXED_SEED, 0xF,
                                                   X4_MIXED_PULSES, ROUND_CYCLES),
                                           X4_HALF, RESET_TRIG, "one record per event"),
    "test_bright_wide_pulses": PulseRule(bright_wide_sets, WIDE_WINDOW, q88(WIDE_TRIG),
                                         "position"),
    "test_bright_wide_pulses_x1_to_x8": PulseRule(bright_wide_mixed, X4_HALF, RESET_TRIG,
                                                  "position"),
    "test_wide_pulse_dm_bright": PulseRule(partial(wide_dm_pulses, DM_BRIGHT_SEED,
                                                   BRIGHT_SIGMAS),
                                           WIDE_WINDOW, q88(WIDE_TRIG), "one record per event"),
    "test_wide_pulse_dm_middle": PulseRule(partial(wide_dm_pulses, DM_MIDDLE_SEED,
                                                   DM_MIDDLE_SIGMAS),
                                           WIDE_WINDOW, q88(WIDE_TRIG), "one record per event"),
}


# ============================================================================
# pytest entries
# ============================================================================
SCENARIOS = ["test_ring_read_after_write", "test_one_record_per_pulse",
             "test_wide_pulse_position", "test_wide_pulses_x4", "test_wide_pulses_x1_to_x8",
             "test_bright_wide_pulses", "test_bright_wide_pulses_x1_to_x8",
             "test_wide_pulse_dm_bright", "test_wide_pulse_dm_middle"]

# Scenarios that fail on the current design, each listed in the README's known issues
KNOWN_FAILING = {
    "test_one_record_per_pulse": "7 of 23 pulses reported 1.1 to 3.6 trials off in DM, one of "
                                 "them also 2 samples early",
    "test_wide_pulse_position": "7,310 crossings of THRESH.TRIG triggered later than 64 "
                                "spectra, because the hold counts from the peak",
    "test_wide_pulses_x4": "every record on its pulse's leading edge, 7 to 18 samples before "
                           "the pulse's end, four of eight triggers on side lobes 35 to 46 "
                           "trials below the pulse, and 377 crossings of THRESH.TRIG triggered "
                           "later than 64 spectra",
    "test_wide_pulses_x1_to_x8": "every record on its pulse's leading edge, 6 to 21 samples "
                                 "before the pulse's end, five of six triggers on side lobes, "
                                 "and 97 crossings of THRESH.TRIG triggered later than 64 "
                                 "spectra",
    "test_bright_wide_pulses": "20,463 crossings of THRESH.TRIG triggered later than 64 "
                               "spectra, because the hold counts from the peak",
    "test_bright_wide_pulses_x1_to_x8": "4,638 crossings of THRESH.TRIG triggered later than 64 "
                                        "spectra, because the hold counts from the peak",
    "test_wide_pulse_dm_bright": "the pulse at trial 119 reported at trial 116, 2 samples "
                                 "early, and 7,130 crossings of THRESH.TRIG triggered later "
                                 "than 64 spectra",
    "test_wide_pulse_dm_middle": "the pulses at trials 107 and 119 reported at trials 102 and "
                                 "117, 4 and 2 samples early, and 2,710 crossings of "
                                 "THRESH.TRIG triggered later than 64 spectra",
}

# Targets that a scenario's mark may excuse, each for a known issue of the README:
#   test_one_record_per_pulse   accuracy             the estimate's accuracy
#   test_wide_pulse_position    invariant            the hold counted from the peak
#   test_wide_pulses_x4,        accuracy             the leading edge of a pulse longer than
#   test_wide_pulses_x1_to_x8                        the normalizer's time constant, and a
#                                                    side lobe that triggers first
#                               invariant            the hold counted from the peak
#   test_bright_wide_pulses,    invariant            the hold counted from the peak
#   test_bright_wide_pulses_x1_to_x8
#   test_wide_pulse_dm_bright,  accuracy             a wide pulse's estimate taken from single
#   test_wide_pulse_dm_middle                        points of a ridge flat within noise, and
#                                                    below AMP_GATE from their S/N
#                               invariant            the hold counted from the peak
# The comparisons with the model and one record per event are never listed, so no mark
# excuses them.
KNOWN_MISSES = {
    "test_one_record_per_pulse": {"accuracy"},
    "test_wide_pulse_position": {"invariant"},
    "test_wide_pulses_x4": {"accuracy", "invariant"},
    "test_wide_pulses_x1_to_x8": {"accuracy", "invariant"},
    "test_bright_wide_pulses": {"invariant"},
    "test_bright_wide_pulses_x1_to_x8": {"invariant"},
    "test_wide_pulse_dm_bright": {"accuracy", "invariant"},
    "test_wide_pulse_dm_middle": {"accuracy", "invariant"},
}
NEVER_EXCUSED = {"model", "one record per event"}
assert not any(NEVER_EXCUSED & targets for targets in KNOWN_MISSES.values())


@pytest.fixture(scope="module")
def rule_runs(request):
    """Run the selected scenarios in parallel on the top build of test_top.py."""
    build_top_unless_built(request)
    order = sorted(selected(request, "testcase"), key=lambda name: -RUN_CYCLES[name])
    with scenario_pool() as pool:
        yield {name: pool.submit(run_scenario, name, ["test_top_rules"]) for name in order}


@pytest.mark.parametrize("testcase", [top_param(name, KNOWN_FAILING) for name in SCENARIOS])
def test_top_rule(rule_runs, testcase):
    failure, wall = rule_runs[testcase].result()
    print(f"{testcase}: {wall:.1f} s of wall time")
    if failure is not None:
        raise failure
