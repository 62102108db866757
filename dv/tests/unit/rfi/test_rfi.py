# ----------------------------------------------------------------------------
# test_rfi.py: RFI excision unit tests against the front-end model
# ----------------------------------------------------------------------------
import random
import sys
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[2] / "model"))

from ovfmodel.consts import R, TEST_SIZE  # noqa: E402
from ovfmodel.frontend import Config, Rfi, Round, Spectrum  # noqa: E402

N_BEAM = TEST_SIZE.n_beam
N_CHAN = TEST_SIZE.n_chan
ROUND_BEATS = N_BEAM * N_CHAN + 1
BLOCK_MAX = 16
Z_MASK = (1 << 12) - 1
WIN_SEL_MASK = 1

# Delay beyond M rounds, in cycles, that the latency test accepts: the
# stage pipeline, the block close, the output read and the output FIFO.
LATENCY_EXTRA_MAX = 16


# ============================================================================
# Configuration words
# ============================================================================
def rfi_ctrl(clip=1, spec=1, sk=1, m=4, chan_thr=96):
    return ((clip << R["RFI_CLIP_EN"]) | (spec << R["RFI_SPEC_EN"]) | (sk << R["RFI_SK_EN"])
            | ((m - 1) << R["RFI_SK_M_LSB"]) | (chan_thr << R["RFI_CHAN_THR_LSB"]))


def rfi_spec(thr=64, shift=2, vmin=16):
    return ((thr << R["RFI_SPEC_THR_LSB"]) | (shift << R["RFI_SPEC_SHIFT_LSB"])
            | (vmin << R["RFI_SPEC_VMIN_LSB"]))


def rfi_sk(lo=2048, hi=6144):
    return (lo << R["RFI_SK_LO_LSB"]) | (hi << R["RFI_SK_HI_LSB"])


# ============================================================================
# Stimulus and expected stream
# ============================================================================
class Scenario:
    """Input beats, configuration per epoch and the model's expected output."""

    def __init__(self, rng):
        self.rng = rng
        self.beats = []
        self.events = []
        self.epoch = 0
        self.masks = [None, None]
        base = Config()
        self.configs = {0: (base, 0)}
        self.rounds = 0

    # configuration ---------------------------------------------------------
    def write_masks(self, bank, masks):
        """Masks as the copy holds them; the bench writes them before use."""
        self.masks[bank] = masks.copy()

    def commit(self, ctrl, spec, sk, bank):
        self.epoch = (self.epoch + 1) % 16
        config = Config()
        config.regs["RFI_CTRL"] = ctrl
        config.regs["RFI_SPEC"] = spec
        config.regs["RFI_SK"] = sk
        config.masks = None if self.masks[bank] is None else self.masks[bank].copy()
        config.epoch = self.epoch
        self.configs[self.epoch] = (config, bank)
        self.beats.append((1, 1, 0, 0, 0, 0, self.epoch, 0, 0))
        self.events.append(("cfg", self.epoch, len(self.beats) - 1))

    # traffic ------------------------------------------------------------------
    def noise(self, gap=False):
        if gap:
            return self.rng.integers(0, 256, N_CHAN), np.zeros(N_CHAN, dtype=np.int64)
        x = np.clip(self.rng.normal(128, 20, N_CHAN).round(), 0, 255).astype(np.int64)
        z = np.clip(self.rng.normal(0, 16, N_CHAN).round(), -2048, 2047).astype(np.int64)
        return x, z

    def add_round(self, spectra):
        """spectra: list of (beam, x, z, gap, blank) in beam order."""
        objs, z_of = [], {}
        for beam, x, z, gap, blank in spectra:
            for chan in range(N_CHAN):
                self.beats.append((0, 0, beam, chan, int(gap), int(blank), self.epoch,
                                   int(x[chan]), int(z[chan])))
            objs.append(Spectrum(beam=beam, x=np.asarray(x, dtype=np.int64), gap=bool(gap),
                                 blank=bool(blank), epoch=self.epoch, seq=self.rounds))
            z_of[beam] = np.asarray(z, dtype=np.int64)
        self.beats.append((1, 0, 0, 0, 0, 0, self.epoch, 0, 0))
        rnd = Round(seq=self.rounds, time=self.rounds, epoch=self.epoch, spectra=objs)
        self.events.append(("round", rnd, z_of, len(self.beats) - 1))
        self.rounds += 1

    def random_round(self, beams=range(N_BEAM), p_gap=0.0, blank=(), narrow=None,
                     burst=None, clip_hits=0, force_gap=(), offset=0):
        spectra = []
        for beam in beams:
            gap = self.rng.random() < p_gap or beam in force_gap
            x, z = self.noise(gap)
            if not gap:
                if beam == 0:
                    z = np.clip(z + offset, -2048, 2047)
                if narrow is not None and narrow[0] == beam:
                    x[narrow[1]] = 255 if self.rng.random() < 0.5 else 0
                if burst is not None and burst == beam:
                    z = np.clip(z + 80, -2048, 2047)
                for _ in range(clip_hits):
                    z[self.rng.integers(0, N_CHAN)] = int(self.rng.choice([-130, 130]))
            spectra.append((beam, x, z, gap, beam in blank))
        self.add_round(spectra)

    # model ----------------------------------------------------------------------
    def expected(self, seed=7):
        """Output beats in order, up to the last released round."""
        model = Rfi(TEST_SIZE, seed)
        config = self.configs[0][0]
        released = {}
        for event in self.events:
            if event[0] == "round":
                rnd, z_of = event[1], event[2]
                rnd.config = config
                for done, out in model.push_round(rnd, z_of, config):
                    released[id(done)] = out
            else:
                for done, out in model.flush(config):
                    released[id(done)] = out
                config = self.configs[event[1]][0]
        expect = []
        for event in self.events:
            if event[0] == "cfg":
                expect.append((1, 1, 0, 0, 0, 0, event[1], 0, 0))
                continue
            rnd = event[1]
            if id(rnd) not in released:
                break
            out = released[id(rnd)]
            for spectrum in rnd.spectra:
                z_out, mask = out[spectrum.beam]
                for chan in range(N_CHAN):
                    masked = int(bool(mask[chan]) and not spectrum.gap)
                    z = 0 if (spectrum.gap or masked) else int(z_out[chan])
                    expect.append((0, 0, spectrum.beam, chan, int(spectrum.gap),
                                   int(spectrum.blank), spectrum.epoch, z, masked))
            expect.append((1, 0, 0, 0, 0, 0, rnd.epoch, 0, 0))
        return expect, model


# ============================================================================
# Bench
# ============================================================================
class Bench:
    """Drives the sample bus from a beat list, one decision per cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        dut.nst_valid.value = 0
        dut.rfi_ready.value = 0
        dut.win_wr_valid.value = 0
        dut.win_wr_sel.value = 0
        dut.win_wr_addr.value = 0
        dut.win_wr_data.value = 0
        dut.win_wr_bank.value = 0
        self.drive_beat((0, 0, 0, 0, 0, 0, 0, 0, 0))
        self.set_config(Config(), 0)

    def set_config(self, config, bank):
        self.dut.cfg_rfi_ctrl.value = config.regs["RFI_CTRL"]
        self.dut.cfg_rfi_spec.value = config.regs["RFI_SPEC"]
        self.dut.cfg_rfi_sk.value = config.regs["RFI_SK"]
        self.dut.cfg_mask_bank.value = bank

    def drive_beat(self, beat):
        mark, cfg, beam, chan, gap, blank, epoch, x, z = beat
        dut = self.dut
        dut.nst_mark.value = mark
        dut.nst_cfg.value = cfg
        dut.nst_beam.value = beam
        dut.nst_chan.value = chan
        dut.nst_gap.value = gap
        dut.nst_blank.value = blank
        dut.nst_epoch.value = epoch
        dut.nst_x.value = x
        dut.nst_z.value = z & Z_MASK

    def read_out(self):
        dut = self.dut
        z = int(dut.rfi_z.value)
        if z & 0x800:
            z -= 0x1000
        return (int(dut.rfi_mark.value), int(dut.rfi_cfg.value), int(dut.rfi_beam.value),
                int(dut.rfi_chan.value), int(dut.rfi_gap.value), int(dut.rfi_blank.value),
                int(dut.rfi_epoch.value), z, int(dut.rfi_masked.value))

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.dut.nst_valid.value = 0
        await self.idle(cycles)

    async def idle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    async def run(self, scn, p_idle=0.0, p_stall=0.0, mask_writes=(), max_cycles=200000,
                  reset_after=None, release_with_beat=True, stall_window=None):
        """Offer every beat of scn in order and collect the output.

        mask_writes: list of (beat index, bank, word, data), issued when that
        beat is first offered. reset_after: assert rst_n after this many
        accepted beats and return early. stall_window: (start, length) of a
        long sink stall in cycles from the start.
        """
        dut = self.dut
        writes = sorted(mask_writes, key=lambda item: item[0])
        out, accepted, out_cycles, in_cycles = [], 0, [], []
        evt_masked = evt_spec = 0
        held = 0
        index, offered = 0, False
        epoch_seen = 0
        start = self.cycle
        # 1 in the first cycle after reset, 2 in the second, 0 once taken
        release_take = 0
        while self.cycle - start < max_cycles:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if int(dut.rst_n.value) == 0:
                dut.rst_n.value = 1
                release_take = int(release_with_beat and not (writes and writes[0][0] == 0))
            # window writes, one per cycle, all done before their beat is offered
            writes_due = bool(writes) and writes[0][0] <= index
            if writes_due:
                _, bank, word, data = writes.pop(0)
                dut.win_wr_valid.value = 1
                dut.win_wr_sel.value = WIN_SEL_MASK
                dut.win_wr_addr.value = word
                dut.win_wr_data.value = data
                dut.win_wr_bank.value = bank
            else:
                dut.win_wr_valid.value = 0
            # source
            if not offered and index < len(scn.beats) and not writes_due:
                beat = scn.beats[index]
                if beat[6] != epoch_seen:
                    epoch_seen = beat[6]
                    self.set_config(*scn.configs[epoch_seen])
                if release_take or self.rng.random() >= p_idle:
                    self.drive_beat(beat)
                    dut.nst_valid.value = 1
                    offered = True
                else:
                    dut.nst_valid.value = 0
            elif not offered:
                dut.nst_valid.value = 0
            # sink
            stalled = stall_window is not None and \
                stall_window[0] <= self.cycle - start < stall_window[0] + stall_window[1]
            sink_ready = 0 if stalled else int(self.rng.random() >= p_stall)
            dut.rfi_ready.value = sink_ready
            await ReadOnly()
            evt_masked += int(dut.rfi_evt_masked.value)
            evt_spec += int(dut.rfi_evt_spec_clip.value)
            if offered:
                if int(dut.nst_ready.value):
                    assert release_take != 1, "beat taken in the first cycle after reset"
                    release_take = 0
                    offered = False
                    in_cycles.append(self.cycle)
                    index += 1
                    accepted += 1
                else:
                    assert release_take != 2, "beat refused in the second cycle after reset"
                    if release_take == 1:
                        release_take = 2
                    else:
                        held += 1
            if int(dut.rfi_valid.value) and sink_ready:
                out.append(self.read_out())
                out_cycles.append(self.cycle)
            if reset_after is not None and accepted >= reset_after:
                await FallingEdge(dut.clk)
                self.cycle += 1
                dut.rst_n.value = 0
                dut.nst_valid.value = 0
                break
            if index >= len(scn.beats) and not offered and len(out) >= self.expect_len:
                break
        for _ in range(3):
            await FallingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            evt_masked += int(dut.rfi_evt_masked.value)
            evt_spec += int(dut.rfi_evt_spec_clip.value)
        return {"out": out, "in_cycles": in_cycles, "out_cycles": out_cycles,
                "held": held, "evt_masked": evt_masked, "evt_spec": evt_spec,
                "accepted": accepted}


def mask_write_list(bank, masks, at_beat):
    """Window writes for a [beam, chan] mask array, word j of beam b."""
    writes = []
    for beam in range(N_BEAM):
        for word in range(N_CHAN // 32):
            data = 0
            for bit in range(32):
                if masks[beam, 32 * word + bit]:
                    data |= 1 << bit
            writes.append((at_beat, bank, beam * (N_CHAN // 32) + word, data))
    return writes


def compare(got, expect, what):
    assert len(got) >= len(expect), f"{what}: {len(got)} beats out, {len(expect)} expected"
    names = ("mark", "cfg", "beam", "chan", "gap", "blank", "epoch", "z", "masked")
    for n, (g, e) in enumerate(zip(got, expect)):
        if g != e:
            diff = {name: (gv, ev) for name, gv, ev in zip(names, g, e) if gv != ev}
            raise AssertionError(f"{what}: beat {n} differs {diff}, got {g}, expected {e}")
    assert len(got) == len(expect), f"{what}: {len(got) - len(expect)} extra beats out"


def sample_latency(result):
    """Largest delay of a sample from acceptance to output, in cycles."""
    ins = [c for c, b in zip(result["in_cycles"], result["in_beats"]) if not b[0]]
    outs = [c for c, b in zip(result["out_cycles"], result["out"]) if not b[0]]
    return max(o - i for i, o in zip(ins, outs))


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_mixed_traffic(dut):
    """Clip, spectrum clip, kurtosis, masks, gaps, a bank swap and an early close."""
    rng = np.random.default_rng(11)
    scn = Scenario(rng)
    bench = Bench(dut, 11)
    await bench.reset()

    masks1 = rng.random((N_BEAM, N_CHAN)) < 0.05
    masks0 = rng.random((N_BEAM, N_CHAN)) < 0.08
    scn.write_masks(1, masks1)
    scn.commit(rfi_ctrl(m=4), rfi_spec(), rfi_sk(), 1)
    # beam 2 is blanked in round 9, so its burst in round 10 falls in seeding
    for rnd in range(14):
        scn.random_round(p_gap=0.06, blank=range(N_BEAM) if rnd == 0 else
                         ((2,) if rnd == 9 else ()),
                         narrow=(1, 10) if 4 <= rnd < 8 else None,
                         burst={6: 3, 10: 2, 11: 3}.get(rnd), clip_hits=1, offset=32)
    scn.write_masks(0, masks0)
    writes0_at = len(scn.beats) - 200
    # early close of the block of rounds 12 and 13, new M, masks and bounds
    # tight kurtosis bounds around the noise value, so that many channels flag
    scn.commit(rfi_ctrl(m=7, chan_thr=80), rfi_spec(thr=56, shift=3), rfi_sk(lo=4150, hi=4190), 0)
    # beam 0 carries a level offset throughout, so that its gap spectrum in
    # round 5 would stand out of the running statistics if it were used
    for rnd in range(10):
        scn.random_round(p_gap=0.06, narrow=(0, 33) if rnd < 7 else None,
                         burst=1 if rnd == 8 else None, clip_hits=1,
                         force_gap=(0,) if rnd == 5 else (), offset=32)
    scn.commit(rfi_ctrl(m=7, chan_thr=80), rfi_spec(thr=56, shift=3), rfi_sk(lo=4150, hi=4190), 0)

    expect, model = scn.expected()
    bench.expect_len = len(expect)
    writes = mask_write_list(1, masks1, 0) + mask_write_list(0, masks0, writes0_at)
    result = await bench.run(scn, p_idle=0.2, p_stall=0.3, mask_writes=writes)
    compare(result["out"], expect, "mixed")
    assert result["evt_masked"] == model.masked, (result["evt_masked"], model.masked)
    assert result["evt_spec"] == model.spec_clipped, (result["evt_spec"], model.spec_clipped)
    assert model.spec_clipped > 0 and model.masked > 0
    dut._log.info("mixed: %d beats, %d masked, %d spectra clipped", len(expect), model.masked,
                  model.spec_clipped)


@cocotb.test()
async def test_full_rate_latency(dut):
    """M = 16 at one beat per cycle: no input stall and the delay bound."""
    rng = np.random.default_rng(12)
    scn = Scenario(rng)
    bench = Bench(dut, 12)
    await bench.reset()
    scn.commit(rfi_ctrl(m=BLOCK_MAX), rfi_spec(), rfi_sk(), 0)
    for rnd in range(40):
        scn.random_round(p_gap=0.03, blank=range(N_BEAM) if rnd == 0 else (),
                         narrow=(2, 5) if rnd < 16 else None, burst=0 if rnd == 20 else None)
    scn.commit(rfi_ctrl(m=BLOCK_MAX), rfi_spec(), rfi_sk(), 0)
    expect, model = scn.expected()
    bench.expect_len = len(expect)
    result = await bench.run(scn)
    compare(result["out"], expect, "full rate")
    assert result["held"] == 0, f"input held {result['held']} cycles at full rate"
    result["in_beats"] = scn.beats
    latency = sample_latency(result)
    extra = latency - BLOCK_MAX * ROUND_BEATS
    dut._log.info("latency %d cycles, M x round = %d, extra %d", latency,
                  BLOCK_MAX * ROUND_BEATS, extra)
    assert extra <= LATENCY_EXTRA_MAX, f"delay {extra} cycles beyond M rounds"


@cocotb.test()
async def test_buffer_full(dut):
    """Long sink stall with short blocks and one beam: input held, nothing lost."""
    rng = np.random.default_rng(13)
    scn = Scenario(rng)
    bench = Bench(dut, 13)
    await bench.reset()
    scn.commit(rfi_ctrl(m=2), rfi_spec(shift=1), rfi_sk(), 0)
    for rnd in range(30):
        scn.random_round(beams=(2,), p_gap=0.1, blank=(2,) if rnd == 0 else (),
                         narrow=(2, 7) if rnd < 4 else None, clip_hits=1)
    scn.commit(rfi_ctrl(m=5), rfi_spec(shift=1), rfi_sk(), 0)
    for rnd in range(12):
        scn.random_round(p_gap=0.05, clip_hits=1)
    scn.commit(rfi_ctrl(m=5), rfi_spec(shift=1), rfi_sk(), 0)
    expect, model = scn.expected()
    bench.expect_len = len(expect)
    result = await bench.run(scn, p_idle=0.05, p_stall=0.1, stall_window=(100, 6000))
    compare(result["out"], expect, "buffer full")
    assert result["held"] > 1000, "the stall did not fill the buffer"


@cocotb.test()
async def test_reset_mid_block(dut):
    """Reset in the middle of a block, then a fresh stream from the first cycle."""
    rng = np.random.default_rng(14)
    first = Scenario(rng)
    bench = Bench(dut, 14)
    await bench.reset()
    first.commit(rfi_ctrl(m=4), rfi_spec(), rfi_sk(), 0)
    for rnd in range(10):
        first.random_round(p_gap=0.05, blank=range(N_BEAM) if rnd == 0 else (), clip_hits=1)
    expect_first, _ = first.expected()
    bench.expect_len = 1 << 30
    cut = 6 * ROUND_BEATS + 100
    result = await bench.run(first, p_idle=0.1, p_stall=0.2, reset_after=cut)
    got = result["out"]
    assert len(got) <= len(expect_first)
    compare(got, expect_first[:len(got)], "before reset")
    assert len(got) > 0, "nothing left before the reset"
    await bench.idle(4)

    second = Scenario(np.random.default_rng(15))
    second.commit(rfi_ctrl(m=3), rfi_spec(), rfi_sk(), 0)
    for rnd in range(8):
        second.random_round(p_gap=0.05, blank=range(N_BEAM) if rnd == 0 else (),
                            narrow=(3, 40) if rnd < 3 else None, clip_hits=1)
    second.commit(rfi_ctrl(m=3), rfi_spec(), rfi_sk(), 0)
    expect, _ = second.expected()
    bench.expect_len = len(expect)
    result = await bench.run(second, p_idle=0.1, p_stall=0.2)
    compare(result["out"], expect, "after reset")


# ============================================================================
# pytest entry
# ============================================================================
def test_rfi():
    from ovf_build import REPO, TEST_SIZE as BUILD_SIZE, run_cocotb

    run_cocotb(
        toplevel="ovf_rfi",
        filelists=["rtl/rfi/rfi.f"],
        test_module="test_rfi",
        build_name="rfi",
        parameters=BUILD_SIZE,
        extra_sources=[REPO / "dv" / "sva" / "ovf_rfi_chk.sv",
                       REPO / "dv" / "sva" / "ovf_chk_arm.sv"],
        test_dir=HERE,
    )
