# ----------------------------------------------------------------------------
# test_frontend.py: front-end model checks
# ----------------------------------------------------------------------------
import math

import numpy as np

from ovfmodel.consts import TEST_SIZE, Sizes
from ovfmodel.frontend import (RSQRT_TABLE, Config, Decimator, Ingest, Normalizer, Spectrum,
                               requantize, rsqrt)


# ============================================================================
# Reciprocal square root
# ============================================================================
def test_rsqrt_table():
    assert RSQRT_TABLE[16] == round(2 ** 15 / math.sqrt(16.5 / 16))
    assert RSQRT_TABLE[63] == round(2 ** 15 / math.sqrt(63.5 / 16))
    assert RSQRT_TABLE[16:].max() < 1 << 16


def test_rsqrt_error_bound():
    rng = np.random.default_rng(1)
    values = np.concatenate([np.arange(1, 5000), rng.integers(1, 1 << 32, 200000),
                             (1 << np.arange(32)), (1 << np.arange(1, 33)) - 1])
    y, k = rsqrt(values)
    approx = y.astype(np.float64) * 2.0 ** -(15.0 + k)
    error = approx * np.sqrt(values.astype(np.float64)) - 1.0
    assert np.abs(error).max() < 2e-3
    assert rsqrt(0) == (65535, 0)
    assert rsqrt(1) == (min(65535, int(y[0])), 0)
    assert (y <= 65535).all()


# ============================================================================
# Normalizer, requantizer, decimator
# ============================================================================
def test_normalizer_seeds_and_tracks():
    config = Config()
    norm = Normalizer()
    rng = np.random.default_rng(2)
    zs = []
    for t in range(400):
        x = np.clip(np.round(rng.normal(80, 10, TEST_SIZE.n_chan)), 0, 255).astype(np.int64)
        zs.append(norm.process(Spectrum(0, x, False, t == 0, 0, t), config))
    assert (zs[0] == 0).all()
    late = np.array(zs[200:]) / 16.0
    assert abs(late.mean()) < 0.1
    assert 0.85 < late.std() < 1.15


def test_normalizer_follows_level_step():
    config = Config()
    norm = Normalizer()
    rng = np.random.default_rng(3)
    for t in range(600):
        level = 80 if t < 200 else 96
        x = np.clip(np.round(rng.normal(level, 4, TEST_SIZE.n_chan)), 0, 255).astype(np.int64)
        z = norm.process(Spectrum(1, x, False, t == 0, 0, t), config) / 16.0
    assert abs(z.mean()) < 0.5


def test_requantize_zero_dm():
    config = Config()
    z = np.full(TEST_SIZE.n_chan, 40)
    mask = np.zeros(TEST_SIZE.n_chan, dtype=bool)
    assert (requantize(z, mask, False, config) == 0).all()
    z[3] = 40 + 32
    q = requantize(z, mask, False, config)
    assert q[3] == 3 and q[0] == 0
    assert (requantize(z, mask, True, config) == 0).all()


def test_decimator_gains_and_jobs():
    config = Config()
    config.regs["RES_EN"] = 0x1F
    decim = Decimator()
    ones = {b: np.full(TEST_SIZE.n_chan, 2) for b in range(4)}
    flags = {b: (False, False) for b in range(4)}
    counts = []
    for t in range(16):
        jobs = decim.push_round(None, ones, flags, config, t)
        counts.append([j.res for j in jobs])
    assert counts[0] == [0] and counts[1] == [0, 1] and counts[15] == [0, 1, 2, 3, 4]
    final = decim.push_round(None, ones, flags, config, 16)
    assert final[0].samples[0][0] == 2
    samples = {j.res: j.samples[0][0] for j in jobs}
    assert samples == {0: 2, 1: 3, 2: 4, 3: 6, 4: 7}


# ============================================================================
# Ingest
# ============================================================================
def test_ingest_fills_and_resyncs():
    config = Config()
    config.regs["BEAM_EN"] = 0xF
    ingest = Ingest()
    data = np.zeros(TEST_SIZE.n_chan)
    rounds = []
    for beam in range(4):
        rounds += ingest.packet(beam, 100, data, config)
    assert len(rounds) == 1 and rounds[0].spectra[0].blank
    for beam in (0, 1, 3):
        rounds += ingest.packet(beam, 101, data, config)
    rounds += ingest.packet(0, 103, data, config)
    assert [r.seq for r in rounds] == [100, 101, 102]
    assert rounds[1].spectra[2].gap and all(s.gap for s in rounds[2].spectra)
    assert ingest.packet(1, 101, data, config) == [] and ingest.counts["LATE"] == 1
    out = ingest.packet(0, 0, data, config)
    assert ingest.counts["RESYNC"] == 1 and out[0].seq == 103
    for beam in range(1, 4):
        out += ingest.packet(beam, 0, data, config)
    assert out[-1].seq == 0 and all(s.blank for s in out[-1].spectra)


# ============================================================================
# Idle input
# ============================================================================
ROUND = TEST_SIZE.round_cycles


def idle_ingest(first=500):
    config = Config()
    config.regs["BEAM_EN"] = 0xF
    ingest = Ingest()
    data = np.zeros(TEST_SIZE.n_chan)
    for beam in range(4):
        ingest.packet(beam, first, data, config)
    ingest.packet(0, first + 1, data, config)
    return ingest, config, data


def test_round_cycles():
    assert TEST_SIZE.round_cycles == 2289
    assert Sizes(n_chan=1024).round_cycles == 36621


def test_idle_close_due_times():
    ingest, config, _ = idle_ingest()
    assert ingest.idle(8 * ROUND - 1, config) == []
    first = ingest.idle(8 * ROUND, config)
    assert [r.seq for r in first] == [501]
    assert not first[0].spectra[0].gap and all(s.gap for s in first[0].spectra[1:])
    assert ingest.idle(9 * ROUND - 1, config) == []
    assert [r.seq for r in ingest.idle(11 * ROUND, config)] == [502, 503, 504]
    assert ingest.counts["GAP_FILLED"] == 3 + 3 * 4
    assert ingest.open_seq == 505


def test_idle_fill_limit_and_lost_beams():
    ingest, config, _ = idle_ingest()
    rounds = ingest.idle(10_000 * ROUND, config)
    assert len(rounds) == 320 and ingest.open_seq == 501 + 320
    assert ingest.counts["LOST"] == 4 and all(ingest.lost)
    assert ingest.idle(20_000 * ROUND, config) == []


def test_no_idle_close_before_first_packet():
    ingest = Ingest()
    assert ingest.idle(100 * ROUND, Config()) == []
    assert ingest.open_seq is None


def test_packet_after_idle_close_behind_resyncs():
    ingest, config, data = idle_ingest()
    ingest.idle(8 * ROUND, config)
    out = ingest.packet(1, 501, data, config)
    assert ingest.counts["RESYNC"] == 1 and ingest.counts["LATE"] == 0
    assert [r.seq for r in out] == [502] and ingest.open_seq == 501
    for beam in (0, 2, 3):
        out += ingest.packet(beam, 501, data, config)
    assert out[-1].seq == 501 and all(s.blank for s in out[-1].spectra)

    # only the first packet after the idle close resynchronizes
    assert ingest.packet(0, 500, data, config) == [] and ingest.counts["LATE"] == 1


def test_packet_after_idle_close_follows_table():
    ingest, config, data = idle_ingest()
    ingest.idle(9 * ROUND, config)
    assert ingest.packet(2, 503, data, config) == []
    assert ingest.open_seq == 503 and ingest.counts["RESYNC"] == 0

    ingest, config, data = idle_ingest()
    ingest.idle(9 * ROUND, config)
    out = ingest.packet(2, 506, data, config)
    assert [r.seq for r in out] == [503, 504, 505] and ingest.counts["RESYNC"] == 0


def test_idle_stretch_ends_with_packet():
    ingest, config, data = idle_ingest()
    ingest.idle(8 * ROUND + 10, config)
    ingest.packet(0, 502, data, config)
    assert ingest.idle(8 * ROUND - 1, config) == []
    assert [r.seq for r in ingest.idle(8 * ROUND, config)] == [502]


def test_idle_close_wraps_sequence():
    config = Config()
    config.regs["BEAM_EN"] = 0x1
    config.regs["SPP"] = 16
    config.regs["TIME_EPOCH_HI"] = 1
    ingest = Ingest()
    data = np.zeros(TEST_SIZE.n_chan)
    last = (1 << 48) - 1
    for beam in range(4):
        ingest.packet(beam, last, data, config)
    rounds = ingest.idle(9 * ROUND, config)
    assert [r.seq for r in rounds] == [0, 1]
    assert [r.time for r in rounds] == [1 << 32, (1 << 32) + 16]
