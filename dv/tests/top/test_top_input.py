# ----------------------------------------------------------------------------
# test_top_input.py: input stream timing, pacing and idle input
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
from ovf_top_bench import (LIGHT_ROUND_CYCLES, N_BEAM, ROUND_CYCLES,       # noqa: E402
                           TRIGGER_BOUND_ROUNDS, Bench, completing_round, config_for,
                           noise_rounds, pulse_matches, reg)
from ovf_bfm_util import CLOCK_PS                                          # noqa: E402
from ovf_top_build import build_top_unless_built, scenario_pool, selected    # noqa: E402
from ovfmodel.consts import R                                               # noqa: E402
from ovfmodel.detect import Record                                          # noqa: E402
from ovfmodel.frontend import SEQ_MOD, TIME_MOD                             # noqa: E402
from ovfmodel.plan import compile_plan                                      # noqa: E402
from ovfmodel.stimulus import Pulse                                         # noqa: E402
from test_top import assert_invariant, log_time, run_scenario                # noqa: E402

# Simulated cycles of each scenario, with its plan writes
RUN_CYCLES = {
    "test_sequence_wrap_time": 380_000,
    "test_forward_step_across_wrap": 380_000,
    "test_stall_counts_only_full_queue": 300_000,
    "test_input_stops_at_end_of_scan": 480_000,
    "test_input_stops_after_pulse": 460_000,
    "test_resume_after_idle_close": 400_000,
}

INGEST_COUNTERS = ("SPECTRA", "ROUNDS", "GAP_FILLED", "LATE", "RESYNC", "LOST", "BAD_PACKET",
                   "DISABLED")


def watchdog(testcase):
    """Cycle watchdog: the scenario fails once it runs past twice its simulated length."""
    return {"timeout_time": 2 * RUN_CYCLES[testcase] * CLOCK_PS // 1_000_000,
            "timeout_unit": "us"}


def written_records(bench):
    return [Record.from_words(words) for _, words, _ in bench.axi.bursts]


def assert_input_rate(bench):
    stalled = bench.input_rate_failure()
    assert not stalled, stalled


async def check_ingest_counters(bench):
    """The ingest counters equal the model's."""
    counts = bench.model.ingest.counts
    observed = {name: await bench.read_counter(f"CNT_{name}") for name in INGEST_COUNTERS}
    bench.dut._log.info("ingest counters %s", observed)
    differ = {name: (observed[name], counts[name]) for name in INGEST_COUNTERS
              if observed[name] != counts[name]}
    assert not differ, f"ingest counters differ from the model as (block, model): {differ}"
    return observed


async def compare_with_model(bench):
    """Jobs, crossings, triggers, records and ingest counters against the model."""
    bench.check_jobs()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    bench.check_records()
    await check_ingest_counters(bench)
    return breaches


# ============================================================================
# Round time across the sequence wrap
# ============================================================================
# SPP and TIME_EPOCH make every round time distinct from its sequence number, and the
# first round lies 41 rounds below the wrap of the 48-bit sequence number. The pulses end
# well after the wrap, once the streams are live.
WRAP_SPP = 16
WRAP_EPOCH = 1 << 32
WRAP_FIRST = SEQ_MOD - 41
WRAP_ROUNDS = 220
WRAP_PULSES = ((10.0, 2.0), (15.0, 2.0), (20.0, 2.0), (25.0, 4.0))   # delay, width
WRAP_END = 160
WRAP_STEP = (39, 47)        # last round before the step, first round after it


def wrap_time(index):
    """Round time of scenario round index."""
    return (((WRAP_FIRST + index) % SEQ_MOD) * WRAP_SPP + WRAP_EPOCH) % TIME_MOD


def wrap_index(time_value):
    """Scenario round index of a round time."""
    return ((time_value - WRAP_EPOCH) % TIME_MOD // WRAP_SPP - WRAP_FIRST) % SEQ_MOD


def wrap_recipe(step):
    plan = compile_plan(max_delay=31)
    pulses = [Pulse(beam, delay, width, WRAP_END + 5 * beam + 0.5, 20.0)
              for beam, (delay, width) in enumerate(WRAP_PULSES)]
    data = noise_rounds(WRAP_ROUNDS, plan.freqs, pulses, seed=33)
    config = config_for(plan, resolutions=0x1, spp=WRAP_SPP, time_epoch_lo=0,
                        time_epoch_hi=WRAP_EPOCH >> 32)

    def seq_of(index):
        return (WRAP_FIRST + index) % SEQ_MOD

    if step:
        sends = [recipes.Send(range(0, WRAP_STEP[0] + 1), seq_of=seq_of),
                 recipes.Send(range(WRAP_STEP[1], WRAP_ROUNDS), seq_of=seq_of)]
    else:
        sends = [recipes.Send(range(WRAP_ROUNDS), seq_of=seq_of)]
    return recipes.Recipe(33, plan, data, pulses, recipes.SHORT_SCALE, 0x1,
                          [recipes.Commit(config)] + sends, period=LIGHT_ROUND_CYCLES)


async def run_wrap(dut, step):
    recipe = wrap_recipe(step)
    bench = await recipes.run(dut, recipe)

    # every reported time is SEQ x SPP + TIME_EPOCH with SEQ below 2^48
    events = [(f"trigger at cycle {t['cycle']}", t["time"]) for t in bench.triggers.events]
    events += [(f"record {r.seq}", r.time) for r in written_records(bench)]
    outside = [(name, f"{value:#018x}") for name, value in events
               if (value - WRAP_EPOCH) % TIME_MOD >= SEQ_MOD * WRAP_SPP
               or (value - WRAP_EPOCH) % WRAP_SPP]
    assert not outside, f"times outside SEQ x SPP + TIME_EPOCH: {outside[:4]}"

    # a trigger in time for each pulse, at the time of its completing round
    await bench.read_stalls()
    missing = []
    for pulse in recipe.pulses:
        found = []
        for event in bench.triggers.events:
            done = completing_round(pulse, event["res"])
            rounds = dict(event, time=wrap_index(event["time"]))
            if pulse_matches(rounds, pulse, recipe.trial_scale) and \
                    event["cycle"] <= bench.deadline(done):
                found.append(event)
        if found:
            dut._log.info("pulse of beam %d ending in round %d (seq %#x): trigger time %#018x, "
                          "round %d", pulse.beam, pulse.last_round,
                          (WRAP_FIRST + pulse.last_round) % SEQ_MOD, found[0]["time"],
                          wrap_index(found[0]["time"]))
        else:
            missing.append(pulse)
    late_time = [(pulse.beam, f"{wrap_time(completing_round(pulse, 0)):#018x}")
                 for pulse in missing]
    assert not missing, f"{len(missing)} of {len(recipe.pulses)} pulses without a trigger in " \
                        f"time at its round time, expected times {late_time}"
    breaches = await compare_with_model(bench)
    assert_input_rate(bench)
    assert_invariant(breaches)


@cocotb.test(**watchdog("test_sequence_wrap_time"))
async def test_sequence_wrap_time(dut):
    """Complete rounds across the 48-bit sequence wrap keep SEQ x SPP + TIME_EPOCH."""
    start = time.time()
    await run_wrap(dut, step=False)
    log_time(dut, "sequence wrap", start)


@cocotb.test(**watchdog("test_forward_step_across_wrap"))
async def test_forward_step_across_wrap(dut):
    """A forward step whose filled rounds cross the sequence wrap keeps the round times."""
    start = time.time()
    await run_wrap(dut, step=True)
    log_time(dut, "forward step across the wrap", start)


# ============================================================================
# Pacing is no stall
# ============================================================================
# Packets are offered back to back, so TVALID is high in every cycle of a phase. With no
# resolution enabled the engine has only the empty job of each round, so every held cycle
# is pacing. With every resolution enabled the engine needs about three times the pacing
# rate, so the job queue fills and the held cycles are stalls. Each phase starts on a x16
# boundary, because the first partial sample of a beam or resolution enabled again holds
# what its gated accumulator held.
STALL_ROUNDS = 304
STALL_FLOOD_ROUNDS = 64


@cocotb.test(**watchdog("test_stall_counts_only_full_queue"))
async def test_stall_counts_only_full_queue(dut):
    """Cycles held for pacing are not stalls; a full job queue stalls and drops nothing."""
    start = time.time()
    bench = Bench(dut, seed=43)
    await bench.start()
    plan = compile_plan(max_delay=31)
    data = noise_rounds(2 * STALL_ROUNDS + STALL_FLOOD_ROUNDS, plan.freqs, seed=43)
    config = config_for(plan, beams=0xF, resolutions=0x0)
    await bench.setup_dma()
    await bench.commit(config)

    # Four beams, then one beam alone, no resolution. Every beam sends the last round of
    # the second phase, so that it closes before the next commit.
    held, counted = {}, {}
    alone = {(index, beam) for index in range(STALL_ROUNDS, 2 * STALL_ROUNDS - 1)
             for beam in range(1, N_BEAM)}
    for name, beams, rounds in (("four beams", 0xF, range(0, STALL_ROUNDS)),
                                ("one beam", 0x1, range(STALL_ROUNDS, 2 * STALL_ROUNDS))):
        if beams != config.regs["BEAM_EN"]:
            config = config.copy(plan_swap=False)
            config.regs["BEAM_EN"] = beams
            await bench.commit(config)
        before, first = bench.source.stall_cycles, bench.source.beats_sent
        await bench.send(data, rounds=rounds, period=0, drop=alone)
        held[name] = bench.source.stall_cycles - before
        stalls = await bench.read_counter("CNT_STALL")
        dut._log.info("%s: %d beats, %d cycles with TVALID high and TREADY low, CNT_STALL %d",
                      name, bench.source.beats_sent - first, held[name], stalls)
        assert held[name] > 0, f"{name}: TREADY never held, so pacing was not reached"
        counted[name] = stalls - sum(counted.values())

    # every resolution, faster than the engine
    flood = config.copy(plan_swap=False)
    flood.regs["BEAM_EN"] = 0xF
    flood.regs["RES_EN"] = 0x1F
    await bench.commit(flood)
    before = bench.source.stall_cycles
    last = 2 * STALL_ROUNDS + STALL_FLOOD_ROUNDS
    await bench.send(data, rounds=range(2 * STALL_ROUNDS, last), period=0)
    held["flood"] = bench.source.stall_cycles - before
    bench.period = LIGHT_ROUND_CYCLES
    await bench.drain(40)
    stalls = await bench.read_counter("CNT_STALL") - sum(counted.values())
    spectra = await bench.read_counter("CNT_SPECTRA")
    jobs = await bench.read_counter("CNT_JOBS")
    bench.check_jobs()
    bench.check_triggers()
    bench.check_records()
    counts = await check_ingest_counters(bench)
    model_jobs = sum(1 for job in bench.model.trace.jobs if job.beams)
    dut._log.info("every resolution: %d cycles held, CNT_STALL %d, CNT_JOBS %d (model %d), "
                  "CNT_ROUNDS %d, CNT_SPECTRA %d", held["flood"], stalls, jobs, model_jobs,
                  counts["ROUNDS"], spectra)
    log_time(dut, "stall counting", start)
    paced = {name: (counted[name], held[name]) for name in counted if counted[name]}
    assert not paced, f"CNT_STALL counts cycles held for pacing with no job beyond the empty " \
                      f"one, as (CNT_STALL, cycles held): {paced}"
    assert spectra == bench.sent_packets, f"CNT_SPECTRA {spectra}, sent {bench.sent_packets}"
    assert jobs == model_jobs, f"CNT_JOBS {jobs}, model {model_jobs}"
    assert counts["ROUNDS"] == last, f"CNT_ROUNDS {counts['ROUNDS']} for {last} rounds"
    assert counts["GAP_FILLED"] == 0 and counts["LATE"] == bench.keepalives
    assert 0 < stalls <= held["flood"], \
        f"CNT_STALL {stalls} with {held['flood']} cycles held above the engine's rate"


# ============================================================================
# Input that stops at the end of a scan
# ============================================================================
# The short plan at x1 with CLUSTER_CTRL at reset (LINK_T 32), one pulse per beam ending
# 4 to 13 rounds before the last round. The input then stays idle, and only the idle
# closes carry the pulses' clusters to their triggers and records. A packet for the open
# round then ends the stretch, so that the model can be compared exactly.
SCAN_SEED = 61
SCAN_ENDS = (200, 203, 206, 209)
SCAN_DELAYS = (8.0, 16.0, 24.0, 30.0)
SCAN_LAST = 213
SCAN_IDLE = int(76.5 * ROUND_CYCLES)


def stop_checks(dut, bench, recipe, misses, idle):
    """Each pulse has its trigger (from check_pulses) and a record written in the ring."""
    records = written_records(bench)
    without = [pulse for pulse in recipe.pulses
               if not any(pulse_matches(r, pulse, recipe.trial_scale) for r in records)]
    for pulse in recipe.pulses:
        latency = bench.pulse_latency.get(id(pulse))
        dut._log.info("pulse of beam %d ending in round %d: trigger %s, records %d", pulse.beam,
                      pulse.last_round,
                      "none" if latency is None else f"after {latency:.1f} rounds",
                      sum(pulse_matches(r, pulse, recipe.trial_scale) for r in records))
    assert not misses and not without, \
        f"{len(misses)} of {len(recipe.pulses)} pulses without a trigger within " \
        f"{TRIGGER_BOUND_ROUNDS} spectra and {len(without)} without a record, after " \
        f"{idle} idle cycles"


@cocotb.test(**watchdog("test_input_stops_at_end_of_scan"))
async def test_input_stops_at_end_of_scan(dut):
    """Input that stops after pulses: idle closes bring their triggers and records."""
    start = time.time()
    plan = compile_plan(max_delay=31)
    pulses = [Pulse(beam, delay, 2.0, end + 0.5, 25.0)
              for beam, (delay, end) in enumerate(zip(SCAN_DELAYS, SCAN_ENDS))]
    data = noise_rounds(SCAN_LAST + 1, plan.freqs, pulses, seed=SCAN_SEED)
    config = config_for(plan, resolutions=0x1, cand=6.0, trig=8.0,
                        cluster_ctrl=R["RST_CLUSTER_CTRL"])
    recipe = recipes.Recipe(SCAN_SEED, plan, data, pulses, recipes.SHORT_SCALE, 0x1,
                            [recipes.Commit(config), recipes.Send()],
                            period=LIGHT_ROUND_CYCLES)
    bench = Bench(dut, seed=SCAN_SEED)
    await bench.start()
    await bench.setup_dma()
    await recipes.play(bench, recipe)

    # rounds never sent count at full rate, as in the latency bound for a stopped input
    bench.period = ROUND_CYCLES
    await bench.idle(SCAN_IDLE)
    misses = await bench.check_pulses(pulses, recipe.trial_scale)
    stop_checks(dut, bench, recipe, misses, SCAN_IDLE)

    await bench.park()
    breaches = await compare_with_model(bench)
    log_time(dut, "input stops at the end of a scan", start)
    assert_input_rate(bench)
    assert_invariant(breaches)


# One pulse per beam ends 2 to 11 rounds before the last round sent, with the full-range
# plan and the deployed thresholds.
STOP_SEED = 21
STOP_END = 240
STOP_AFTER = 12
STOP_DELAYS = (30.0, 60.0, 90.0, 110.0)
STOP_WIDTH = 2.0
STOP_SNR = 20.0
STOP_IDLE = int(48.5 * ROUND_CYCLES)


@cocotb.test(**watchdog("test_input_stops_after_pulse"))
async def test_input_stops_after_pulse(dut):
    """Input that stops 2 to 11 rounds after pulses: triggers in time and records written."""
    start = time.time()
    plan = compile_plan()
    pulses = [Pulse(beam, delay, STOP_WIDTH, STOP_END + 3 * beam + 0.5, STOP_SNR)
              for beam, delay in enumerate(STOP_DELAYS)]
    last = STOP_END + STOP_AFTER
    data = noise_rounds(last, plan.freqs, pulses, seed=STOP_SEED)
    recipe = recipes.Recipe(STOP_SEED, plan, data, pulses, recipes.FULL_SCALE, 0x1,
                            [recipes.Commit(config_for(plan, resolutions=0x1)),
                             recipes.Send()], period=LIGHT_ROUND_CYCLES)
    bench = Bench(dut, seed=STOP_SEED)
    await bench.start()
    await bench.setup_dma()
    await recipes.play(bench, recipe)
    await bench.idle(STOP_IDLE)

    # the model, with its idle closes, reports every pulse
    unreported = [pulse for pulse in pulses
                  if not any(pulse_matches(t, pulse, recipe.trial_scale)
                             for t in bench.model.triggers)]
    assert not unreported, f"the model raises no trigger for {unreported}"
    expected = [r for r in bench.model.records
                if any(pulse_matches(r, pulse, recipe.trial_scale) for pulse in pulses)]
    misses = await bench.check_pulses(pulses, recipe.trial_scale)
    written = [r for r in written_records(bench)
               if any(pulse_matches(r, pulse, recipe.trial_scale) for pulse in pulses)]
    dut._log.info("%d of %d pulses without a trigger within %d spectra, %d of their records "
                  "written (model %d), last round sent %d", len(misses), len(pulses),
                  TRIGGER_BOUND_ROUNDS, len(written), len(expected), last - 1)
    assert len(written) >= len(expected), \
        f"{len(written)} records of the pulses written, the model closed {len(expected)}"
    stop_checks(dut, bench, recipe, misses, STOP_IDLE)

    await bench.park()
    breaches = await compare_with_model(bench)
    log_time(dut, "input stops after a pulse", start)
    assert_input_rate(bench)
    assert_invariant(breaches)


# ============================================================================
# Input that resumes after idle closes
# ============================================================================
# The source stops for long enough that every beam is marked lost, then resumes with the
# sequence numbers it stopped at, which resynchronizes. It stops again and resumes a few
# rounds ahead of the open round, which the forward step fills.
RESUME_SEED = 71
RESUME_ROUNDS = (0, 100, 150, 200)
RESUME_IDLE = (int(22.5 * ROUND_CYCLES), int(10.5 * ROUND_CYCLES))
RESUME_AHEAD = 3


@cocotb.test(**watchdog("test_resume_after_idle_close"))
async def test_resume_after_idle_close(dut):
    """Old sequence numbers after an idle close resynchronize; a step ahead is filled."""
    start = time.time()
    bench = Bench(dut, seed=RESUME_SEED)
    await bench.start()
    plan = compile_plan(max_delay=31)
    data = noise_rounds(RESUME_ROUNDS[-1], plan.freqs, seed=RESUME_SEED)
    await bench.setup_dma()
    await bench.apb.write(reg("IRQ_STATUS"), 0xFF)
    await bench.commit(config_for(plan, resolutions=0x3, cand=5.0, trig=7.0))
    await bench.send(data, rounds=range(RESUME_ROUNDS[0], RESUME_ROUNDS[1]),
                     period=LIGHT_ROUND_CYCLES)

    # old sequence numbers after every beam was marked lost
    await bench.idle(RESUME_IDLE[0])
    closed = bench.model.ingest.idle_closes
    status = await bench.apb.read(reg("STATUS"))
    lost = status >> R["STATUS_LOST_LSB"] & 0xF
    await bench.send(data, rounds=range(RESUME_ROUNDS[1], RESUME_ROUNDS[2]))
    resyncs = await bench.read_counter("CNT_RESYNC")
    irq_status = await bench.apb.read(reg("IRQ_STATUS"))
    dut._log.info("%d rounds closed while idle, STATUS.LOST %#x, CNT_RESYNC %d after the "
                  "resumption, IRQ_STATUS %#x", closed, lost, resyncs, irq_status)
    assert closed > 12, f"only {closed} idle closes, so no beam was marked lost"
    assert lost == 0xF, f"STATUS.LOST {lost:#x} after {closed} idle closes"
    assert resyncs == 1, f"CNT_RESYNC {resyncs} after resuming with old sequence numbers"
    assert irq_status >> R["IRQ_INGEST"] & 1, "IRQ_INGEST not latched"

    # a few rounds ahead of the open round
    await bench.idle(RESUME_IDLE[1])
    ahead = bench.model.ingest.open_seq + RESUME_AHEAD - RESUME_ROUNDS[2]
    await bench.send(data, rounds=range(RESUME_ROUNDS[2], RESUME_ROUNDS[3]),
                     seq_of=lambda index: index + ahead)
    await bench.drain(12)
    breaches = await compare_with_model(bench)
    counts = bench.model.ingest.counts
    dut._log.info("model: %d rounds, %d gap spectra, %d resynchronizations, %d lost",
                  counts["ROUNDS"], counts["GAP_FILLED"], counts["RESYNC"], counts["LOST"])
    log_time(dut, "resume after idle", start)
    assert counts["RESYNC"] == 1
    assert_input_rate(bench)
    assert_invariant(breaches)


# ============================================================================
# pytest entries
# ============================================================================
INPUT_TESTS = list(RUN_CYCLES)


@pytest.fixture(scope="module")
def input_runs(request):
    """Run the selected scenarios in parallel on the top build of test_top.py."""
    build_top_unless_built(request)
    order = sorted(selected(request, "testcase"), key=lambda name: -RUN_CYCLES[name])
    with scenario_pool() as pool:
        yield {name: pool.submit(run_scenario, name, ["test_top_input"]) for name in order}


@pytest.mark.parametrize("testcase", INPUT_TESTS)
def test_input(input_runs, testcase):
    failure, wall = input_runs[testcase].result()
    print(f"{testcase}: {wall:.1f} s of wall time")
    if failure is not None:
        raise failure
