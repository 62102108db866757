# ----------------------------------------------------------------------------
# test_plan.py: plan compiler checks
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from ovfmodel.consts import CHIP_SIZE, R, TEST_SIZE, Sizes
from ovfmodel.plan import (DST_FIFO, DST_RING, DST_TRIAL, KIND_ADD, KIND_MOVE,
                           ZERO_DM_STEPS, PlanError, box_variances, compile_plan, decode_entry,
                           encode_add, encode_move, ideal_delays, length_of_code, ring_length)


@pytest.fixture(scope="module")
def plan():
    return compile_plan()


# ============================================================================
# Fields
# ============================================================================
def test_ring_length_is_smallest():
    for needed in range(1, 1537):
        length, code = ring_length(needed)
        assert length_of_code(code) == length >= needed
        candidates = [n for k in range(12) for n in (1 << k, 3 << k) if n >= needed]
        assert length == min(candidates)


def test_entry_round_trip():
    entry = encode_add(1, DST_RING, 0x7FFFF, 0x1A, 1023, 0x12345, 0x0B)
    fields = decode_entry(entry)
    assert (fields["kind"], fields["pop"], fields["dst"]) == (KIND_ADD, 1, DST_RING)
    assert (fields["rd_base"], fields["rd_len"], fields["lag"]) == (0x7FFFF, 0x1A, 1023)
    assert (fields["wr_base"], fields["wr_len"]) == (0x12345, 0x0B)
    assert entry >> 62 == 0
    move = decode_entry(encode_move(1023, DST_FIFO))
    assert (move["kind"], move["channel"], move["dst"]) == (KIND_MOVE, 1023, DST_FIFO)


# ============================================================================
# Structure
# ============================================================================
def test_levels_and_trials(plan):
    fields = [decode_entry(e) for e in plan.entries]
    assert len(plan.level_end) == TEST_SIZE.levels
    assert plan.level_end[0] == TEST_SIZE.n_chan - 1
    assert all(f["kind"] == KIND_MOVE for f in fields[:TEST_SIZE.n_chan])
    assert [f["channel"] for f in fields[:TEST_SIZE.n_chan]] == list(range(TEST_SIZE.n_chan))
    assert all(f["kind"] == KIND_ADD for f in fields[TEST_SIZE.n_chan:])
    last = fields[plan.level_end[-2] + 1:]
    assert [f["dst"] for f in last] == [DST_TRIAL] * TEST_SIZE.n_dm
    assert [f["wr_base"] for f in last] == list(range(TEST_SIZE.n_dm))
    assert plan.level_end[-1] == len(plan.entries) - 1
    assert all(f["dst"] != DST_TRIAL for f in fields[:plan.level_end[-2] + 1])


def test_rings_disjoint_and_long_enough(plan):
    end = 0
    for ring in plan.rings:
        assert ring.base == end
        assert ring.length >= ring.max_lag + 1
        end = ring.base + ring.length
    assert end == plan.state_words <= TEST_SIZE.stream_words
    for f in map(decode_entry, plan.entries):
        if f["kind"] == KIND_ADD:
            assert f["lag"] < length_of_code(f["rd_len"])


def test_delays_follow_dispersion(plan):
    delays = plan.delays
    assert (delays[:, 0] == 0).all()
    assert (np.diff(delays, axis=1) >= 0).all()
    assert (delays[:, -1] == np.arange(TEST_SIZE.n_dm)).all()
    assert plan.warmup == delays.max() + 1
    error = np.abs(delays - ideal_delays(plan))
    assert error.max() <= 1.0
    assert error.mean() <= 0.29


def test_short_plan():
    short = compile_plan(max_delay=15)
    assert short.warmup == 16
    assert short.delays[-1, -1] == 15
    assert np.abs(short.delays - ideal_delays(short)).max() <= 1.0
    assert len(short.entries) < len(compile_plan().entries)


def test_one_step_plan_is_no_larger():
    # one target per sample everywhere gives the entry count of a plain FDMT
    plain = compile_plan(lower_steps=1)
    assert len(plain.entries) <= len(compile_plan().entries)
    assert np.abs(plain.delays - ideal_delays(plain)).max() <= 1.2


def test_lower_values_in_fifo_order(plan):
    # every lower-child value is popped once, in the order it was pushed
    fields = [decode_entry(e) for e in plan.entries]
    for level in range(1, TEST_SIZE.levels):
        first = plan.level_end[level - 1] + 1
        pops = sum(f["pop"] for f in fields[first:plan.level_end[level] + 1])
        assert pops == plan.fifo_pushes[level - 1]


def test_chip_size_fits():
    chip = compile_plan(CHIP_SIZE)
    assert len(chip.entries) <= CHIP_SIZE.plan_depth
    assert chip.state_words <= CHIP_SIZE.stream_words
    assert chip.warmup == CHIP_SIZE.n_dm
    assert max(r.length for r in chip.rings) <= 1024
    assert np.abs(chip.delays - ideal_delays(chip)).max() <= 1.5


# ============================================================================
# Fit check
# ============================================================================
def test_fit_check_stream_words():
    with pytest.raises(PlanError, match="STREAM_WORDS"):
        compile_plan(Sizes(4, 64, 128, 4096))


def test_fit_check_fifo(plan):
    from dataclasses import replace
    from ovfmodel.plan import check_fit
    deep = replace(plan, fifo_pushes=[TEST_SIZE.n_dm, TEST_SIZE.n_dm + 1] + plan.fifo_pushes[2:])
    with pytest.raises(PlanError, match="FIFO"):
        check_fit(deep)


def test_fit_check_plan_depth():
    with pytest.raises(PlanError, match="PLAN_DEPTH"):
        compile_plan(Sizes(4, 1024, 32, 331776))


# ============================================================================
# Tables and APB list
# ============================================================================
def test_mf_tables(plan):
    assert len(plan.seed) == TEST_SIZE.n_dm
    assert all(len(row) == 10 for row in plan.factor)
    # trial 0 keeps the rounding of every sample and of the shared zero-DM mean
    n = TEST_SIZE.n_chan
    assert plan.seed[0] == round((n / 12 + n * n * 2.25 / ZERO_DM_STEPS) * 256)
    assert plan.factor[0][0] == 4096
    # white noise: factor is 1/sqrt(w)
    var = box_variances(plan.delays[100], 2.0, zero_dm=False)
    assert var == pytest.approx([2.0 * 64 * w for w in (1, 2, 3, 4, 6, 8, 12, 16, 24, 32)])


def test_seed_matches_simulated_noise(plan):
    from ovfmodel.fdmt import dedisperse_direct
    # z in Q7.4, zero-DM mean rounded to Q7.4, gain 1.5, as the requantizer does
    rng = np.random.default_rng(5)
    n_time = 12000
    z = np.round(rng.normal(0.0, 1.0, size=(n_time, TEST_SIZE.n_chan)) * 16) / 16
    zero_dm = np.round(z.mean(axis=1, keepdims=True) * 16) / 16
    q = np.clip(np.floor((z - zero_dm) * 1.5 + 0.5), -8, 7).astype(np.int64)
    noise_var = float(q.var())
    check = compile_plan(noise_var=noise_var)
    out = dedisperse_direct(q, check.delays)[check.warmup:]
    for trial in (0, 2, 8, 40, 127):
        measured = out[:, trial].var()
        assert measured == pytest.approx(check.seed[trial] / 256, rel=0.12)
        box = np.convolve(out[:, trial], np.ones(16), mode="valid")
        expected = (check.seed[trial] / 256) * (4096 / check.factor[trial][7]) ** 2
        assert box.var() == pytest.approx(expected, rel=0.2)


def test_apb_writes(plan):
    writes = plan.apb_writes()
    addresses = [a for a, _ in writes]
    assert len(set(addresses)) == len(addresses)
    assert all(0 <= a < (1 << 18) and a % 4 == 0 for a in addresses)
    assert all(0 <= d < (1 << 32) for _, d in writes)
    assert (R["WIN_PLAN_HDR"], plan.warmup) in writes
    last = len(plan.entries) - 1
    assert (R["WIN_PLAN"] + 8 * last + 4, plan.entries[last] >> 32) in writes
