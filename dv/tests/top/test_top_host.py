# ----------------------------------------------------------------------------
# test_top_host.py: host ring under random AXI stalls and APB service
# ----------------------------------------------------------------------------
import os
import random
import sys
import time
from bisect import bisect_right
from pathlib import Path

import numpy as np
import pytest
import cocotb
from cocotb.triggers import FallingEdge, Lock, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "common"))
from ovf_top_bench import (LIGHT_ROUND_CYCLES, RING_BASE, Bench, DmaChecker,  # noqa: E402
                           config_for, counter,
                           noise_rounds, reg)
from ovf_bfm_util import CLOCK_PS, cycle, value, wait_cycles                  # noqa: E402
from ovf_build import TEST_SIZE as BUILD_SIZE, build_dir_of, run_sim        # noqa: E402
from ovf_top_build import (BUILD_NAME, build_top_unless_built, scenario_pool,  # noqa: E402
                           selected)
from ovfmodel.consts import R                                                 # noqa: E402
from ovfmodel.plan import compile_plan                                        # noqa: E402
from ovfmodel.stimulus import Pulse                                           # noqa: E402

# ============================================================================
# Scenario
# ============================================================================
HOST_ROUNDS = 400
HOST_RING_LOG2 = (3, 2, 0, 1)         # DMA_CTRL.LOG2 by seed, in turn
HOST_LINK = 4
HOST_DELAYS = (4.0, 15.0, 26.0)
HOST_PULSE_SPACING = 12
HOST_FIRST_PULSE = 120
HOST_DRAIN_ROUNDS = 60
HOST_QUIESCE_TRIES = 50
RECORD_FIFO_DEPTH = 32
DMA_OUTSTANDING = 4
INDEX_MOD = 1 << 16
EARLY_FLAG = 0x2

HOST_AXI = {
    "aw_rate": 0.7, "w_rate": 0.7, "b_rate": 0.6, "b_delay": (0, 40),
    "stalls": {"aw": (0.01, 400), "w": (0.01, 400), "b": (0.05, 300)},
    "b_long": (0.08, (2000, 12000)),
    "check_handshakes": True,
}

# Host software: short waits between ring services, and now and then a long absence
# that holds the ring full while records keep closing.
HOST_WAIT = (200, 4000)
HOST_AWAY = (10_000, 40_000)
HOST_AWAY_RATE = 0.1
HOST_POLL_RATE = 0.5
HOST_DISABLE_RATE = 0.04
HOST_DISABLED = (3000, 15_000)

IRQ_ENABLED = ((1 << R["IRQ_RECORD"]) | (1 << R["IRQ_DROP"]) | (1 << R["IRQ_AXI_ERR"])
               | (1 << R["IRQ_PLAN_ERR"]) | (1 << R["IRQ_INGEST"]) | (1 << R["IRQ_TRIGGER"]))
IRQ_NEVER = (1 << R["IRQ_AXI_ERR"]) | (1 << R["IRQ_PLAN_ERR"]) | (1 << R["IRQ_INGEST"])

# Cycles allowed between an event and its register or interrupt, in either direction
SLACK = 6
RD_SLACK = 2

HOST_CYCLES = (HOST_ROUNDS + HOST_DRAIN_ROUNDS + 40) * LIGHT_ROUND_CYCLES + 400_000


def host_seed():
    return int(os.environ.get("OVF_HOST_SEED", "1"))


def ring_log2(seed):
    return HOST_RING_LOG2[(seed - 1) % len(HOST_RING_LOG2)]


def host_scenario(seed):
    """Three pulses per beam every HOST_PULSE_SPACING rounds, at DMs that stay apart."""
    rng = np.random.default_rng(seed)
    plan = compile_plan(max_delay=31)
    pulses = []
    for t_end in range(HOST_FIRST_PULSE, HOST_ROUNDS - 40, HOST_PULSE_SPACING):
        for beam in range(BUILD_SIZE["N_BEAM"]):
            for delay in HOST_DELAYS:
                pulses.append(Pulse(beam, delay + float(rng.uniform(-1.0, 1.0)),
                                    float(rng.choice([1, 2, 3])),
                                    t_end + 2 * beam + 0.5, 15.0))
    data = noise_rounds(HOST_ROUNDS, plan.freqs, pulses, seed)
    return plan, pulses, data


def count_until(cycles, when):
    """Events in the sorted list of cycles at or before when."""
    return bisect_right(cycles, when)


# ============================================================================
# Host software
# ============================================================================
class HostSoftware:
    """Ring reader, counter poller and interrupt handler sharing one APB master."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.dut = bench.dut
        self.rng = random.Random(seed * 104_729 + 5)
        self.size = 1 << ring_log2(seed)
        self.read_index = 0
        self.ring_lock = Lock()
        self.consumed = []              # (index, words) in the order software read them
        self.full_seen = 0
        self.reads = []                 # (access cycle, register name, value)
        self.irq_reads = []             # (access cycle, IRQ_STATUS, from the handler)
        self.irq_clears = []            # (access cycle, bits written)
        self.irq_changes = []           # (cycle, level) of every irq edge
        self.enable_events = []         # (access cycle, DMA_CTRL.EN written)
        self.errors = []
        self.stopped = False
        self.handler_runs = 0

    async def read(self, name, address=None):
        data = await self.bench.apb.read(reg(name) if address is None else address)
        self.reads.append((cycle() - 1, name, data))
        return data

    # ------------------------------------------------------------------------
    # Ring service
    # ------------------------------------------------------------------------
    async def service(self, everything=False):
        """Read DMA_WR_IDX, take some or all of the new records, move DMA_RD_IDX."""
        async with self.ring_lock:
            written = await self.read("DMA_WR_IDX")
            available = (written - self.read_index) % INDEX_MOD
            if available > self.size:
                self.errors.append(f"cycle {cycle()}: DMA_WR_IDX {written} is {available} "
                                   f"ahead of DMA_RD_IDX {self.read_index}")
                available = self.size
            self.full_seen += int(available == self.size)
            take = available if everything else self.rng.randint(0, available)
            for offset in range(take):
                index = (self.read_index + offset) % INDEX_MOD
                words = self.bench.axi.read_record(RING_BASE + 32 * (index % self.size))
                self.consumed.append((index, words))
            self.read_index = (self.read_index + take) % INDEX_MOD
            await self.bench.write_read_index(self.read_index)

    async def poll(self):
        for name in ("CNT_RECORDS", "CNT_DROPPED", "CNT_CLUSTERS", "CNT_TRIGGERS"):
            await self.read(name, counter(name))
        for name in ("DMA_STATUS", "ERR_STATUS", "STATUS"):
            await self.read(name)
        irq_status = await self.read("IRQ_STATUS")
        self.irq_reads.append((cycle() - 1, irq_status, False))

    async def set_enable(self, enable):
        log2 = (self.size.bit_length() - 1) << R["DMA_LOG2_LSB"]
        await self.bench.apb.write(reg("DMA_CTRL"), log2 | int(enable))
        self.enable_events.append((cycle() - 1, int(enable)))

    async def run(self, sending):
        while not sending.done():
            if self.rng.random() < HOST_AWAY_RATE:
                await wait_cycles(self.rng.randint(*HOST_AWAY))
            else:
                await wait_cycles(self.rng.randint(*HOST_WAIT))
            await self.service()
            if self.rng.random() < HOST_POLL_RATE:
                await self.poll()
            if self.rng.random() < HOST_DISABLE_RATE:
                await self.set_enable(False)
                await wait_cycles(self.rng.randint(*HOST_DISABLED))
                await self.set_enable(True)

    def disabled_spans(self):
        return [(off, on) for (off, enable), (on, _) in zip(self.enable_events,
                                                             self.enable_events[1:])
                if not enable]

    # ------------------------------------------------------------------------
    # Interrupts
    # ------------------------------------------------------------------------
    async def watch_irq(self):
        irq = self.dut.irq
        self.irq_changes.append((cycle(), value(irq)))
        while True:
            await (FallingEdge(irq) if value(irq) else RisingEdge(irq))
            self.irq_changes.append((cycle(), value(irq)))

    async def interrupt_handler(self):
        """Read IRQ_STATUS, serve the ring on RECORD, clear what was seen."""
        while True:
            if not value(self.dut.irq):
                await RisingEdge(self.dut.irq)
            if self.stopped:
                return
            self.handler_runs += 1
            status = await self.bench.apb.read(reg("IRQ_STATUS"))
            when = cycle() - 1
            self.irq_reads.append((when, status, True))
            if not status & IRQ_ENABLED:
                self.errors.append(f"cycle {when}: irq high with IRQ_STATUS {status:#x}")
            if status & IRQ_NEVER:
                self.errors.append(f"cycle {when}: unexpected source in IRQ_STATUS {status:#x}")
            if status >> R["IRQ_RECORD"] & 1 and self.rng.random() < 0.5:
                await self.service()
            await self.bench.apb.write(reg("IRQ_STATUS"), status & IRQ_ENABLED)
            self.irq_clears.append((cycle() - 1, status & IRQ_ENABLED))
            await wait_cycles(4)

    def level_at(self, when):
        level = 0
        for change, new in self.irq_changes:
            if change > when:
                break
            level = new
        return level

    def check_irq(self, publish_cycles, trigger_cycles):
        """irq against IRQ_STATUS, and RECORD and TRIGGER against the events seen."""
        errors = []
        clears = [c for c, _ in self.irq_clears]
        for change, level in self.irq_changes[1:]:
            if not level and not any(change - SLACK <= c <= change for c in clears):
                errors.append(f"cycle {change}: irq fell without a write to IRQ_STATUS")
        for when, status, _ in self.irq_reads:
            if status & IRQ_ENABLED and not self.level_at(when + 2):
                errors.append(f"cycle {when}: IRQ_STATUS {status:#x} enabled but irq low")
        sources = ((R["IRQ_RECORD"], publish_cycles), (R["IRQ_TRIGGER"], trigger_cycles))
        for bit, events in sources:
            last_clear = -10 ** 9
            cleared = sorted((c, bits) for c, bits in self.irq_clears if bits >> bit & 1)
            for when, status, _ in self.irq_reads:
                previous = [c for c, _ in cleared if c < when]
                last_clear = previous[-1] if previous else -10 ** 9
                fired = [e for e in events if last_clear - SLACK <= e <= when]
                surely = [e for e in events if last_clear + SLACK < e < when - SLACK]
                latched = status >> bit & 1
                if surely and not latched:
                    errors.append(f"cycle {when}: source {bit} fired at {surely[0]} after the "
                                  f"clear at {last_clear}, IRQ_STATUS {status:#x}")
                if latched and not fired:
                    errors.append(f"cycle {when}: source {bit} latched with no event since the "
                                  f"clear at {last_clear}")
        return errors


# ============================================================================
# Checks
# ============================================================================
def check_reads(host, publish_cycles, trigger_cycles):
    """Registers read during the run against the bursts, responses and triggers seen."""
    errors = []
    last = {}
    for when, name, data in host.reads:
        if name in ("DMA_WR_IDX", "CNT_RECORDS"):
            low, high = (count_until(publish_cycles, when - SLACK),
                         count_until(publish_cycles, when + 1))
            if not low <= data <= high:
                errors.append(f"cycle {when}: {name} {data}, published {low} to {high}")
        elif name == "CNT_TRIGGERS":
            low, high = (count_until(trigger_cycles, when - 2 * SLACK),
                         count_until(trigger_cycles, when + 1))
            if not low <= data <= high:
                errors.append(f"cycle {when}: CNT_TRIGGERS {data}, triggers {low} to {high}")
        elif name in ("DMA_STATUS", "ERR_STATUS") and data:
            errors.append(f"cycle {when}: {name} {data:#x}")
        elif name == "STATUS" and data & ((1 << R["STATUS_COMMIT_PENDING"])
                                          | (0xF << R["STATUS_LOST_LSB"])):
            errors.append(f"cycle {when}: STATUS {data:#x}")
        if name.startswith("CNT_") and data < last.get(name, 0):
            errors.append(f"cycle {when}: {name} fell from {last[name]} to {data}")
        last[name] = data
    # A closed record is in the record FIFO, in a burst, published or dropped
    snapshot = {}
    for when, name, data in host.reads:
        snapshot[name] = data
        if name == "CNT_CLUSTERS" and {"CNT_RECORDS", "CNT_DROPPED"} <= snapshot.keys():
            waiting = data - snapshot["CNT_RECORDS"] - snapshot["CNT_DROPPED"]
            if not 0 <= waiting <= RECORD_FIFO_DEPTH + DMA_OUTSTANDING + 4:
                errors.append(f"cycle {when}: {waiting} closed records neither published "
                              f"nor dropped")
    return errors


def read_index_at(register_events, when):
    """DMA_RD_IDX as written by the cycle when."""
    index = 0
    for written, name, data in register_events:
        if name == "rd" and written <= when:
            index = data
    return index


def check_offers(offers, register_events, size):
    """No burst address is offered while the bursts offered before it fill the ring.

    An offered address cannot be taken back, so the ring test applies when
    AWVALID rises. DMA_RD_IDX writes up to RD_SLACK cycles later count.
    """
    errors = []
    for issued, offer in enumerate(offers):
        read_index = read_index_at(register_events, offer + RD_SLACK)
        if (issued - read_index) % INDEX_MOD >= size:
            errors.append(f"cycle {offer}: burst {issued} offered with DMA_RD_IDX "
                          f"{read_index} and a ring of {size}")
    return errors


def full_intervals(offers, register_events, size):
    """Cycle ranges in which the bursts offered minus DMA_RD_IDX fill the ring.

    DMA_RD_IDX writes count RD_SLACK cycles late, so that the ranges are, if
    anything, too long.
    """
    events = [(c, 0, "aw", 0) for c in offers]
    events += [(c + RD_SLACK, 1, name, v) for c, name, v in register_events if name == "rd"]
    issue, read_index, start, spans = 0, 0, None, []
    for when, _, kind, data in sorted(events):
        if kind == "aw":
            issue = (issue + 1) % INDEX_MOD
        else:
            read_index = data
        full = (issue - read_index) % INDEX_MOD >= size
        if full and start is None:
            start = when
        elif not full and start is not None:
            spans.append((start, when))
            start = None
    if start is not None:
        spans.append((start, 10 ** 12))
    return spans


def check_drops(seqs, records, offers, accepted, spans, first_cycle):
    """Every dropped record met a full ring or a disabled DMA, or a full record FIFO.

    A record reaches the head of the FIFO once the burst before it is
    offered, and leaves it when its own burst is offered. A record that finds
    the FIFO full is dropped when it closes, which is no earlier than the
    first cycle of the round of its last member, first_cycle(record). The
    FIFO then holds at most the records before it less the bursts accepted
    by that cycle.
    """
    errors = []
    published = set(seqs)
    for record in records:
        seq = record.seq
        if seq in published:
            continue
        position = bisect_right(seqs, seq)
        low = offers[position - 1] if position else 0
        high = offers[position] if position < len(offers) else 10 ** 12
        if any(start <= high and end >= low for start, end in spans):
            continue
        queued = seq - count_until(accepted, first_cycle(record))
        if queued >= RECORD_FIFO_DEPTH:
            continue
        errors.append(f"record {seq} dropped between the bursts offered at cycles {low} and "
                      f"{high}, with room in the ring and at most {queued} records queued")
    return errors


# ============================================================================
# Test
# ============================================================================
@cocotb.test(timeout_time=2 * HOST_CYCLES * CLOCK_PS // 1_000_000, timeout_unit="us")
async def test_host_ring_stress(dut):
    """Random independent AW, W and B stalls, host ring service and interrupts over APB."""
    start = time.time()
    seed = host_seed()
    log2 = ring_log2(seed)
    dut._log.info("host ring stress, seed %d, ring of %d entries", seed, 1 << log2)
    bench = Bench(dut, seed=seed, axi=HOST_AXI)
    await bench.start()
    host = HostSoftware(bench, seed)
    cocotb.start_soon(host.watch_irq())
    plan, pulses, data = host_scenario(seed)
    cluster = (16 << R["CLU_HOLD_LSB"]) | (HOST_LINK << R["CLU_LINK_DM_LSB"]) | HOST_LINK
    await bench.setup_dma(log2=log2)
    await bench.commit(config_for(plan, resolutions=0x1, cand=7.0, trig=7.0,
                                  cluster_ctrl=cluster))
    await bench.apb.write(reg("IRQ_STATUS"), 0xFF)
    await bench.apb.write(reg("IRQ_ENABLE"), IRQ_ENABLED)
    handler = cocotb.start_soon(host.interrupt_handler())

    # The host may still be away when the last round has gone, so the input is
    # kept from falling idle until it returns.
    sending = cocotb.start_soon(bench.send(data, period=LIGHT_ROUND_CYCLES))
    hosting = cocotb.start_soon(host.run(sending))
    await sending
    while not hosting.done():
        await bench.hold(1000)
    for _ in range(HOST_DRAIN_ROUNDS // 4):
        await bench.drain(4)
        await host.service(everything=True)

    # Quiesce: no handler, every owed response returned, every published record taken
    host.stopped = True
    for _ in range(HOST_QUIESCE_TRIES):
        while bench.axi.busy():
            await bench.hold(1000)
        taken = len(host.consumed)
        await host.service(everything=True)
        await bench.hold(2000)
        if not bench.axi.busy() and len(host.consumed) == taken:
            break
    else:
        raise AssertionError("the DMA kept issuing bursts after the input ended")
    if not handler.done():
        handler.cancel()

    # Model comparison
    bench.check_jobs()
    triggers = bench.check_triggers()
    bench.check_records(allow_drops=True)
    records = bench.model.records
    bursts = bench.axi.bursts
    seqs = [burst_words[3] >> 48 for _, burst_words, _ in bursts]
    aw_cycles = [c for c, _ in bench.axi.aw_events]
    publish_cycles = [c for c, resp in bench.axi.b_events if resp == 0]
    trigger_cycles = [event["cycle"] for event in bench.triggers.events]
    errors = list(host.errors) + list(bench.axi.protocol_errors)
    errors += await bench.crossing_failures()
    stalled = bench.input_rate_failure()
    if stalled:
        errors.append(stalled)

    # Ring order, exactly once, and what software read from each slot
    if any(b <= a for a, b in zip(seqs, seqs[1:])):
        errors.append("RECORD_SEQ of the bursts not strictly increasing")
    expected_reads = [(index, burst_words) for index, (_, burst_words, _) in enumerate(bursts)]
    for (index, words), (want_index, want) in zip(host.consumed, expected_reads):
        if index != want_index or words != want:
            errors.append(f"software read slot {index} as {words}, burst {want_index} "
                          f"wrote {want}")
            break
    if len(host.consumed) != len(bursts):
        errors.append(f"software took {len(host.consumed)} records, {len(bursts)} written")

    # Ring rules on the address, response and DMA_RD_IDX write times
    checker = DmaChecker(RING_BASE, log2, [w for _, w, _ in bursts])
    model = checker.replay(bench.axi.aw_events, bench.axi.b_events, bench.register_events)
    errors += checker.errors
    offers = bench.axi.aw_offers
    errors += check_offers(offers, bench.register_events, 1 << log2)
    spans = full_intervals(offers, bench.register_events, 1 << log2)

    def first_cycle(record):
        return bench.round_cycle.get(record.time + record.t_after, 10 ** 12)

    disabled = host.disabled_spans()
    for offer in offers:
        if any(off + 2 < offer <= on for off, on in disabled):
            errors.append(f"cycle {offer}: burst address offered with DMA_CTRL.EN clear")
    errors += check_drops(seqs, records, offers, aw_cycles, spans + disabled, first_cycle)
    errors += check_reads(host, publish_cycles, trigger_cycles)
    errors += host.check_irq(publish_cycles, trigger_cycles)

    # Final registers
    final = {name: await bench.read_counter(name)
             for name in ("CNT_CLUSTERS", "CNT_RECORDS", "CNT_DROPPED", "CNT_TRIGGERS",
                          "CNT_EARLY_CLOSE", "CNT_AXI_ERR", "CNT_SPECTRA")}
    wr_idx = await bench.apb.read(reg("DMA_WR_IDX"))
    dma_status = await bench.apb.read(reg("DMA_STATUS"))
    irq_status = await bench.apb.read(reg("IRQ_STATUS"))
    early = sum(1 for r in records if r.flags & EARLY_FLAG)
    expected = {"CNT_CLUSTERS": len(records), "CNT_RECORDS": len(bursts),
                "CNT_DROPPED": len(records) - len(bursts), "CNT_TRIGGERS": triggers,
                "CNT_EARLY_CLOSE": early, "CNT_AXI_ERR": 0, "CNT_SPECTRA": bench.sent_packets}
    for name, want in expected.items():
        if final[name] != want:
            errors.append(f"{name} {final[name]}, expected {want}")
    if wr_idx != len(bursts) % INDEX_MOD or wr_idx != model.wr_idx:
        errors.append(f"DMA_WR_IDX {wr_idx}, {len(bursts)} published, ring model "
                      f"{model.wr_idx}")
    if dma_status:
        errors.append(f"DMA_STATUS {dma_status:#x}")
    drop_seen = any(status >> R["IRQ_DROP"] & 1 for _, status, _ in host.irq_reads)
    drop_seen |= bool(irq_status >> R["IRQ_DROP"] & 1)
    if drop_seen != (len(records) > len(bursts)):
        errors.append(f"IRQ_DROP seen {drop_seen} with {len(records) - len(bursts)} drops")

    # A latched source that is not enabled leaves irq low until it is enabled
    early_bit = 1 << R["IRQ_EARLY_CLOSE"]
    if bool(irq_status & early_bit) != bool(early):
        errors.append(f"IRQ_STATUS {irq_status:#x} with {early} early closes")
    await wait_cycles(4)
    quiet_irq = value(dut.irq)
    if quiet_irq != int(bool(irq_status & IRQ_ENABLED)):
        errors.append(f"irq {quiet_irq} with IRQ_STATUS {irq_status:#x}")
    if early:
        await bench.apb.write(reg("IRQ_ENABLE"), IRQ_ENABLED | early_bit)
        await wait_cycles(3)
        if not value(dut.irq):
            errors.append("irq low after enabling a latched EARLY_CLOSE")
        await bench.apb.write(reg("IRQ_STATUS"), 0xFF)
        await wait_cycles(3)
        if value(dut.irq):
            errors.append("irq high after clearing every source")

    latencies = [b - a for a, b in zip(aw_cycles, publish_cycles)]
    dut._log.info("seed %d: %d records closed, %d published, %d dropped, %d triggers, "
                  "%d early closes", seed, len(records), len(bursts),
                  len(records) - len(bursts), triggers, early)
    dut._log.info("most outstanding %d, ring full in %d spans (%d cycles), software saw it "
                  "full %d times, longest AW to B %d cycles", checker.most_outstanding,
                  len(spans), sum(min(e, cycle()) - s for s, e in spans), host.full_seen,
                  max(latencies, default=0))
    dut._log.info("AWREADY and WREADY stalled with valid high %s cycles, slave stalls %s, "
                  "handler ran %d times, %d register reads, DMA disabled %d times for %d cycles",
                  bench.axi.valid_waits, bench.axi.stalled_cycles, host.handler_runs,
                  len(host.reads), len(disabled), sum(on - off for off, on in disabled))
    dut._log.info("host ring stress took %.1f s of wall time, %d cycles", time.time() - start,
                  cycle())
    for error in errors[:40]:
        dut._log.error(error)
    assert not errors, f"{len(errors)} host-side errors, first: {errors[0]}"
    assert checker.most_outstanding == min(DMA_OUTSTANDING, 1 << log2), \
        f"at most {checker.most_outstanding} bursts outstanding"
    assert spans and len(records) > len(bursts), "the ring never filled with records waiting"
    assert min(bench.axi.valid_waits.values()) > 0, "a channel was never stalled"


# ============================================================================
# pytest entries
# ============================================================================
HOST_SEEDS = (1, 2)
LONG_HOST_SEEDS = (3, 4, 5, 6)


def _run_seed(seed):
    run_dir = build_dir_of(BUILD_NAME) / "runs" / f"test_host_ring_stress_{seed}"
    log = run_dir / "sim.log"
    start = time.time()
    try:
        total, failed = run_sim("ovf_top", ["test_top_host"], BUILD_NAME,
                                testcase="test_host_ring_stress", seed=seed, test_dir=HERE,
                                run_dir=run_dir, log_file=log,
                                extra_env={"OVF_HOST_SEED": str(seed)})
        message = None if total and not failed else f"{failed} of {total} cocotb tests failed"
    except BaseException as error:      # the runner exits when the simulator dies
        message = f"simulator run ended with {error!r}"
    wall = time.time() - start
    if message is None:
        return None, wall
    text = log.read_text(errors="replace") if log.exists() else ""
    tail = "\n".join(text.splitlines()[-40:])
    return f"seed {seed}: {message} after {wall:.0f} s, log {log}\n{tail}", wall


@pytest.fixture(scope="module")
def host_runs(request):
    """Run the selected seeds in parallel on the top build of test_top.py."""
    build_top_unless_built(request)
    with scenario_pool() as pool:
        yield {seed: pool.submit(_run_seed, seed) for seed in selected(request, "seed")}


@pytest.mark.parametrize("seed", list(HOST_SEEDS)
                         + [pytest.param(s, marks=pytest.mark.long) for s in LONG_HOST_SEEDS])
def test_host_ring(host_runs, seed):
    failure, wall = host_runs[seed].result()
    print(f"test_host_ring_stress seed {seed}: {wall:.1f} s of wall time")
    if failure is not None:
        pytest.fail(failure)
