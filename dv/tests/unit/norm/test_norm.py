# ----------------------------------------------------------------------------
# test_norm.py: normalizer statistics and requantizer tests
# ----------------------------------------------------------------------------
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[2] / "model"))

from ovfmodel.consts import R, TEST_SIZE  # noqa: E402
from ovfmodel.frontend import Config, Normalizer, Spectrum, requantize  # noqa: E402

N_BEAM = TEST_SIZE.n_beam
N_CHAN = TEST_SIZE.n_chan
CLOCK_PS = 1667
Z_W = 12
Q_W = 4


# ============================================================================
# Configuration and beats
# ============================================================================
def norm_config(epoch=1, shift=8, clip=0x60, vmin=0x100, gain=0x180, zero_dm=1):
    config = Config(epoch=epoch)
    config.regs["NORM_CTRL"] = (clip << R["NORM_CLIP_LSB"]) | (shift << R["NORM_SHIFT_LSB"])
    config.regs["NORM_VAR_MIN"] = vmin
    config.regs["REQ_CTRL"] = (zero_dm << R["REQ_ZERO_DM"]) | (gain << R["REQ_GAIN_LSB"])
    return config


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def marker(epoch, cfg=False, config=None):
    return {"mark": 1, "cfg": int(cfg), "beam": 0, "chan": 0, "gap": 0, "blank": 0,
            "epoch": epoch, "config": config}


def sample(beam, chan, gap, blank, epoch, **payload):
    beat = {"mark": 0, "cfg": 0, "beam": beam, "chan": chan, "gap": int(gap),
            "blank": int(blank), "epoch": epoch}
    beat.update(payload)
    return beat


# ============================================================================
# Bench
# ============================================================================
async def start(dut, config_ports):
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start()
    dut.rst_n.value = 0
    in_pfx = "ing" if hasattr(dut, "ing_valid") else "rfi"
    getattr(dut, f"{in_pfx}_valid").value = 0
    for name, value in config_ports.items():
        getattr(dut, name).value = value
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def apply_config(dut, config):
    if hasattr(dut, "cfg_norm_ctrl"):
        dut.cfg_norm_ctrl.value = config.regs["NORM_CTRL"]
        dut.cfg_norm_var_min.value = config.regs["NORM_VAR_MIN"]
    else:
        dut.cfg_req_ctrl.value = config.regs["REQ_CTRL"]


async def stream(dut, in_pfx, in_fields, beats, out_pfx, out_fields, rng, valid_rate=1.0,
                 ready_rate=1.0, max_cycles=None, reset_at=None):
    """Drive beats with random valid gaps and collect output beats under random ready."""
    handles_in = {name: getattr(dut, f"{in_pfx}_{name}") for name in in_fields}
    in_valid = getattr(dut, f"{in_pfx}_valid")
    in_ready = getattr(dut, f"{in_pfx}_ready")
    handles_out = {name: getattr(dut, f"{out_pfx}_{name}") for name in out_fields}
    out_valid = getattr(dut, f"{out_pfx}_valid")
    out_ready = getattr(dut, f"{out_pfx}_ready")
    max_cycles = max_cycles or 4 * len(beats) + 1000
    index, presented, outputs, cycles = 0, False, [], 0
    while True:
        await FallingEdge(dut.clk)
        if reset_at is not None and cycles == reset_at:
            return outputs, index, cycles
        if not presented and index < len(beats) and rng.random() < valid_rate:
            beat = beats[index]
            if beat.get("config") is not None:
                apply_config(dut, beat["config"])
            for name, handle in handles_in.items():
                handle.value = beat.get(name, 0) & ((1 << len(handle)) - 1)
            in_valid.value = 1
            presented = True
        elif not presented:
            in_valid.value = 0
        ready = rng.random() < ready_rate
        out_ready.value = int(ready)
        await ReadOnly()
        if presented and int(in_ready.value):
            index += 1
            presented = False
        if ready and int(out_valid.value):
            outputs.append({name: int(handle.value) for name, handle in handles_out.items()})
        cycles += 1
        if index == len(beats) and not presented and int(out_valid.value) == 0 and cycles > 64:
            await FallingEdge(dut.clk)
            in_valid.value = 0
            if int(out_valid.value) == 0:
                return outputs, index, cycles
        assert cycles < max_cycles, f"time-out after {cycles} cycles, {index} of {len(beats)} beats in"


def compare(outputs, expected, signed_fields, label):
    assert len(outputs) == len(expected), f"{label}: {len(outputs)} beats out, {len(expected)} expected"
    for number, (got, want) in enumerate(zip(outputs, expected)):
        for name, value in want.items():
            seen = got[name]
            if name in signed_fields:
                seen = to_signed(seen, signed_fields[name])
            assert seen == value, f"{label}: beat {number} field {name}: {seen} != {value} ({want})"


# ============================================================================
# ovf_norm_stats
# ============================================================================
STATS_IN = ("mark", "cfg", "beam", "chan", "gap", "blank", "epoch", "x")
STATS_OUT = ("mark", "cfg", "beam", "chan", "gap", "blank", "epoch", "x", "z")


def stats_run(rounds, model):
    """rounds: list of (config, cfg_marker, spectra) with spectra as (beam, x, gap, blank).

    Returns input beats, expected output beats and the z array per round and beam.
    """
    beats, expected, z_of = [], [], []
    for number, (config, cfg_marker, spectra) in enumerate(rounds):
        cfg_marker = cfg_marker or number == 0
        epoch = config.epoch
        if cfg_marker:
            beats.append(marker(epoch, True, config))
            expected.append({k: v for k, v in marker(epoch, True).items() if k != "config"} | {"x": 0, "z": 0})
        zs = {}
        for beam, x, gap, blank in spectra:
            z = model.process(Spectrum(beam, np.asarray(x, dtype=np.int64), gap, blank, epoch, 0), config)
            zs[beam] = z
            for chan in range(N_CHAN):
                beats.append(sample(beam, chan, gap, blank, epoch, x=int(x[chan])))
                expected.append(sample(beam, chan, gap, blank, epoch, x=int(x[chan]), z=int(z[chan])))
        z_of.append(zs)
        beats.append(marker(epoch))
        expected.append({k: v for k, v in marker(epoch).items() if k != "config"} | {"x": 0, "z": 0})
    return beats, expected, z_of


def noise(rng, level, sigma, n=N_CHAN):
    return np.clip(np.round(rng.normal(level, sigma, n)), 0, 255).astype(np.int64)


async def stats_start(dut, config):
    await start(dut, {"cfg_norm_ctrl": config.regs["NORM_CTRL"],
                      "cfg_norm_var_min": config.regs["NORM_VAR_MIN"]})


@cocotb.test()
async def stats_random_traffic(dut):
    """Gaps, blanks, clipping and outliers under random valid and ready, bit-exact."""
    rng = np.random.default_rng(11)
    pace = random.Random(11)
    config = norm_config(shift=3, clip=0x30)
    await stats_start(dut, config)
    rounds = []
    for number in range(28):
        spectra = []
        for beam in range(N_BEAM):
            x = noise(rng, 60 + 20 * beam, 3 + 2 * beam)
            if rng.random() < 0.1:
                x[rng.integers(0, N_CHAN, 4)] = 255
            gap = number in (9, 10) and beam == 1 or number == 17 and beam == 3
            blank = number == 14 and beam in (0, 2) or number == 20 and beam == 3
            spectra.append((beam, x, gap, blank))
        rounds.append((config, False, spectra))
    beats, expected, _ = stats_run(rounds, Normalizer(TEST_SIZE))
    outputs, _, _ = await stream(dut, "ing", STATS_IN, beats, "nst", STATS_OUT, pace,
                                 valid_rate=0.8, ready_rate=0.7)
    compare(outputs, expected, {"z": Z_W}, "random traffic")


@cocotb.test()
async def stats_level_step(dut):
    """A 20% level step in mid-run: bit-exact, and the z-scores recover."""
    rng = np.random.default_rng(12)
    pace = random.Random(12)
    shift = 4
    config = norm_config(shift=shift, clip=0x60)
    await stats_start(dut, config)
    step_round, total = 40, 40 + 6 * (1 << shift)
    rounds = []
    for number in range(total):
        level = 100 if number < step_round else 120
        rounds.append((config, False, [(beam, noise(rng, level, 2.0), False, False) for beam in range(N_BEAM)]))
    beats, expected, z_of = stats_run(rounds, Normalizer(TEST_SIZE))
    outputs, _, _ = await stream(dut, "ing", STATS_IN, beats, "nst", STATS_OUT, pace,
                                 valid_rate=0.95, ready_rate=0.95)
    compare(outputs, expected, {"z": Z_W}, "level step")

    # Recovery bound: within 4 x 2^SHIFT spectra of the step the mean z of a
    # beam over 8 spectra is below 0.5 sigma and its spread is not clipped away.
    start_round = step_round + 4 * (1 << shift)
    for beam in range(N_BEAM):
        window = np.concatenate([z_of[number][beam] for number in range(start_round, start_round + 8)]) / 16.0
        assert abs(window.mean()) < 0.5, f"beam {beam}: mean z {window.mean():.2f} after recovery time"
        assert window.std() > 0.3, f"beam {beam}: z spread {window.std():.2f}, output stuck"
    step_z = np.concatenate([z_of[step_round][beam] for beam in range(N_BEAM)]) / 16.0
    assert step_z.mean() > 4.0, "the step itself must stand out"


@cocotb.test()
async def stats_constant_then_live(dut):
    """Channels constant while seeding sit at the variance floor and still follow live data."""
    rng = np.random.default_rng(13)
    pace = random.Random(13)
    shift = 4
    config = norm_config(shift=shift, clip=0x60)
    await stats_start(dut, config)
    live_round, total = 24, 24 + 5 * (1 << shift)
    rounds = []
    for number in range(total):
        spectra = []
        for beam in range(N_BEAM):
            x = noise(rng, 120, 4.0)
            if number < live_round:
                x[:16] = 100
            spectra.append((beam, x, False, False))
        rounds.append((config, False, spectra))
    beats, expected, z_of = stats_run(rounds, Normalizer(TEST_SIZE))
    outputs, _, _ = await stream(dut, "ing", STATS_IN, beats, "nst", STATS_OUT, pace,
                                 valid_rate=1.0, ready_rate=0.9)
    compare(outputs, expected, {"z": Z_W}, "constant then live")
    start_round = live_round + 4 * (1 << shift)
    window = np.concatenate([z_of[number][beam][:16] for number in range(start_round, total)
                             for beam in range(N_BEAM)]) / 16.0
    assert abs(window.mean()) < 0.5, f"mean z {window.mean():.2f} of the formerly constant channels"
    assert window.std() > 0.3, "formerly constant channels stuck"


@cocotb.test()
async def stats_epoch_change(dut):
    """A configuration marker switches shift, clip and floor between rounds."""
    rng = np.random.default_rng(14)
    pace = random.Random(14)
    first = norm_config(epoch=1, shift=2, clip=0x20, vmin=0x100)
    second = norm_config(epoch=2, shift=5, clip=0x48, vmin=0x400)
    third = norm_config(epoch=3, shift=1, clip=0x10, vmin=0x80)
    await stats_start(dut, first)
    rounds = []
    for number in range(30):
        config = first if number < 10 else second if number < 20 else third
        spectra = [(beam, noise(rng, 80, 5), number == 25 and beam == 2, False) for beam in range(N_BEAM)]
        rounds.append((config, number in (10, 20), spectra))
    beats, expected, _ = stats_run(rounds, Normalizer(TEST_SIZE))
    outputs, _, _ = await stream(dut, "ing", STATS_IN, beats, "nst", STATS_OUT, pace,
                                 valid_rate=0.9, ready_rate=0.8)
    compare(outputs, expected, {"z": Z_W}, "epoch change")


@cocotb.test()
async def stats_first_epoch_after_reset(dut):
    """The first beat after reset takes its configuration even at the last epoch value."""
    rng = np.random.default_rng(16)
    pace = random.Random(16)
    config = norm_config(epoch=15, shift=3, clip=0x40, vmin=0x200)
    await stats_start(dut, config)
    rounds = [(config, False, [(beam, noise(rng, 90, 4), False, False) for beam in range(N_BEAM)])
              for _ in range(8)]
    beats, expected, _ = stats_run(rounds, Normalizer(TEST_SIZE))
    outputs, _, _ = await stream(dut, "ing", STATS_IN, beats, "nst", STATS_OUT, pace,
                                 valid_rate=0.9, ready_rate=0.9)
    compare(outputs, expected, {"z": Z_W}, "first epoch after reset")


@cocotb.test()
async def stats_reset_mid_traffic(dut):
    """Reset under traffic, then a fresh start over stale RAM contents, bit-exact."""
    rng = np.random.default_rng(15)
    pace = random.Random(15)
    config = norm_config(shift=3, clip=0x40)
    await stats_start(dut, config)
    rounds = [(config, False, [(beam, noise(rng, 50, 6), False, False) for beam in range(N_BEAM)])
              for _ in range(6)]
    beats, _, _ = stats_run(rounds, Normalizer(TEST_SIZE))
    await stream(dut, "ing", STATS_IN, beats, "nst", STATS_OUT, pace, valid_rate=0.9,
                 ready_rate=0.5, reset_at=700)
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.ing_ready.value) == 0, "ready while in reset"
    assert int(dut.nst_valid.value) == 0, "valid while in reset"
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.ing_valid.value = 0
    dut.rst_n.value = 1

    # The first beat is offered in the first cycle after reset.
    rounds = [(config, False, [(beam, noise(rng, 140, 3), False, False) for beam in range(N_BEAM)])
              for _ in range(10)]
    beats, expected, _ = stats_run(rounds, Normalizer(TEST_SIZE, seed=99))
    outputs, _, _ = await stream(dut, "ing", STATS_IN, beats, "nst", STATS_OUT, pace,
                                 valid_rate=1.0, ready_rate=0.8)
    compare(outputs, expected, {"z": Z_W}, "after reset")


@cocotb.test()
async def stats_full_rate(dut):
    """With valid and ready always high, one beat is accepted every cycle."""
    rng = np.random.default_rng(16)
    pace = random.Random(16)
    config = norm_config(shift=4)
    await stats_start(dut, config)
    rounds = [(config, False, [(beam, noise(rng, 90, 4), False, False) for beam in range(N_BEAM)])
              for _ in range(8)]
    beats, expected, _ = stats_run(rounds, Normalizer(TEST_SIZE))
    outputs, _, cycles = await stream(dut, "ing", STATS_IN, beats, "nst", STATS_OUT, pace)
    compare(outputs, expected, {"z": Z_W}, "full rate")
    assert cycles <= len(beats) + 100, f"{cycles} cycles for {len(beats)} beats"


# ============================================================================
# ovf_norm_requant
# ============================================================================
REQ_IN = ("mark", "cfg", "beam", "chan", "gap", "blank", "epoch", "z", "masked")
REQ_OUT = ("mark", "cfg", "beam", "chan", "gap", "blank", "epoch", "q")


def requant_run(rounds):
    """rounds: list of (config, cfg_marker, spectra) with spectra as (beam, z, mask, gap, blank)."""
    beats, expected = [], []
    for number, (config, cfg_marker, spectra) in enumerate(rounds):
        cfg_marker = cfg_marker or number == 0
        epoch = config.epoch
        if cfg_marker:
            beats.append(marker(epoch, True, config))
            expected.append({k: v for k, v in marker(epoch, True).items() if k != "config"} | {"q": 0})
        for beam, z, mask, gap, blank in spectra:
            q = requantize(np.asarray(z, dtype=np.int64), np.asarray(mask, dtype=bool), gap, config)
            for chan in range(N_CHAN):
                beats.append(sample(beam, chan, gap, blank, epoch, z=int(z[chan]), masked=int(mask[chan])))
                expected.append(sample(beam, chan, gap, blank, epoch, q=int(q[chan])))
        beats.append(marker(epoch))
        expected.append({k: v for k, v in marker(epoch).items() if k != "config"} | {"q": 0})
    return beats, expected


def random_z(rng, offset=0.0, spread=16.0):
    z = np.round(rng.normal(offset, spread, N_CHAN)).astype(np.int64)
    z[rng.random(N_CHAN) < 0.03] = 2047
    z[rng.random(N_CHAN) < 0.03] = -2048
    return np.clip(z, -2048, 2047)


async def requant_start(dut, config):
    await start(dut, {"cfg_req_ctrl": config.regs["REQ_CTRL"]})


@cocotb.test()
async def requant_random_traffic(dut):
    """Masks, gaps, zero-DM offsets and saturation under random valid and ready, bit-exact."""
    rng = np.random.default_rng(21)
    pace = random.Random(21)
    config = norm_config(gain=0x180, zero_dm=1)
    await requant_start(dut, config)
    rounds = []
    for number in range(20):
        spectra = []
        for beam in range(N_BEAM):
            z = random_z(rng, offset=rng.normal(0, 200), spread=8 + 8 * beam)
            mask = rng.random(N_CHAN) < 0.15
            if number == 7 and beam == 0:
                mask[:] = True
            gap = number in (4, 12) and beam == 2
            spectra.append((beam, z, mask, gap, number == 3 and beam == 1))
        rounds.append((config, False, spectra))
    beats, expected = requant_run(rounds)
    outputs, _, _ = await stream(dut, "rfi", REQ_IN, beats, "nrq", REQ_OUT, pace,
                                 valid_rate=0.8, ready_rate=0.6)
    compare(outputs, expected, {"q": Q_W}, "random traffic")


@cocotb.test()
async def requant_epoch_change(dut):
    """Gain and zero-DM switch at configuration markers, and empty rounds pass."""
    rng = np.random.default_rng(22)
    pace = random.Random(22)
    configs = [norm_config(epoch=1, gain=0x180, zero_dm=1), norm_config(epoch=2, gain=0x0FFF, zero_dm=0),
               norm_config(epoch=3, gain=0x0040, zero_dm=1), norm_config(epoch=4, gain=0xFFFF, zero_dm=1)]
    await requant_start(dut, configs[0])
    rounds = []
    for number in range(16):
        config = configs[number // 4]
        beams = [] if number in (5, 6) else range(N_BEAM)
        spectra = [(beam, random_z(rng, rng.normal(0, 50), 20), rng.random(N_CHAN) < 0.1, False, False)
                   for beam in beams]
        rounds.append((config, number % 4 == 0 and number > 0, spectra))
    beats, expected = requant_run(rounds)
    outputs, _, _ = await stream(dut, "rfi", REQ_IN, beats, "nrq", REQ_OUT, pace,
                                 valid_rate=0.9, ready_rate=0.9)
    compare(outputs, expected, {"q": Q_W}, "epoch change")


@cocotb.test()
async def requant_full_rate(dut):
    """With valid and ready always high, one beat is accepted every cycle."""
    rng = np.random.default_rng(23)
    pace = random.Random(23)
    config = norm_config()
    await requant_start(dut, config)
    rounds = [(config, False, [(beam, random_z(rng), rng.random(N_CHAN) < 0.1, False, False)
                               for beam in range(N_BEAM)]) for _ in range(8)]
    beats, expected = requant_run(rounds)
    outputs, _, cycles = await stream(dut, "rfi", REQ_IN, beats, "nrq", REQ_OUT, pace)
    compare(outputs, expected, {"q": Q_W}, "full rate")
    assert cycles <= len(beats) + 100, f"{cycles} cycles for {len(beats)} beats"


@cocotb.test()
async def requant_every_unmasked_count(dut):
    """Zero-DM subtraction with every count of unmasked channels from 0 to N_CHAN, bit-exact."""
    rng = np.random.default_rng(25)
    pace = random.Random(25)
    config = norm_config(gain=0x180, zero_dm=1)
    await requant_start(dut, config)
    spectra = []
    for unmasked in range(N_CHAN + 1):
        mask = np.ones(N_CHAN, dtype=bool)
        mask[rng.permutation(N_CHAN)[:unmasked]] = False
        spectra.append((random_z(rng, rng.normal(0, 100), 12), mask))
    rounds = []
    for start in range(0, len(spectra), N_BEAM):
        group = spectra[start:start + N_BEAM]
        rounds.append((config, False, [(beam, z, mask, False, False)
                                       for beam, (z, mask) in enumerate(group)]))
    beats, expected = requant_run(rounds)
    outputs, _, _ = await stream(dut, "rfi", REQ_IN, beats, "nrq", REQ_OUT, pace,
                                 valid_rate=0.9, ready_rate=0.8)
    compare(outputs, expected, {"q": Q_W}, "every unmasked count")


@cocotb.test()
async def requant_reset_mid_traffic(dut):
    """Reset while both banks hold spectra, then clean traffic, bit-exact."""
    rng = np.random.default_rng(24)
    pace = random.Random(24)
    config = norm_config()
    await requant_start(dut, config)
    rounds = [(config, False, [(beam, random_z(rng), rng.random(N_CHAN) < 0.1, False, False)
                               for beam in range(N_BEAM)]) for _ in range(4)]
    beats, _ = requant_run(rounds)
    await stream(dut, "rfi", REQ_IN, beats, "nrq", REQ_OUT, pace, valid_rate=1.0,
                 ready_rate=0.2, reset_at=300)
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.rfi_ready.value) == 0, "ready while in reset"
    assert int(dut.nrq_valid.value) == 0, "valid while in reset"
    await FallingEdge(dut.clk)
    dut.rfi_valid.value = 0
    dut.rst_n.value = 1
    rounds = [(config, False, [(beam, random_z(rng), rng.random(N_CHAN) < 0.1, False, False)
                               for beam in range(N_BEAM)]) for _ in range(4)]
    beats, expected = requant_run(rounds)
    outputs, _, _ = await stream(dut, "rfi", REQ_IN, beats, "nrq", REQ_OUT, pace,
                                 valid_rate=1.0, ready_rate=0.7)
    compare(outputs, expected, {"q": Q_W}, "after reset")


# ============================================================================
# pytest entry points
# ============================================================================
STATS_TESTS = ["stats_random_traffic", "stats_level_step", "stats_constant_then_live",
               "stats_epoch_change", "stats_first_epoch_after_reset", "stats_reset_mid_traffic",
               "stats_full_rate"]
REQUANT_TESTS = ["requant_random_traffic", "requant_epoch_change", "requant_full_rate",
                 "requant_reset_mid_traffic", "requant_every_unmasked_count"]


@pytest.mark.parametrize("toplevel, tests", [("ovf_norm_stats", STATS_TESTS),
                                              ("ovf_norm_requant", REQUANT_TESTS)])
def test_norm(toplevel, tests):
    from ovf_build import REPO, TEST_SIZE as SIZE, run_cocotb
    run_cocotb(
        toplevel=toplevel,
        filelists=["rtl/norm/norm.f"],
        test_module="test_norm",
        build_name=f"norm/{toplevel}",
        parameters=SIZE,
        extra_sources=[REPO / "dv/sva/ovf_norm_chk.sv", REPO / "dv/sva/ovf_chk_arm.sv"],
        testcase=tests,
        test_dir=HERE,
        seed=1,
    )
