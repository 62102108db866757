# ----------------------------------------------------------------------------
# test_gls.py: gate-level reset, register and datapath test
# ----------------------------------------------------------------------------
import os
import sys
import time
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from ovf_apb_master import ApbMaster
from ovf_axi_slave import AxiWriteSlave
from ovf_bfm_util import CLOCK_PS, cycle, wait_cycles, wait_until_cycle
from ovf_monitors import TriggerMonitor

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "top"))
from ovf_top_bench import (LIGHT_ROUND_CYCLES, RING_BASE, compare_trials,        # noqa: E402
                           compare_triggers, config_for, noise_rounds)
from ovfmodel.consts import R, TEST_SIZE                                           # noqa: E402
from ovfmodel.detect import Record                                                 # noqa: E402
from ovfmodel.dma import DmaModel                                                  # noqa: E402
from ovfmodel.frontend import SHADOWED, Config                                     # noqa: E402
from ovfmodel.plan import compile_plan                                             # noqa: E402
from ovfmodel.stimulus import Pulse                                                # noqa: E402
from ovfmodel.top import TopModel, spectrum_beats                                  # noqa: E402

CONTROL_OUTPUTS = ("trig_valid", "irq", "pready", "pslverr", "s_axis_tready",
                   "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready")
RESET_CYCLES = 8
SETTLE_CYCLES = 4
COMMIT_POLLS = 64

# ============================================================================
# Scenario
# ============================================================================
# The 31-sample plan at x1 with MF_SETTLE 0 makes the streams live at round
# 65. The pulse ends ten rounds later, the model triggers it at round 91 and
# closes its record at round 111, so the default run of 116 rounds and the
# drain hold both.
SEED = 1
PLAN_DELAY = 31
PULSE = dict(beam=0, dm_delay=20.0, width=2.0, t_end=75.5, snr=20.0)
ROUNDS = 116
COUNTED_ROUNDS = 4
DRAIN_ROUNDS = 4
PERIOD = LIGHT_ROUND_CYCLES
RING_LOG2 = 4
PROGRESS_ROUNDS = 10

# Observation point of the top-level testbench, a bus between two modules
# that synthesis keeps, so that its nets keep their names in the netlist
TRIAL_BUS = "eng_tr"
TRIAL_FIELDS = ("mark", "beam", "trial", "value", "res", "rnd", "warm")
MAX_SPLIT_BITS = 64


def reg(name):
    return R["REG_" + name]


def counter(name):
    return R["REG_CNT_BASE"] + 4 * R[name]


def unknown_controls(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


def note_known(dut, index, known_since):
    for name in CONTROL_OUTPUTS:
        if getattr(dut, name).value.is_resolvable:
            known_since.setdefault(name, index)
        else:
            known_since.pop(name, None)


def first_line(error):
    """The message of an assertion without the expression that pytest appends."""
    return str(error).splitlines()[0]


def run_rounds():
    """Rounds to send, OVF_GLS_ROUNDS for a shorter trial run."""
    text = os.environ.get("OVF_GLS_ROUNDS", "").strip()
    return max(COUNTED_ROUNDS, int(text)) if text else ROUNDS


def net_reader(dut, name):
    """Reader of a net of the top as an integer, whole or from its split bits.

    Synthesis splits every internal bus of the top into single-bit nets named
    like eng_tr_beam[0], which cocotb reaches as escaped identifiers.
    """
    if hasattr(dut, name):
        handle = getattr(dut, name)
        return handle, lambda: int(handle.value)
    bits = {}
    for index in range(MAX_SPLIT_BITS):
        try:
            bits[index] = dut[f"\\{name}[{index}] "]
        except KeyError:
            pass
    assert bits, f"net {name} missing in this build"
    assert sorted(bits) == list(range(len(bits))), \
        f"net {name} has bits {sorted(bits)} in this build"
    handles = [bits[index] for index in range(len(bits))]
    return handles[0], lambda: sum(int(bit.value) << index for index, bit in enumerate(handles))


class TrialMonitor:
    """Accepted beats of the trial bus, waking on the clock only while it is valid."""

    def __init__(self, dut):
        self.clock = dut.clk
        self.valid, self.read_valid = net_reader(dut, f"{TRIAL_BUS}_valid")
        _, self.read_ready = net_reader(dut, f"{TRIAL_BUS}_ready")
        self.fields = {name: net_reader(dut, f"{TRIAL_BUS}_{name}")[1] for name in TRIAL_FIELDS}
        self.beats = []

    async def run(self):
        while True:
            if not self.read_valid():
                await RisingEdge(self.valid)
            await RisingEdge(self.clock)
            while self.read_valid():
                if self.read_ready():
                    self.beats.append({name: read() for name, read in self.fields.items()})
                await RisingEdge(self.clock)


async def send_packet(dut, beats):
    """Send one packet, driving every beat from the falling edge."""
    for tdata, tlast in beats:
        await FallingEdge(dut.clk)
        dut.s_axis_tdata.value = tdata
        dut.s_axis_tlast.value = tlast
        dut.s_axis_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if dut.s_axis_tready.value:
                break
    await FallingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0


async def watch_controls(dut, errors):
    while True:
        await RisingEdge(dut.clk)
        bad = unknown_controls(dut)
        if bad:
            errors.append(bad)


# ============================================================================
# Checks against the model
# ============================================================================
def check_records(axi, model):
    """Every burst carries the model's record of its sequence number, at its ring slot."""
    assert not axi.protocol_errors, axi.protocol_errors
    assert not axi.addresses and not axi.data_bursts, "an AXI burst lost its address or data"
    ring = DmaModel(base=RING_BASE, log2=RING_LOG2, enabled=True)
    expected = {record.seq: record for record in model.records}
    for address, words, bresp in axi.bursts:
        record = Record.from_words(words)
        assert record.seq in expected, f"record {record.seq} not closed by the model"
        assert record == expected[record.seq], \
            f"record {record.seq}: {record}, model {expected[record.seq]}"
        expected_address = ring.burst(words)
        assert address == expected_address, \
            f"record {record.seq} at {address:#x}, model {expected_address:#x}"
        ring.response(bresp)
    seqs = [Record.from_words(words).seq for _, words, _ in axi.bursts]
    assert seqs == sorted(seqs), f"records written out of order: {seqs}"
    assert len(seqs) == len(expected), f"{len(seqs)} records written, model closed " \
                                       f"{len(expected)}"


# ============================================================================
# Test
# ============================================================================
@cocotb.test()
async def test_gate_level(dut):
    """Reset from X, registers, then spectra with one pulse through to its record."""
    dut.rst_n.value = 0
    dut.test_en.value = 0
    apb = ApbMaster(dut, dut.clk)
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tlast.value = 0
    dut.s_axis_tdata.value = 0
    axi = AxiWriteSlave(dut, dut.clk)
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2 + 1).start()

    # Reset release from X
    # Cycle 0 is the first cycle after rst_n rises, and the outputs are
    # sampled at every falling edge.
    known_since = {}
    for index in range(-RESET_CYCLES, 0):
        await FallingEdge(dut.clk)
        note_known(dut, index, known_since)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for index in range(SETTLE_CYCLES):
        await FallingEdge(dut.clk)
        note_known(dut, index, known_since)
    for name in CONTROL_OUTPUTS:
        dut._log.info("%-14s known from cycle %s", name, known_since.get(name, "never"))
    bad = unknown_controls(dut)
    assert not bad, f"control outputs unknown after reset: {bad}"
    dut._log.info("every control output known after reset")
    # The functional part can run in a faster simulator on the same netlist
    if os.environ.get("OVF_GLS_PART") == "reset":
        return

    # Verilator is two-state, so only a four-state simulator checks every cycle
    errors = []
    four_state = "verilator" not in cocotb.SIM_NAME.lower()
    if four_state:
        cocotb.start_soon(watch_controls(dut, errors))
    # A missing observation point fails the test at its end, so that the
    # long run still compares the triggers and records.
    failures = []
    try:
        trials = TrialMonitor(dut)
    except AssertionError as error:
        failures.append("trial bus: " + first_line(error))
        dut._log.error(failures[-1])
        trials = None
    triggers = TriggerMonitor(dut, dut.clk)

    # Register accesses
    assert await apb.read(reg("ID")) == R["OVF_ID_VALUE"]
    params = TEST_SIZE.n_beam | (TEST_SIZE.chan_w << 8) | (TEST_SIZE.dm_w << 16) | (5 << 24)
    assert await apb.read(reg("PARAMS")) == params
    assert await apb.read(reg("STATUS")) == 0
    assert await apb.read(reg("THRESH")) == R["RST_THRESH"]
    await apb.write(reg("ID"), 0xFFFFFFFF, expect_error=True)
    await apb.read(0x004C, expect_error=True)
    dut._log.info("register accesses done at cycle %d", cycle())

    # Host ring, plan and configuration
    await apb.write(reg("DMA_BASE_LO"), RING_BASE & 0xFFFFFFFF)
    await apb.write(reg("DMA_BASE_HI"), RING_BASE >> 32)
    await apb.write(reg("DMA_CTRL"), 1 | (RING_LOG2 << R["DMA_LOG2_LSB"]))
    plan = compile_plan(max_delay=PLAN_DELAY)
    config = config_for(plan, resolutions=0x1, settle=0)
    model = TopModel(TEST_SIZE, Config(), SEED)
    writes = config.plan.apb_writes()
    await apb.write_list(writes)
    dut._log.info("plan of %d words written by cycle %d", len(writes), cycle())
    for name in SHADOWED:
        await apb.write(reg(name), config.regs[name])
    await apb.write(reg("COMMIT"), (1 << R["COMMIT_GO"]) | (1 << R["COMMIT_PLAN_SWAP"]))
    model.commit(config)
    for _ in range(COMMIT_POLLS):
        if not await apb.read(reg("STATUS")) & (1 << R["STATUS_COMMIT_PENDING"]):
            break
        await wait_cycles(PERIOD // 4)
    else:
        raise AssertionError("commit not taken")
    dut._log.info("commit taken by cycle %d", cycle())
    if trials is not None:
        cocotb.start_soon(trials.run())
    cocotb.start_soon(triggers.run())
    cocotb.start_soon(axi.run())

    # Spectra with one pulse
    rounds = run_rounds()
    pulse = Pulse(**PULSE)
    data = noise_rounds(rounds, plan.freqs, [pulse], SEED)
    round_cycle = {}
    wall = time.time()

    async def send_rounds(first, last):
        start = cycle()
        for index in range(first, last):
            await wait_until_cycle(start + (index - first) * PERIOD)
            round_cycle[index] = cycle()
            for beam in range(TEST_SIZE.n_beam):
                await send_packet(dut, spectrum_beats(beam, index, data[index, beam]))
                model.packet(beam, index, data[index, beam])
            if (index + 1) % PROGRESS_ROUNDS == 0 or index + 1 == rounds:
                dut._log.info("round %d of %d sent by cycle %d, %.0f s", index + 1, rounds,
                              cycle(), time.time() - wall)

    # Counting after the first rounds
    await send_rounds(0, COUNTED_ROUNDS)
    await wait_cycles(PERIOD)
    spectra = await apb.read(counter("CNT_SPECTRA"))
    disabled = await apb.read(counter("CNT_DISABLED"))
    assert (spectra, disabled) == (COUNTED_ROUNDS * TEST_SIZE.n_beam, 0), \
        f"CNT_SPECTRA {spectra}, CNT_DISABLED {disabled}"
    dut._log.info("%d spectra counted after %d rounds", spectra, COUNTED_ROUNDS)

    # Through the engine to the record
    await send_rounds(COUNTED_ROUNDS, rounds)
    await wait_cycles(DRAIN_ROUNDS * PERIOD)
    dut._log.info("%d rounds and the drain took %d cycles in %.0f s", rounds,
                  cycle() - round_cycle[0], time.time() - wall)
    assert not errors, f"control outputs unknown on {len(errors)} cycles, first {errors[0]}"

    def judge(name, check, *args):
        try:
            return check(*args)
        except AssertionError as error:
            failures.append(f"{name}: {first_line(error)}")
            dut._log.error(failures[-1])
            return None

    # Trials, triggers and records against the model
    compared = 0
    if trials is not None:
        result = judge("trials", compare_trials, trials.beats, model)
        if result is not None:
            compared, blocks = result
            dut._log.info("%d trial blocks seen at %s, %d warm blocks equal to the model's",
                          blocks, TRIAL_BUS, compared)
    judge("triggers", compare_triggers, triggers.events, model)
    for event in triggers.events:
        sent = round_cycle.get(pulse.last_round)
        after = "" if sent is None else \
            f", {(event['cycle'] - sent) / PERIOD:.1f} round periods after the pulse's last round"
        dut._log.info("trigger %s at cycle %d%s", event, event["cycle"], after)
    judge("records", check_records, axi, model)
    for (written, _), (_, words, _) in zip(axi.aw_events, axi.bursts):
        dut._log.info("record %s written from cycle %d", Record.from_words(words), written)
    dut._log.info("%d triggers and %d records seen, the model raised %d and %d",
                  len(triggers.events), len(axi.bursts), len(model.triggers),
                  len(model.records))

    # Counters against the model
    counts = model.clusterer.counts
    expected = {
        "CNT_SPECTRA": rounds * TEST_SIZE.n_beam,
        "CNT_STALL": 0,
        "CNT_JOBS": sum(1 for job in model.trace.jobs if job.beams),
        "CNT_POINTS": counts["POINTS"],
        "CNT_CLUSTERS": counts["CLUSTERS"],
        "CNT_EARLY_CLOSE": counts["EARLY_CLOSE"],
        "CNT_TRIGGERS": counts["TRIGGERS"],
        "CNT_RECORDS": len(model.records),
        "CNT_DROPPED": 0,
        "CNT_PLAN_ERR": 0,
    }
    observed = {name: await apb.read(counter(name)) for name in expected}
    observed["DMA_WR_IDX"] = await apb.read(reg("DMA_WR_IDX"))
    expected["DMA_WR_IDX"] = len(model.records)
    dut._log.info("counters %s", observed)
    if observed != expected:
        failures.append(f"counters {observed}, model {expected}")

    # A shortened run need not reach the pulse
    if rounds >= ROUNDS:
        if not compared:
            failures.append("no warm trial block was compared")
        if not (model.triggers and model.records):
            failures.append("the model raised no trigger or record")
    else:
        dut._log.warning("shortened run of %d rounds, the pulse is not judged", rounds)
    assert not failures, "; ".join(failures)
