# ----------------------------------------------------------------------------
# test_top.py: top-level tests of ovf_top
# ----------------------------------------------------------------------------
import sys
import time
from pathlib import Path

import pytest
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ovf_top_bench import (LIGHT_ROUND_CYCLES, RING_BASE, ROUND_CYCLES,  # noqa: E402
                           Bench, DmaChecker, config_for,
                           event_near, live_round, noise_rounds, pulse_scenario, q88, reg)
import ovf_top_scenarios as recipes                                          # noqa: E402
from ovf_bfm_util import CLOCK_PS, cycle, value, wait_cycles                           # noqa: E402
from ovfmodel import search                                                  # noqa: E402
from ovfmodel.consts import R, TEST_SIZE                                     # noqa: E402
from ovfmodel.frontend import Config                                         # noqa: E402
from ovfmodel.plan import compile_plan                                       # noqa: E402
from ovfmodel.stimulus import Pulse                                          # noqa: E402
from ovfmodel.top import TopModel, spectrum_beats                            # noqa: E402

MID_ROUND_CYCLES = 1600


def log_time(dut, name, start):
    dut._log.info("%s took %.1f s of wall time", name, time.time() - start)


def log_misses(dut, misses):
    for pulse in misses:
        dut._log.warning("missed %s", pulse)


# Simulated cycles of each scenario, used to start the longest runs first
RUN_CYCLES = {
    "test_sensitivity_grid": 7_100_000,
    "test_sensitivity_grid_shuffled": 7_400_000,
    "test_pulses_full_rate": 2_800_000,
    "test_gaps_and_restart": 2_750_000,
    "test_beam_sleep_and_wake": 2_300_000,
    "test_false_alarm_rate": 2_100_000,
    "test_decimation_boundary": 1_900_000,
    "test_plan_change_in_flight": 1_850_000,
    "test_dm0_burst_on_pulse": 950_000,
    "test_every_trial_crosses": 900_000,
    "test_repeat_pulse": 900_000,
    "test_beams_without_plan": 800_000,
    "test_dma_ring_and_errors": 700_000,
    "test_reset_in_traffic": 500_000,
    "test_reset_release": 20_000,
    "test_commit_rules": 100_000,
    "test_register_reset_and_access": 10_000,
    "test_sim_speed": 330_000,
}



def watchdog(testcase):
    """Cycle watchdog: the scenario fails once it runs past twice its simulated length."""
    return {"timeout_time": 2 * RUN_CYCLES[testcase] * CLOCK_PS // 1_000_000,
            "timeout_unit": "us"}


def log_accuracy(dut, wrong):
    for pulse, reason in wrong:
        dut._log.warning("reported point off for %s: %s", pulse, reason)


def assert_invariant(breaches):
    assert not breaches, f"{len(breaches)} crossings of THRESH.TRIG without their trigger in " \
                         f"time, first {breaches[0]}"


class TargetMiss(AssertionError):
    """A detection target that the scenario's KNOWN_MISSES entry names was missed."""


def check_targets(dut, bench, testcase, results, known_misses=None):
    """Fail on the detection targets, checked after every other check of the scenario.

    results maps each target to its failure message, or None where it was met. The
    input-rate condition of the latency bound (CNT_STALL = 0) is added to them. A missed
    target that KNOWN_MISSES (or the known_misses table of another test file) lists for
    the scenario raises TargetMiss, which alone the scenario's expected-failure mark
    excuses. Any other missed target fails as usual.
    """
    known = (KNOWN_MISSES if known_misses is None else known_misses).get(testcase, set())
    results = {**results, "input rate": bench.input_rate_failure()}
    missed = {name: message for name, message in results.items() if message}
    for name, message in missed.items():
        dut._log.warning("target %s missed%s: %s", name, " (known)" if name in known else "",
                         message)
    unknown = [message for name, message in missed.items() if name not in known]
    assert not unknown, "; ".join(unknown)
    if missed:
        raise TargetMiss("; ".join(missed.values()))


async def judge(dut, bench, recipe, **options):
    """Judged pulses without a trigger in time, and those reported off, both logged."""
    misses = await bench.check_pulses(recipe.pulses, recipe.trial_scale)
    log_misses(dut, misses)
    wrong = bench.check_accuracy(recipe.pulses, recipe.trial_scale, **options)
    log_accuracy(dut, wrong)
    return misses, wrong

# ============================================================================
# Registers
# ============================================================================
RESET_VALUES = {
    "ID": R["OVF_ID_VALUE"],
    "PARAMS": (TEST_SIZE.n_beam | (TEST_SIZE.chan_w << 8) | (TEST_SIZE.dm_w << 16)
               | (5 << 24)),
    "STATUS": 0, "IRQ_STATUS": 0, "IRQ_ENABLE": 0, "ERR_STATUS": 0,
    "DMA_CTRL": 0, "DMA_BASE_LO": 0, "DMA_BASE_HI": 0, "DMA_WR_IDX": 0, "DMA_RD_IDX": 0,
    "DMA_STATUS": 0,
}
SHADOW_RESET = ("BEAM_EN", "RES_EN", "NORM_CTRL", "NORM_VAR_MIN", "REQ_CTRL", "RFI_CTRL",
                "RFI_SPEC", "RFI_SK", "MF_CTRL", "MF_VAR_MIN", "THRESH", "CLUSTER_CTRL", "SPP")


async def check_reset_state(bench):
    for name, expected in RESET_VALUES.items():
        assert await bench.apb.read(reg(name)) == expected, name
    assert await bench.apb.read(reg("COMMIT")) == 0
    for name in SHADOW_RESET:
        assert await bench.apb.read(reg(name)) == R["RST_" + name], name
    for index in range(R["N_COUNTERS"]):
        assert await bench.apb.read(R["REG_CNT_BASE"] + 4 * index) == 0, f"counter {index}"


@cocotb.test(**watchdog("test_register_reset_and_access"))
async def test_register_reset_and_access(dut):
    """Reset values, access types, PSLVERR on read-only and unmapped addresses."""
    start = time.time()
    bench = Bench(dut)
    await bench.start()
    await check_reset_state(bench)
    for name in ("ID", "PARAMS", "STATUS", "DMA_WR_IDX"):
        await bench.apb.write(reg(name), 0xFFFFFFFF, expect_error=True)
    assert await bench.apb.read(reg("ID")) == R["OVF_ID_VALUE"]
    for address in (0x004C, 0x0070, 0x0098, R["REG_CNT_BASE"] + 4 * R["N_COUNTERS"]):
        await bench.apb.read(address, expect_error=True)
        await bench.apb.write(address, 1, expect_error=True)

    # shadow write with strobes, window reads as zero
    await bench.apb.write(reg("THRESH"), 0x12345678, strobe=0x5)
    assert await bench.apb.read(reg("THRESH")) == (R["RST_THRESH"] & 0xFF00FF00) | 0x00340078
    assert await bench.apb.read(R["WIN_PLAN"]) == 0
    await bench.apb.write(reg("IRQ_ENABLE"), 0xFF)
    assert await bench.apb.read(reg("IRQ_ENABLE")) == 0xFF
    await bench.check_crossings()
    log_time(dut, "registers", start)


# ============================================================================
# Commit rules
# ============================================================================
@cocotb.test(**watchdog("test_commit_rules"))
async def test_commit_rules(dut):
    """Second commit and plan write while pending fail; an empty commit completes."""
    start = time.time()
    bench = Bench(dut)
    await bench.start()
    plan = compile_plan(max_delay=15)
    config = config_for(plan, beams=0x0)
    await bench.commit(config, wait=False)
    status = await bench.apb.read(reg("STATUS"))
    if status & 1:
        await bench.apb.write(reg("COMMIT"), 1, expect_error=True)
        await bench.apb.write(R["WIN_PLAN"], 0, expect_error=True)
    await bench.wait_commit()
    assert (await bench.apb.read(reg("STATUS")) >> R["STATUS_EPOCH_LSB"]) & 0xF == 1

    # committed threshold stays in force while the shadow changes at once
    data = noise_rounds(8, plan.freqs, seed=3)
    threshold = config.copy(plan_swap=False)
    threshold.regs["BEAM_EN"] = 0xF
    threshold.regs["THRESH"] = 0x0B000700
    await bench.commit(threshold, wait=False)
    await bench.apb.write(reg("THRESH"), 0x01000100)
    await bench.apb.write(reg("COMMIT"), 1, expect_error=True)
    await bench.send(data)
    await bench.wait_commit()
    assert await bench.apb.read(reg("THRESH")) == 0x01000100
    await bench.drain(8)
    bench.check_jobs()
    await bench.check_crossings()
    assert not bench.triggers.events
    log_time(dut, "commit rules", start)


# ============================================================================
# Pulses at full rate
# ============================================================================
@cocotb.test(**watchdog("test_pulses_full_rate"))
async def test_pulses_full_rate(dut):
    """Four beams at full rate with random DMA backpressure; the three invariants."""
    start = time.time()
    axi = {"aw_rate": 0.4, "w_rate": 0.5, "b_rate": 0.5, "b_delay": (0, 20)}
    recipe = recipes.pulses_full_rate()
    pulses = recipe.pulses
    bench = await recipes.run(dut, recipe, axi=axi)
    jobs = bench.check_jobs()
    compared = bench.check_trials()
    assert compared > 0, "no warm trial block was compared"
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    records = bench.check_records()
    spectra = await bench.read_counter("CNT_SPECTRA")
    dropped = await bench.read_counter("CNT_DROPPED")
    lost = {name: await bench.read_counter(name)
            for name in ("CNT_STALL", "CNT_LATE", "CNT_BAD_PACKET", "CNT_GAP_FILLED")}

    # the drain's own late packets
    lost["CNT_LATE"] -= bench.keepalives
    misses, wrong = await judge(dut, bench, recipe)
    false = bench.unmatched_triggers(pulses, recipe.trial_scale)
    for event in false:
        dut._log.warning("trigger matching no pulse %s", event)
    dut._log.info("%d jobs, %d trial blocks compared, %d records, longest TREADY stall %d "
                  "cycles, %d stalled cycles, input counters %s", jobs, compared, records,
                  bench.source.longest_stall, bench.source.stall_cycles, lost)
    dut._log.info("largest trigger latency %.1f rounds over %d pulses found",
                  max(bench.latencies, default=0.0), len(bench.latencies))
    log_time(dut, "pulses at full rate", start)
    assert spectra == bench.sent_packets, f"CNT_SPECTRA {spectra}, sent {bench.sent_packets}"
    assert not any(lost.values()), f"input counters not zero: {lost}"
    assert dropped == 0, f"{dropped} records dropped"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_pulses_full_rate", {
        "trigger": f"{len(misses)} of {len(pulses)} pulses missed" if misses else None,
        "accuracy": f"{len(wrong)} of {len(pulses)} pulses reported off in DM or time"
                    if wrong else None})


# ============================================================================
# Corner cases of the data path
# ============================================================================
@cocotb.test(**watchdog("test_dm0_burst_on_pulse"))
async def test_dm0_burst_on_pulse(dut):
    """Broadband bursts at DM 0 inside the sweeps of real pulses."""
    start = time.time()
    recipe = recipes.dm0_burst_on_pulse()
    pulses = recipe.pulses
    bench = await recipes.run(dut, recipe)
    bench.check_jobs()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    bench.check_records()
    misses, wrong = await judge(dut, bench, recipe)
    false = bench.unmatched_triggers(pulses, recipe.trial_scale)
    low_dm = [r for r in bench.model.records if r.delay_min < 4]
    dut._log.info("%d bursts, %d records at delay below 4, spectra clipped %d",
                  len(recipe.bursts), len(low_dm), await bench.read_counter("CNT_SPEC_CLIP"))
    log_time(dut, "DM 0 bursts", start)
    assert not false, f"triggers matching no pulse: {false}"
    assert not low_dm, f"{len(low_dm)} records at DM 0"
    assert not misses, f"{len(misses)} of {len(pulses)} pulses missed"
    assert not wrong, f"{len(wrong)} of {len(pulses)} pulses reported off in DM or time"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_dm0_burst_on_pulse", {})


@cocotb.test(**watchdog("test_decimation_boundary"))
async def test_decimation_boundary(dut):
    """Pulses whose edges fall in the middle of x2 and x4 samples."""
    start = time.time()
    recipe = recipes.decimation_boundary()
    plan, pulses, data, until = recipe.plan, recipe.pulses, recipe.data, recipe.until
    bench = await recipes.run(dut, recipe)
    bench.check_jobs()
    compared = bench.check_trials()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    bench.check_records()
    misses, wrong = await judge(dut, bench, recipe, until=until)
    weak, wrong_res = [], []
    for pulse, res in zip(pulses, recipe.placed):
        found = [r for r in bench.model.records
                 if event_near(r, pulse, slack=64) and r.time < until[id(pulse)]]
        best = max(found, key=lambda r: r.snr, default=None)
        optimum = search.pulse_optimum(data[:until[id(pulse)]], plan, pulse,
                                       resolutions=(0, 1, 2))[0]
        ratio = best.snr / 256.0 / optimum if best else 0.0
        latency = bench.pulse_latency.get(id(pulse))
        dut._log.info("delay %5.1f width %4.1f placed at x%d: found at x%s, optimum %.2f, "
                      "ratio %.2f, trigger latency %s spectra", pulse.dm_delay, pulse.width,
                      1 << res, (1 << best.res) if best else "-", optimum, ratio,
                      "none" if latency is None else f"{latency:.1f}")
        if ratio < 0.75:
            weak.append((pulse.dm_delay, pulse.width, round(ratio, 2)))
        if pulse.dm_delay > 31 * (1 << (res - 1)) and (best is None or best.res < res):
            wrong_res.append((pulse.dm_delay, pulse.width))
    dut._log.info("%d trial blocks compared", compared)
    log_time(dut, "decimation boundary", start)
    assert compared > 0, "no warm trial block was compared"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_decimation_boundary", {
        "trigger": f"{len(misses)} of {len(pulses)} pulses missed" if misses else None,
        "resolution": f"pulses beyond the finer ranges not found at their resolution: "
                      f"{wrong_res}" if wrong_res else None,
        "sensitivity": f"pulses below 75% of the optimum: {weak}" if weak else None,
        "accuracy": f"{len(wrong)} of {len(pulses)} pulses reported off in DM or time"
                    if wrong else None})


@cocotb.test(**watchdog("test_every_trial_crosses"))
async def test_every_trial_crosses(dut):
    """A stretch in which every trial crosses the candidate threshold."""
    start = time.time()
    bench = Bench(dut, seed=61)
    await bench.start()
    plan = compile_plan(max_delay=31)
    data = noise_rounds(300, plan.freqs, seed=61)
    config = config_for(plan, resolutions=0x7)
    await bench.setup_dma()
    await bench.commit(config)
    await bench.send(data, rounds=range(0, 200), period=ROUND_CYCLES)
    flood = config.copy(plan_swap=False)
    flood.regs["THRESH"] = (q88(10.0) << R["THR_TRIG_LSB"]) | 0
    await bench.commit(flood, wait=False)
    await bench.send(data, rounds=range(200, 212))
    await bench.wait_commit()
    await bench.commit(config.copy(plan_swap=False), wait=False)
    await bench.send(data, rounds=range(212, 300))
    await bench.drain()
    bench.check_jobs()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    written = bench.check_records(allow_drops=True)
    counts = bench.model.clusterer.counts
    points = await bench.read_counter("CNT_POINTS")
    clusters = await bench.read_counter("CNT_CLUSTERS")
    early = await bench.read_counter("CNT_EARLY_CLOSE")
    records = await bench.read_counter("CNT_RECORDS")
    dropped = await bench.read_counter("CNT_DROPPED")
    spectra = await bench.read_counter("CNT_SPECTRA")
    dut._log.info("points %d, clusters %d, early %d, records %d written %d, dropped %d, "
                  "longest TREADY stall %d", points, clusters, early, records, written, dropped,
                  bench.source.longest_stall)
    log_time(dut, "every trial crosses", start)
    assert points == counts["POINTS"], f"CNT_POINTS {points}, model {counts['POINTS']}"
    assert clusters == counts["CLUSTERS"], f"CNT_CLUSTERS {clusters}, model {counts['CLUSTERS']}"
    assert early == counts["EARLY_CLOSE"], f"CNT_EARLY_CLOSE {early}, model " \
                                           f"{counts['EARLY_CLOSE']}"
    assert records + dropped == clusters, "a closed record was neither written nor dropped"
    assert spectra == bench.sent_packets, f"CNT_SPECTRA {spectra}, sent {bench.sent_packets}"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_every_trial_crosses", {})


# ============================================================================
# DMA at the top level
# ============================================================================
DMA_LOG2 = 2
DMA_ERROR_BURST = 6
DMA_POLL_CYCLES = 3000
DMA_RESPONSE_DELAY = (4000, 8000)
DMA_AWAY_ROUNDS = (240, 300)


@cocotb.test(**watchdog("test_dma_ring_and_errors"))
async def test_dma_ring_and_errors(dut):
    """Nearly full ring, four bursts outstanding and an error response, under backpressure."""
    start = time.time()
    axi = {"aw_rate": 0.6, "w_rate": 0.5, "b_rate": 0.2, "b_delay": DMA_RESPONSE_DELAY,
           "error_for": lambda index: 2 if index == DMA_ERROR_BURST else 0}
    recipe = recipes.dma_ring_and_errors()
    pulses = recipe.pulses
    commit, send = recipe.steps
    bench = Bench(dut, seed=recipe.seed, axi=axi)
    await bench.start()
    await bench.setup_dma(log2=DMA_LOG2)
    await recipes.play(bench, recipe, [commit])
    sending = cocotb.start_soon(recipes.play(bench, recipe, [send]))

    # Software frees the whole ring often, so that a group of eight records finds it empty
    # and leaves back to back while the slave holds its responses. It stays away for a
    # stretch around the third group, so that the ring fills and records are dropped.
    cleared = False
    full_seen = False
    size = 1 << DMA_LOG2
    read_index = 0
    while not sending.done():
        await wait_cycles(DMA_POLL_CYCLES)
        away = DMA_AWAY_ROUNDS[0] <= max(bench.round_cycle, default=0) < DMA_AWAY_ROUNDS[1]
        written = await bench.apb.read(reg("DMA_WR_IDX"))
        full_seen |= (written - read_index) % (1 << 16) == size
        if not away:
            await bench.write_read_index(written)
            read_index = written
        status = await bench.apb.read(reg("DMA_STATUS"))
        if status & 1 and not cleared and not bench.axi.busy():
            await bench.apb.write(reg("DMA_STATUS"), 1)
            bench.register_events.append((cycle() - 1, "clear", 1))
            cleared = True
    await bench.drain(60)
    written = await bench.apb.read(reg("DMA_WR_IDX"))
    await bench.write_read_index(written)
    await bench.drain(20)

    bench.check_jobs()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    bench.check_records(allow_drops=True)
    wrong = bench.check_accuracy(pulses, recipe.trial_scale, slack=recipe.slack)
    log_accuracy(dut, wrong)
    words = [burst_words for _, burst_words, _ in bench.axi.bursts]
    checker = DmaChecker(RING_BASE, DMA_LOG2, words)
    model = checker.replay(bench.axi.aw_events, bench.axi.b_events, bench.register_events)
    for error in checker.errors:
        dut._log.error(error)
    size = 1 << DMA_LOG2
    for offset in range(min(size, model.wr_idx)):
        slot = (model.wr_idx - 1 - offset) % (1 << 16)
        host = bench.axi.read_record(RING_BASE + 32 * (slot % size))
        assert host == model.published[-1 - offset], f"ring slot {slot} holds the wrong record"
    wr_idx = await bench.apb.read(reg("DMA_WR_IDX"))
    records = await bench.read_counter("CNT_RECORDS")
    dropped = await bench.read_counter("CNT_DROPPED")
    clusters = await bench.read_counter("CNT_CLUSTERS")
    axi_errors = await bench.read_counter("CNT_AXI_ERR")
    irq_status = await bench.apb.read(reg("IRQ_STATUS"))
    dut._log.info("%d bursts, %d OKAY published, %d dropped, %d clusters, most outstanding %d",
                  len(bench.axi.aw_events), records, dropped, clusters,
                  checker.most_outstanding)
    dut._log.info("addresses (cycle, outstanding after it): %s", checker.issues)
    log_time(dut, "DMA ring and errors", start)
    assert not checker.errors, f"{len(checker.errors)} ring rule violations"
    assert cleared, "the error response was never seen"
    assert full_seen, "the ring never filled"
    assert dropped > 0, "no record was dropped"
    assert checker.most_outstanding == 4, f"at most {checker.most_outstanding} outstanding"
    assert wr_idx == model.wr_idx, f"DMA_WR_IDX {wr_idx}, model {model.wr_idx}"
    assert records == model.records_ok, f"CNT_RECORDS {records}, model {model.records_ok}"
    assert axi_errors == 1, f"CNT_AXI_ERR {axi_errors}"
    assert records + dropped == clusters, "a closed record was neither written nor dropped"
    assert irq_status >> R["IRQ_AXI_ERR"] & 1, "IRQ_AXI_ERR not latched"
    assert not wrong, f"{len(wrong)} of {len(pulses)} pulses reported off in DM or time"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_dma_ring_and_errors", {})


# ============================================================================
# Stream corner cases
# ============================================================================
@cocotb.test(**watchdog("test_gaps_and_restart"))
async def test_gaps_and_restart(dut):
    """Lost packet, long-silent beam, sequence restart at 0, gap flags in records."""
    start = time.time()
    recipe = recipes.gaps_and_restart()
    judged = recipe.pulses
    bench = await recipes.run(dut, recipe, source_gaps=0.05)
    bench.check_jobs()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    bench.check_records()
    resyncs = await bench.read_counter("CNT_RESYNC")
    lost_count = await bench.read_counter("CNT_LOST")
    misses, wrong = await judge(dut, bench, recipe)
    log_time(dut, "gaps and restart", start)
    assert resyncs >= 1
    assert lost_count >= 1
    assert judged, "no pulse in a live stretch"
    assert not misses, f"{len(misses)} of {len(judged)} pulses missed"
    assert not wrong, f"{len(wrong)} of {len(judged)} pulses reported off in DM or time"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_gaps_and_restart", {})


@cocotb.test(**watchdog("test_plan_change_in_flight"))
async def test_plan_change_in_flight(dut):
    """A plan swap while sweeps are in flight: no trigger from mixed sums."""
    start = time.time()
    recipe = recipes.plan_change_in_flight()
    judged = recipe.pulses
    bench = await recipes.run(dut, recipe, dma=False)
    bench.check_jobs()
    bench.check_trials()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    misses, wrong = await judge(dut, bench, recipe)
    dut._log.info("%d of %d pulses judged after the swap", len(judged), len(recipe.injected))
    log_time(dut, "plan change", start)
    assert judged, "no pulse after the new plan's streams are live"
    assert not misses, f"{len(misses)} of {len(judged)} pulses missed"
    assert not wrong, f"{len(wrong)} of {len(judged)} pulses reported off in DM or time"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_plan_change_in_flight", {})


@cocotb.test(**watchdog("test_beam_sleep_and_wake"))
async def test_beam_sleep_and_wake(dut):
    """Beam 2 disabled (clock-gated, asleep) and enabled again."""
    start = time.time()
    recipe = recipes.beam_sleep_and_wake()
    pulses = recipe.pulses
    bench = await recipes.run(dut, recipe, dma=False)
    bench.check_jobs()
    bench.check_trials()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    misses, wrong = await judge(dut, bench, recipe)
    log_time(dut, "sleep and wake", start)
    assert not misses, f"{len(misses)} of {len(pulses)} pulses missed, " \
                       f"{sum(p.beam == 2 for p in misses)} of them in beam 2"
    assert not wrong, f"{len(wrong)} of {len(pulses)} pulses reported off in DM or time"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_beam_sleep_and_wake", {})


# ============================================================================
# Repeated pulse
# ============================================================================
@cocotb.test(**watchdog("test_repeat_pulse"))
async def test_repeat_pulse(dut):
    """Two pulses at one DM in every beam, the second 96 spectra after the first ends."""
    start = time.time()
    recipe = recipes.repeat_pulse()
    plan, pulses, data = recipe.plan, recipe.pulses, recipe.data
    bench = await recipes.run(dut, recipe)
    bench.check_jobs()
    breaches = await bench.crossing_failures()
    bench.check_triggers()
    bench.check_records()
    misses, wrong = await judge(dut, bench, recipe)
    weak = []
    for index, pulse in enumerate(pulses):
        found = [r for r in bench.model.records if event_near(r, pulse, slack=32)]
        optimum = search.pulse_optimum(data, plan, pulse, resolutions=(0,), slack=32)[0]
        ratio = max((r.snr for r in found), default=0) / 256.0 / optimum
        dut._log.info("beam %d delay %5.1f width %4.1f %s pulse: ratio %.2f", pulse.beam,
                      pulse.dm_delay, pulse.width, "second" if index % 2 else "first", ratio)
        if index % 2 and ratio < 0.75:
            weak.append((pulse.beam, pulse.dm_delay, pulse.width, round(ratio, 2)))
    log_time(dut, "repeated pulse", start)
    assert_invariant(breaches)
    check_targets(dut, bench, "test_repeat_pulse", {
        "trigger": f"{len(misses)} of {len(pulses)} pulses missed" if misses else None,
        "sensitivity": f"second pulses below 75% of the optimum: {weak}" if weak else None,
        "accuracy": f"{len(wrong)} of {len(pulses)} pulses reported off in DM or time"
                    if wrong else None})


# ============================================================================
# Beams enabled without a plan
# ============================================================================
@cocotb.test(**watchdog("test_beams_without_plan"))
async def test_beams_without_plan(dut):
    """After reset, beams enabled by a commit without PLAN_SWAP: the unwritten plan never runs."""
    start = time.time()
    bench = Bench(dut, seed=81)
    await bench.start()
    plan = compile_plan()
    settle = 200
    pulses = [Pulse(beam, 40.0 + 20.0 * beam, 2.0, 120.5 + 5 * beam, 30.0)
              for beam in range(TEST_SIZE.n_beam)]
    live = settle + live_round(plan, 0)
    pulses += [Pulse(beam, 40.0 + 20.0 * beam, 2.0, live + 140.5 + 5 * beam, 30.0)
               for beam in range(TEST_SIZE.n_beam)]
    data = noise_rounds(live + 260, plan.freqs, pulses, seed=81)
    await bench.setup_dma()

    # A job whose plan copy is not loaded runs no operation. The model's engine is given
    # that rule here, because it holds no plan until the first swap.
    engine = bench.model.engine
    run_job = engine.run_job
    engine.run_job = lambda job: [] if engine.plan is None else run_job(job)

    # no plan or mask word written since reset, static masks read as zero
    unloaded = config_for(plan, resolutions=0x1, cand=3.0, trig=3.0, rfi_ctrl=0)
    unloaded.plan_swap = False
    await bench.commit(unloaded)
    bench.watch_trials(0, settle)
    await bench.send(data, rounds=range(0, settle), period=LIGHT_ROUND_CYCLES)
    await bench.drain(40)
    values = [beat for beat in bench.trials.beats if not beat["mark"]]
    jobs = [beat for beat in bench.jobs.beats if beat["beams"] and not beat["cfg"]]
    counts = {name: await bench.read_counter(name)
              for name in ("CNT_JOBS", "CNT_POINTS", "CNT_CLUSTERS", "CNT_MASKED",
                           "CNT_PLAN_ERR", "CNT_TRIGGERS")}
    errors = await bench.apb.read(reg("ERR_STATUS"))
    written = await bench.apb.read(reg("DMA_WR_IDX"))
    dut._log.info("%d jobs queued, %d trial values, counters %s, ERR_STATUS %#x", len(jobs),
                  len(values), counts, errors)
    assert len(jobs) >= settle - 8, f"{len(jobs)} jobs for {settle} rounds"
    assert not values, f"{len(values)} trial values from an unloaded plan"
    assert not bench.triggers.events, "trigger from an unloaded plan"
    assert written == 0, f"DMA_WR_IDX {written}"
    assert errors == 0, f"ERR_STATUS {errors:#x}"
    for name in ("CNT_POINTS", "CNT_CLUSTERS", "CNT_MASKED", "CNT_PLAN_ERR", "CNT_TRIGGERS"):
        assert counts[name] == 0, f"{name} {counts[name]}"

    # a plan swap then runs the written plan and finds the later pulses
    await bench.commit(config_for(plan, resolutions=0x1))
    await bench.send(data, rounds=range(settle, data.shape[0]), period=LIGHT_ROUND_CYCLES)
    await bench.drain(80)
    later = pulses[TEST_SIZE.n_beam:]
    misses = await bench.check_pulses(later, recipes.FULL_SCALE)
    log_misses(dut, misses)
    breaches = await bench.crossing_failures()
    log_time(dut, "beams without a plan", start)
    assert not misses, f"{len(misses)} of {len(later)} pulses missed after the plan swap"
    assert_invariant(breaches)
    check_targets(dut, bench, "test_beams_without_plan", {})


# ============================================================================
# Simulation speed
# ============================================================================
SPEED_ROUNDS = 60


def log_speed(dut, name, first_cycle, times):
    cycles = cycle() - first_cycle
    wall = time.time() - times[0]
    cpu = time.process_time() - times[1]
    dut._log.info("speed, %s: %d cycles, %.0f cycles per CPU second, %.0f per wall second",
                  name, cycles, cycles / max(cpu, 1e-9), cycles / max(wall, 1e-9))


@cocotb.test(**watchdog("test_sim_speed"))
async def test_sim_speed(dut):
    """Cycles per CPU second idle, at full rate with monitors idle, and with monitors on."""
    bench = Bench(dut, seed=11)
    await bench.start(monitors=False)
    first, times = cycle(), (time.time(), time.process_time())
    await wait_cycles(20000)
    log_speed(dut, "idle after reset", first, times)
    plan, pulses, data = pulse_scenario(seed=1)
    await bench.setup_dma()
    await bench.commit(config_for(plan, resolutions=0x1F))
    first, times = cycle(), (time.time(), time.process_time())
    await bench.send(data, rounds=range(0, SPEED_ROUNDS), period=ROUND_CYCLES,
                     feed_model=False)
    log_speed(dut, "full rate, monitors idle", first, times)
    bench.start_monitors()
    bench.watch_trials(SPEED_ROUNDS, SPEED_ROUNDS)
    first, times = cycle(), (time.time(), time.process_time())
    await bench.send(data, rounds=range(SPEED_ROUNDS, 2 * SPEED_ROUNDS), period=ROUND_CYCLES,
                     feed_model=False)
    log_speed(dut, "full rate, monitors on", first, times)


# ============================================================================
# Reset in mid-traffic
# ============================================================================
QUIET_IN_RESET = ("s_axis_tready", "pready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready",
                  "trig_valid", "irq")
READY_AFTER_RESET = ("s_axis_tready", "m_axi_bready")
OUTPUT_PORTS = QUIET_IN_RESET + (
    "prdata", "pslverr", "m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize",
    "m_axi_awburst", "m_axi_awlock", "m_axi_awcache", "m_axi_awprot", "m_axi_awqos",
    "m_axi_wdata", "m_axi_wstrb", "m_axi_wlast", "trig_beam", "trig_res", "trig_trial",
    "trig_width", "trig_snr", "trig_time")

# Falling edges counted from the one at which rst_n rises. The internal reset ends on
# rising edge 2, so falling edge 2 lies in the first cycle after it and falling edge 3 in
# the second.
FIRST_CYCLE_EDGE = 2
READY_EDGE = 3
SHORT_RESET_PS = 600
RESET_PHASE_PS = 300


def sample_ports(dut, names, when):
    """Values of the given outputs; X or Z fails, because the value has to be known."""
    values = {}
    for name in names:
        raw = getattr(dut, name).value
        assert raw.is_resolvable, f"{name} is {raw} {when}"
        values[name] = int(raw)
    return values


def check_quiet(dut, when):
    values = sample_ports(dut, QUIET_IN_RESET, when)
    high = [name for name, bit in values.items() if bit]
    assert not high, f"{', '.join(high)} high {when}"


async def hold_reset(dut, cycles):
    """rst_n is already low: the listed outputs stay low and known at every falling edge."""
    for index in range(cycles):
        await FallingEdge(dut.clk)
        await ReadOnly()
        check_quiet(dut, f"in cycle {index + 1} of rst_n low")
    await FallingEdge(dut.clk)


async def leave_reset(dut, header, apb_setup_edge):
    """Release rst_n at this falling edge and check each port against the reset rules.

    A header beat is offered from falling edge 1, while the synchronizer still holds
    the internal reset, and must be taken exactly at the rising edge after READY_EDGE.
    An APB read of ID starts its setup phase at apb_setup_edge (1 puts its access phase
    in the first cycle after the internal reset) and must complete after one wait state.
    Every output is known from falling edge FIRST_CYCLE_EDGE on.
    """
    dut.rst_n.value = 1
    await ReadOnly()
    check_quiet(dut, "as rst_n rises")
    offered = taken = completed = False
    access_edge = apb_setup_edge + 1
    last_edge = max(READY_EDGE, access_edge + 1)
    for edge in range(1, last_edge + 1):
        await FallingEdge(dut.clk)

        # drive
        if edge == 1:
            dut.s_axis_tdata.value = header
            dut.s_axis_tlast.value = 0
            dut.s_axis_tvalid.value = 1
            offered = True
        elif taken:
            dut.s_axis_tvalid.value = 0
        if edge == apb_setup_edge:
            dut.paddr.value = reg("ID")
            dut.pwrite.value = 0
            dut.pstrb.value = 0
            dut.psel.value = 1
            dut.penable.value = 0
        elif edge == access_edge:
            dut.penable.value = 1
        await ReadOnly()

        # sample what the next rising edge takes
        when = f"at falling edge {edge} after rst_n rose"
        if edge < FIRST_CYCLE_EDGE:
            check_quiet(dut, when)
            continue
        ports = sample_ports(dut, OUTPUT_PORTS, when)
        if edge < READY_EDGE:
            early = [name for name in READY_AFTER_RESET if ports[name]]
            assert not early, f"{', '.join(early)} high in the first cycle after the internal " \
                              f"reset ends"
        elif edge == READY_EDGE:
            late = [name for name in READY_AFTER_RESET if not ports[name]]
            assert not late, f"{', '.join(late)} low in the second cycle after the internal " \
                             f"reset ends"
        assert not (ports["m_axi_awvalid"] or ports["m_axi_wvalid"]), "a burst after reset"
        assert not (ports["trig_valid"] or ports["irq"]), "trigger or irq after reset"
        if offered and not taken and ports["s_axis_tready"]:
            assert edge == READY_EDGE, f"header taken at falling edge {edge}"
            taken = True
        if edge == access_edge:
            assert not ports["pready"], "APB read after reset completed without a wait state"
        elif edge == access_edge + 1:
            assert ports["pready"], "APB read after reset not complete after one wait state"
            assert ports["prdata"] == R["OVF_ID_VALUE"] and not ports["pslverr"], \
                f"APB read of ID after reset: {ports['prdata']:#x}, PSLVERR {ports['pslverr']}"
            completed = True
    assert taken and completed
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.s_axis_tvalid.value = 0


@cocotb.test(**watchdog("test_reset_release"))
async def test_reset_release(dut):
    """Power-on and short resets alone: quiet in reset, ports ready on the stated cycle."""
    start = time.time()
    bench = Bench(dut, seed=17)
    data = noise_rounds(2, compile_plan(max_delay=15).freqs, seed=17)
    dut.rst_n.value = 1
    dut.clk.value = 0
    await Timer(1, unit="ps")
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2 + 1).start(start_high=False)

    # power-on reset, asserted between clock edges from random initial state
    await wait_cycles(3)
    await RisingEdge(dut.clk)
    await Timer(RESET_PHASE_PS, unit="ps")
    dut.rst_n.value = 0
    await ReadOnly()
    check_quiet(dut, "as rst_n falls, before any clock edge")
    await hold_reset(dut, 5)
    dut.m_axi_awready.value = 1
    dut.m_axi_wready.value = 1
    beats = spectrum_beats(0, 5, data[0, 0])
    await leave_reset(dut, beats[0][0], apb_setup_edge=FIRST_CYCLE_EDGE - 1)
    cocotb.start_soon(bench.crossings.run())
    for tdata, tlast in beats[1:]:
        await bench.source.send_beat(tdata, tlast)
    bench.model.packet(0, 5, data[0, 0])
    await wait_cycles(200)
    assert await bench.read_counter("CNT_SPECTRA") == 1
    assert await bench.read_counter("CNT_DISABLED") == 1
    assert await bench.apb.read(reg("IRQ_STATUS")) == 0

    # a commit with no beam completes at once and raises irq
    await bench.apb.write(reg("IRQ_ENABLE"), 0xFF)
    await bench.apb.write(reg("COMMIT"), 1 << R["COMMIT_GO"])
    bench.model.commit(Config())
    await bench.wait_commit(limit_rounds=4)
    await wait_cycles(4)
    assert value(dut.irq) == 1, "no irq for COMMIT_DONE"
    await bench.check_crossings()

    # a reset shorter than one clock period, with irq high and the APB setup phase in
    # the second cycle after it
    await RisingEdge(dut.clk)
    await Timer(RESET_PHASE_PS, unit="ps")
    dut.rst_n.value = 0
    await ReadOnly()
    check_quiet(dut, "as a short reset starts")
    await Timer(SHORT_RESET_PS - RESET_PHASE_PS, unit="ps")
    await ReadOnly()
    check_quiet(dut, "in a short reset")
    await FallingEdge(dut.clk)
    beats = spectrum_beats(1, 9, data[1, 1])
    await leave_reset(dut, beats[0][0], apb_setup_edge=READY_EDGE)
    bench.model = TopModel(TEST_SIZE, Config(), 18)
    bench.crossings.events.clear()
    for tdata, tlast in beats[1:]:
        await bench.source.send_beat(tdata, tlast)
    bench.model.packet(1, 9, data[1, 1])
    await wait_cycles(200)
    assert await bench.apb.read(reg("IRQ_ENABLE")) == 0
    assert await bench.apb.read(reg("IRQ_STATUS")) == 0
    assert (await bench.apb.read(reg("STATUS")) >> R["STATUS_EPOCH_LSB"]) & 0xF == 0
    assert await bench.read_counter("CNT_SPECTRA") == 1
    assert await bench.read_counter("CNT_DISABLED") == 1
    assert value(dut.irq) == 0
    await bench.check_crossings()
    log_time(dut, "reset release", start)


@cocotb.test(**watchdog("test_reset_in_traffic"))
async def test_reset_in_traffic(dut):
    """Reset with packets, APB, bursts and responses in flight, then every port at once."""
    start = time.time()
    axi = {"aw_rate": 0.3, "w_rate": 0.3, "b_rate": 0.3, "b_delay": (10, 40)}
    bench = Bench(dut, seed=13, axi=axi)
    await bench.start()
    plan = compile_plan(max_delay=15)
    await bench.setup_dma(log2=3)
    await bench.apb.write(reg("IRQ_ENABLE"), 0xFF)
    await bench.commit(config_for(plan, resolutions=0x1, cand=3.0, trig=3.0))
    data = noise_rounds(200, plan.freqs, seed=5)

    # reset lands while packets are sent and a burst address waits for AWREADY
    sender = cocotb.start_soon(bench.send(data, rounds=range(0, 160),
                                          period=LIGHT_ROUND_CYCLES))
    while True:
        await RisingEdge(dut.m_axi_awvalid)
        await FallingEdge(dut.clk)
        if value(dut.m_axi_awvalid) and bench.round_cycle:
            break
    busy = bench.axi.busy()
    active = [name for name in QUIET_IN_RESET if value(getattr(dut, name))]
    dut.rst_n.value = 0
    sender.cancel()
    dut.s_axis_tvalid.value = 0
    bench.axi.reset()
    await ReadOnly()
    check_quiet(dut, "as rst_n falls in traffic")
    dut._log.info("outputs high as reset was asserted: %s", ", ".join(active) or "none")

    # every port takes a transfer from the second cycle after the internal reset
    await hold_reset(dut, 4)
    bench.model = TopModel(TEST_SIZE, Config(), 14)
    bench.triggers.events.clear()
    bench.crossings.events.clear()
    bench.jobs.beats.clear()
    bench.job_writes.beats.clear()
    bench.axi.bursts.clear()
    bench.round_cycle.clear()
    first = [spectrum_beats(beam, 999, data[0, beam]) for beam in range(TEST_SIZE.n_beam)]
    dut.m_axi_awready.value = 1
    dut.m_axi_wready.value = 1
    await leave_reset(dut, first[0][0][0], apb_setup_edge=FIRST_CYCLE_EDGE)

    # the rest of round 999, which no beam is enabled for yet
    for tdata, tlast in first[0][1:]:
        await bench.source.send_beat(tdata, tlast)
    for beats in first[1:]:
        await bench.source.send_packet(beats)
    for beam in range(TEST_SIZE.n_beam):
        bench.model.packet(beam, 999, data[0, beam])
    await wait_cycles(400)
    assert await bench.read_counter("CNT_SPECTRA") == TEST_SIZE.n_beam
    assert await bench.read_counter("CNT_DISABLED") == TEST_SIZE.n_beam
    assert await bench.apb.read(reg("DMA_WR_IDX")) == 0
    assert await bench.apb.read(reg("BEAM_EN")) == 0
    assert await bench.apb.read(reg("IRQ_STATUS")) == 0

    # a fresh configuration detects again, compared with a fresh model
    await bench.setup_dma(log2=3)
    await bench.commit(config_for(plan, resolutions=0x1, cand=3.0, trig=3.0))
    await bench.send(data, rounds=range(1, 200), first_seq=999)
    await bench.drain(40)
    bench.check_jobs()
    await bench.check_crossings()
    bench.check_triggers()
    bench.check_records(allow_drops=True)
    log_time(dut, "reset in traffic", start)
    assert busy, "the DMA was idle when reset was asserted"
    assert "m_axi_awvalid" in active, "no burst address offered when reset was asserted"


# ============================================================================
# pytest entries
# ============================================================================
TOP_TESTS = [
    "test_register_reset_and_access",
    "test_commit_rules",
    "test_beams_without_plan",
    "test_reset_release",
    "test_reset_in_traffic",
    "test_dma_ring_and_errors",
    "test_every_trial_crosses",
    "test_dm0_burst_on_pulse",
    "test_decimation_boundary",
    "test_gaps_and_restart",
    "test_plan_change_in_flight",
    "test_beam_sleep_and_wake",
    "test_repeat_pulse",
    "test_pulses_full_rate",
    "test_sensitivity_grid",
    "test_sensitivity_grid_shuffled",
    "test_false_alarm_rate",
    "test_sim_speed",
]

# Scenarios outside the time budget of make test, run by make test-long
LONG_TESTS = {
    "test_sensitivity_grid",
    "test_sensitivity_grid_shuffled",
    "test_false_alarm_rate",
}

# Tests that fail on the current design, each listed in the README's known issues.
KNOWN_FAILING = {
    "test_decimation_boundary": "the second width-48 and width-96 pulses at 0.66 and 0.52 of the "
                                "optimum, and the second width-96 pulse (S/N 7.9, below "
                                "THRESH.TRIG) without a trigger and reported 5.71 x4 trials off in "
                                "DM, because its whole ridge forms one cluster and noise picks "
                                "the peak along it (LC-11)",
    "test_pulses_full_rate": "two of sixteen pulses reported 1.15 and 1.20 trials off in DM at x4, "
                             "the second also one sample early, their triggers matching no "
                             "pulse",
    "test_repeat_pulse": "both width-16 pulses reported 2 and 3 trials off in DM and 3 samples "
                         "early, at x1, the only resolution enabled",
    "test_sensitivity_grid": "two of 38 pulses reported outside one trial or one sample, "
                             "without a matching trigger, and 223 crossings of THRESH.TRIG "
                             "triggered later than 64 spectra",
    "test_sensitivity_grid_shuffled": "three of 38 pulses reported outside one trial or one "
                                      "sample, two of them without a matching trigger, and 218 "
                                      "crossings of THRESH.TRIG triggered later than 64 "
                                      "spectra",
}

# Detection targets that each marked scenario misses. Only a miss of these raises
# TargetMiss, so a failure of any other check fails CI.
KNOWN_MISSES = {
    "test_decimation_boundary": {"trigger", "sensitivity", "accuracy"},
    "test_pulses_full_rate": {"trigger", "accuracy"},
    "test_repeat_pulse": {"trigger", "accuracy"},
    "test_sensitivity_grid": {"invariant", "accuracy"},
    "test_sensitivity_grid_shuffled": {"invariant", "accuracy"},
}

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "common"))
from ovf_build import build_dir_of, run_sim                                   # noqa: E402
from ovf_top_build import BUILD_NAME, build_top, scenario_pool, selected     # noqa: E402


class ScenarioFailure(AssertionError):
    """A scenario ran to its end and one of its checks failed."""


class KnownMiss(ScenarioFailure):
    """A scenario ran to its end and failed only on detection targets it is known to miss."""


def run_scenario(testcase, modules=("test_top", "test_top_detect")):
    """Run one scenario of the cocotb modules in its own simulator process.

    Returns (failure, wall time). failure is None, a ScenarioFailure, or a
    RuntimeError when the simulator died, left no results or hit its cycle
    watchdog, which no expected-failure mark may excuse.
    """
    run_dir = build_dir_of(BUILD_NAME) / "runs" / testcase
    log = run_dir / "sim.log"
    start = time.time()
    kind, message = None, None
    try:
        total, failed = run_sim("ovf_top", list(modules), BUILD_NAME,
                                testcase=testcase, test_dir=HERE, run_dir=run_dir, log_file=log)
        if total == 0:
            kind, message = RuntimeError, f"{testcase}: no cocotb test ran"
        elif failed:
            kind, message = ScenarioFailure, f"{testcase}: {failed} of {total} cocotb tests failed"
    except BaseException as error:      # the runner exits when the simulator dies
        kind, message = RuntimeError, f"{testcase}: simulator run ended with {error!r}"
    wall = time.time() - start
    run_dir.mkdir(parents=True, exist_ok=True)
    (run_dir / "wall_time").write_text(f"{wall:.1f}\n")
    if kind is None:
        return None, wall
    text = log.read_text(errors="replace") if log.exists() else ""
    if "SimTimeoutError" in text:
        kind, message = RuntimeError, f"{testcase}: cycle watchdog expired"
    elif "SimFailure" in text:
        kind, message = RuntimeError, f"{testcase}: the simulator stopped the test"
    elif kind is ScenarioFailure and total == failed == 1 and "TargetMiss: " in text:
        kind = KnownMiss
    tail = "\n".join(text.splitlines()[-40:])
    return kind(f"{message} after {wall:.0f} s, log {log}\n{tail}"), wall


@pytest.fixture(scope="module")
def top_runs(request):
    """Build once, then run every selected scenario as a parallel simulator process."""
    build_top()
    order = sorted(selected(request, "testcase"), key=lambda name: -RUN_CYCLES.get(name, 0))
    with scenario_pool() as pool:
        yield {name: pool.submit(run_scenario, name) for name in order}


def top_param(testcase, known_failing=None):
    known_failing = KNOWN_FAILING if known_failing is None else known_failing
    marks = []
    if testcase in LONG_TESTS:
        marks.append(pytest.mark.long)
    if testcase in known_failing:
        marks.append(pytest.mark.xfail(reason=known_failing[testcase], strict=True,
                                       raises=KnownMiss))
    return pytest.param(testcase, marks=marks, id=testcase)


@pytest.mark.parametrize("testcase", [top_param(name) for name in TOP_TESTS])
def test_ovf_top(top_runs, testcase):
    failure, wall = top_runs[testcase].result()
    print(f"{testcase}: {wall:.1f} s of wall time")
    if failure is not None:
        raise failure
