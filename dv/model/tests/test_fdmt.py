# ----------------------------------------------------------------------------
# test_fdmt.py: FDMT model against direct dedispersion
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from ovfmodel.consts import TEST_SIZE
from ovfmodel.fdmt import FdmtEngine, Job, dedisperse_direct
from ovfmodel.plan import (DST_FIFO, DST_RING, DST_TRIAL, compile_plan, encode_add,
                           encode_move, length_of_code)

BEAMS = (0, 1, 2, 3)


def random_samples(rng, n_time):
    return rng.integers(-8, 8, size=(len(BEAMS), n_time, TEST_SIZE.n_chan))


def run(engine, samples, res=0, blank_at=0):
    """Feed one job per step and collect the trials of every beam."""
    n_time = samples.shape[1]
    values = np.zeros((len(BEAMS), n_time, TEST_SIZE.n_dm), dtype=np.int64)
    warm = np.zeros((len(BEAMS), n_time), dtype=bool)
    for t in range(n_time):
        job = Job(res=res, rnd=t, beams=BEAMS,
                  samples={b: samples[b, t] for b in BEAMS},
                  blank={b: t == blank_at for b in BEAMS})
        for block in engine.run_job(job):
            assert list(block.trials) == list(range(TEST_SIZE.n_dm))
            values[block.beam, t] = block.values
            warm[block.beam, t] = block.warm
    return values, warm


@pytest.mark.parametrize("max_delay", [None, 15])
def test_engine_equals_direct(max_delay):
    plan = compile_plan(max_delay=max_delay)
    rng = np.random.default_rng(3)
    n_time = plan.warmup + 300
    samples = random_samples(rng, n_time)
    engine = FdmtEngine(seed=7)
    engine.load_plan(plan.entries, plan.level_end, plan.warmup)
    assert engine.plan.fast is not None
    values, warm = run(engine, samples, res=2)
    assert not warm[:, :plan.warmup].any() and warm[:, plan.warmup:].all()
    for beam in BEAMS:
        direct = dedisperse_direct(samples[beam], plan.delays)
        assert (values[beam, plan.warmup:] == direct[plan.warmup:]).all()
    assert engine.plan_errors == 0
    assert not engine.fifo


def test_warm_trials_ignore_initial_memory():
    plan = compile_plan(max_delay=31)
    samples = random_samples(np.random.default_rng(4), plan.warmup + 50)
    outputs = []
    for seed in (1, 2):
        engine = FdmtEngine(seed=seed)
        engine.load_plan(plan.entries, plan.level_end, plan.warmup)
        outputs.append(run(engine, samples))
    (first, warm), (second, _) = outputs
    assert (first[:, warm[0]] == second[:, warm[0]]).all()
    assert (first[:, :plan.warmup - 2] != second[:, :plan.warmup - 2]).any()


def test_sequential_equals_fast():
    plan = compile_plan(max_delay=40)
    samples = random_samples(np.random.default_rng(5), 120)
    fast = FdmtEngine(seed=9)
    slow = FdmtEngine(seed=9, force_sequential=True)
    for engine in (fast, slow):
        engine.load_plan(plan.entries, plan.level_end, plan.warmup)
    a, _ = run(fast, samples)
    b, _ = run(slow, samples)
    assert (a == b).all()
    assert (fast.mem == slow.mem).all()


def test_bad_plan_suppresses_and_counts():
    sizes = TEST_SIZE
    words = sizes.stream_words
    entries = [encode_move(0, 0), encode_move(1, DST_RING, words - 2, 1),
               encode_add(1, 2, words, 1, 0, 0), encode_add(1, 2, 0, 0, 0, 1)]
    engine = FdmtEngine(seed=1)
    engine.load_plan(entries, [1, 3], 0)
    assert engine.plan.fast is None
    samples = {b: np.arange(sizes.n_chan) - 3 for b in BEAMS}
    blocks = engine.run_job(Job(res=0, rnd=0, beams=(0,), samples=samples))
    # the second ADD pops an empty FIFO; its ring is in range
    assert blocks[0].values[0] == -3
    assert engine.plan_errors == 2


@pytest.mark.parametrize("code", range(32))
def test_long_ring_codes_suppressed(code):
    """Channel 1 passes through a ring of the given code at base 0 into trial 0."""
    k = code & 15
    allowed = k <= (9 if code & 16 else 10)
    fits = length_of_code(code) <= TEST_SIZE.stream_words
    entries = [encode_move(0, DST_FIFO), encode_move(1, DST_RING, 0, code),
               encode_add(1, DST_TRIAL, 0, code, 0, 0)]
    samples = {b: np.arange(TEST_SIZE.n_chan) + 2 for b in BEAMS}
    results = []
    for sequential in (False, True):
        engine = FdmtEngine(seed=2, force_sequential=sequential)
        engine.load_plan(entries, [1, 2], 0)
        blocks = engine.run_job(Job(res=0, rnd=0, beams=(0,), samples=samples))
        results.append((int(blocks[0].values[0]), engine.plan_errors))
    if allowed and fits:
        assert results == [(5, 0), (5, 0)]
    else:
        # the write and the read are both suppressed, and the read returns zero
        assert results == [(2, 2), (2, 2)]


def test_step_and_gap_counters():
    plan = compile_plan(max_delay=7)
    engine = FdmtEngine()
    engine.load_plan(plan.entries, plan.level_end, plan.warmup)
    zeros = {b: np.zeros(TEST_SIZE.n_chan, dtype=np.int64) for b in BEAMS}
    engine.run_job(Job(res=1, rnd=1, beams=(0, 1), samples=zeros, blank={0: True}, gap={1: True}))
    blocks = engine.run_job(Job(res=1, rnd=3, beams=(0, 1), samples=zeros))
    assert [b.step for b in blocks] == [1, 1]
    assert [b.since_gap for b in blocks] == [engine.gap_max, 1]
    assert engine.step[0, 0] == 0
