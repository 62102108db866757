# ----------------------------------------------------------------------------
# ovf_top_bench.py: top-level bench, stimulus and scoreboards
# ----------------------------------------------------------------------------
import sys
from collections import Counter
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

REPO = Path(__file__).resolve().parents[3]
for path in (REPO / "dv" / "bfm", REPO / "dv" / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from ovf_apb_master import ApbMaster                                  # noqa: E402
from ovf_axi_slave import AxiWriteSlave                               # noqa: E402
from ovf_axis_source import AxisSource                                # noqa: E402
from ovf_bfm_util import CLOCK_PS, cycle, value, wait_cycles          # noqa: E402
from ovf_monitors import HandshakeMonitor, TriggerMonitor, WriteMonitor  # noqa: E402
from ovfmodel.consts import R, TEST_SIZE                              # noqa: E402
from ovfmodel.detect import Record                                    # noqa: E402
from ovfmodel.frontend import SHADOWED, Config                        # noqa: E402
from ovfmodel.top import TopModel, spectrum_beats                     # noqa: E402

# ============================================================================
# Rates and addresses
# ============================================================================
ROUND_CYCLES = 2289
TRIGGER_BOUND_ROUNDS = 64
RING_BASE = 0x8000_0000
RING_LOG2 = 10
N_BEAM = TEST_SIZE.n_beam


def reg(name):
    return R["REG_" + name]


def counter(index_name):
    return R["REG_CNT_BASE"] + 4 * R[index_name]


# ============================================================================
# Bench
# ============================================================================
class Bench:
    """DUT, bus models, monitors and the reference model of one test."""

    def __init__(self, dut, seed=1, axi=None, source_gaps=0.0):
        self.dut = dut
        self.seed = seed
        self.model = TopModel(TEST_SIZE, Config(), seed)
        self.apb = ApbMaster(dut, dut.clk)
        self.source = AxisSource(dut, dut.clk, seed, gap_rate=source_gaps)
        self.axi = AxiWriteSlave(dut, dut.clk, seed, **(axi or {}))
        self.triggers = TriggerMonitor(dut, dut.clk)
        self.jobs = HandshakeMonitor(dut, dut.clk, "dec_job",
                                     ("slot", "res", "rnd", "epoch", "beams", "blank", "gap",
                                      "cfg"))
        self.job_writes = WriteMonitor(dut, dut.clk, "dec_jb", ("slot", "beam", "word", "data"))
        self.trials = HandshakeMonitor(dut, dut.clk, "eng_tr",
                                       ("mark", "beam", "trial", "value", "res", "rnd", "epoch",
                                        "warm", "since_gap"))
        self.round_cycle = {}
        self.sent_packets = 0
        dut.test_en.value = 0

    async def start(self):
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        await self.reset()
        for monitor in (self.triggers, self.jobs, self.job_writes, self.trials, self.axi):
            cocotb.start_soon(monitor.run())

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        await wait_cycles(cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    # ------------------------------------------------------------------------
    # Configuration
    # ------------------------------------------------------------------------
    async def setup_dma(self, log2=RING_LOG2):
        await self.apb.write(reg("DMA_BASE_LO"), RING_BASE & 0xFFFFFFFF)
        await self.apb.write(reg("DMA_BASE_HI"), RING_BASE >> 32)
        await self.apb.write(reg("DMA_CTRL"), 1 | (log2 << R["DMA_LOG2_LSB"]))

    async def commit(self, config, wait=True):
        """Write the shadows and the plan bank, commit, and tell the model."""
        if config.plan_swap and config.plan is not None:
            await self.apb.write_list(config.plan.apb_writes())
        for name in SHADOWED:
            await self.apb.write(reg(name), config.regs[name])
        go = (1 << R["COMMIT_GO"]) | (int(config.plan_swap) << R["COMMIT_PLAN_SWAP"])
        await self.apb.write(reg("COMMIT"), go)
        self.model.commit(config)
        if wait:
            await self.wait_commit()

    async def wait_commit(self, limit_rounds=400):
        for _ in range(limit_rounds * 8):
            status = await self.apb.read(reg("STATUS"))
            if not status & (1 << R["STATUS_COMMIT_PENDING"]):
                return status
            await wait_cycles(ROUND_CYCLES // 8)
        raise AssertionError("commit did not complete")

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------
    async def send(self, data, first_seq=0, drop=(), rounds=None, period=ROUND_CYCLES,
                   seq_of=None):
        """Send rounds of data[round, beam] at the given period, feeding the model.

        drop holds (round, beam) pairs that are not sent.
        """
        rounds = range(data.shape[0]) if rounds is None else rounds
        start = cycle()
        for slot, index in enumerate(rounds):
            seq = seq_of(index) if seq_of else first_seq + index
            await wait_cycles(start + slot * period - cycle())
            for beam in range(N_BEAM):
                if (index, beam) in drop:
                    continue
                await self.source.send_packet(spectrum_beats(beam, seq, data[index, beam]))
                self.model.packet(beam, seq, data[index, beam])
                self.sent_packets += 1
            self.round_cycle[index] = cycle()

    async def drain(self, rounds=80):
        await wait_cycles(rounds * ROUND_CYCLES)
        self.model.flush()

    # ------------------------------------------------------------------------
    # Scoreboards
    # ------------------------------------------------------------------------
    def check_jobs(self):
        """Every spectrum enters dedispersion once per enabled resolution."""
        expected = [(j.res, j.rnd, j.epoch, _mask(j.beams), _mask(b for b in j.blank if j.blank[b]),
                     _mask(b for b in j.gap if j.gap[b]), int(j.cfg))
                    for j in self.model.trace.jobs]
        observed = [(b["res"], b["rnd"], b["epoch"], b["beams"], b["blank"], b["gap"], b["cfg"])
                    for b in self.jobs.beats]
        assert observed == expected[:len(observed)], _first_difference(observed, expected)
        assert len(observed) >= len(expected) - 8, \
            f"{len(observed)} jobs seen, model queued {len(expected)}"

    def check_trials(self):
        """Every warm trial equals the model's."""
        expected = self.model.warm_trials()
        blocks = {}
        for beat in self.trials.beats:
            if beat["mark"]:
                continue
            key = (beat["beam"], beat["res"], beat["rnd"])
            blocks.setdefault(key, {})[beat["trial"]] = (_signed(beat["value"]), beat["warm"])
        compared = 0
        for key, trials in blocks.items():
            warm = all(w for _, w in trials.values())
            if key in expected:
                assert warm, f"block {key} not warm, model warm"
                values = expected[key]
                for trial, (observed, _) in trials.items():
                    assert observed == values[trial], \
                        f"trial {trial} of {key}: {observed}, model {values[trial]}"
                compared += 1
            else:
                assert not warm, f"block {key} warm, model not warm"
        return compared

    def check_triggers(self):
        observed = Counter((t["beam"], t["res"], t["trial"], t["width"], t["snr"], t["time"])
                           for t in self.triggers.events)
        expected = Counter((t.beam, t.res, t.trial, t.width, t.snr, t.time)
                           for t in self.model.triggers)
        assert observed == expected, f"triggers differ: extra {observed - expected}, " \
                                     f"missing {expected - observed}"

    def check_records(self):
        assert not self.axi.protocol_errors, self.axi.protocol_errors
        records = [Record.from_words(words) for _, words, bresp in self.axi.bursts if bresp == 0]
        expected = self.model.records
        observed = [(r.beam, r.res, r.trial, r.width, r.snr, r.time, r.flags) for r in records]
        wanted = [(r.beam, r.res, r.trial, r.width, r.snr, r.time, r.flags) for r in expected]
        assert Counter(observed) == Counter(wanted[:len(observed)]), \
            "records differ from the model"
        return len(records)

    def check_pulses(self, pulses, trial_scale):
        """Pulses without a matching trigger within the bound of their completing round."""
        misses = []
        for pulse in pulses:
            found = False
            for event in self.triggers.events:
                step = 1 << event["res"]
                done = self.round_cycle.get((pulse.last_round // step) * step + step - 1)
                if done is None or not pulse_matches(event, pulse, trial_scale):
                    continue
                if 0 <= event["cycle"] - done <= TRIGGER_BOUND_ROUNDS * ROUND_CYCLES:
                    found = True
            if not found:
                misses.append(pulse)
        return misses


def _mask(beams):
    mask = 0
    for beam in beams:
        mask |= 1 << beam
    return mask


def _signed(raw, width=TEST_SIZE.state_w):
    return raw - (1 << width) if raw >> (width - 1) else raw


def _first_difference(observed, expected):
    for index, (a, b) in enumerate(zip(observed, expected)):
        if a != b:
            return f"job {index}: observed {a}, model {b}"
    return "length differs"


def pulse_matches(trigger, pulse, trial_scale):
    """Beam, DM within one trial and time within one sample at the trigger's resolution."""
    res = trigger["res"] if isinstance(trigger, dict) else trigger.res
    trial = trigger["trial"] if isinstance(trigger, dict) else trigger.trial
    time = trigger["time"] if isinstance(trigger, dict) else trigger.time
    beam = trigger["beam"] if isinstance(trigger, dict) else trigger.beam
    step = 1 << res
    expected_trial = pulse.dm_delay / step / trial_scale
    tolerance = max(1.0, 1.0 / trial_scale)
    sample_end = (pulse.last_round // step) * step + step - 1
    return (beam == pulse.beam and abs(trial - expected_trial) <= tolerance
            and abs(time - sample_end) <= step)


def config_for(plan, beams=0xF, resolutions=0x7, **regs):
    """Test configuration: fast seeding, short settle, thresholds in Q8.8."""
    config = Config(plan=plan, plan_swap=True)
    config.regs.update({
        "BEAM_EN": beams,
        "RES_EN": resolutions,
        "NORM_CTRL": (0x60 << R["NORM_CLIP_LSB"]) | 8,
        "RFI_CTRL": (0x060 << R["RFI_CHAN_THR_LSB"]) | 0x1 | (3 << R["RFI_SK_M_LSB"]),
        "MF_CTRL": (64 << R["MF_SETTLE_LSB"]) | (0x40 << R["MF_CLIP_LSB"]) | 4,
        "THRESH": (0x0A00 << R["THR_TRIG_LSB"]) | 0x0700,
        "CLUSTER_CTRL": (16 << R["CLU_HOLD_LSB"]) | (8 << R["CLU_LINK_DM_LSB"]) | 8,
    })
    for name, number in regs.items():
        config.regs[name.upper()] = number
    return config


def noise_rounds(n_rounds, freqs, pulses=(), seed=1):
    from ovfmodel.stimulus import make_spectra
    return make_spectra(n_rounds, N_BEAM, freqs, pulses, seed)


# ============================================================================
# Scenarios
# ============================================================================
def pulse_scenario(seed=1, n_rounds=1300, max_delay=31, start=760, spacing=90):
    """Short-DM plan and one pulse per beam every spacing rounds from start."""
    from ovfmodel.plan import compile_plan
    from ovfmodel.stimulus import Pulse
    rng = np.random.default_rng(seed)
    plan = compile_plan(max_delay=max_delay)
    pulses = []
    for index, t_end in enumerate(range(start, n_rounds - 80, spacing)):
        for beam in range(N_BEAM):
            width = float(rng.choice([1, 2, 3, 4, 6, 8, 12]))
            delay = float(rng.uniform(2.0, max_delay - 1.0))
            pulses.append(Pulse(beam, delay, width, t_end + beam * 7 + rng.uniform(0, 1),
                                float(rng.uniform(14, 24))))
    data = noise_rounds(n_rounds, plan.freqs, pulses, seed)
    return plan, pulses, data
