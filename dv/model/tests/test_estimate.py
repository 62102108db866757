# ----------------------------------------------------------------------------
# test_estimate.py: centre trial and reported position of an event
# ----------------------------------------------------------------------------
from types import SimpleNamespace

import numpy as np
import pytest

from ovfmodel.consts import P, R, TEST_SIZE
from ovfmodel.detect import Clusterer, MatchedFilter, MfOutput, Point, find_peaks, middle_trial
from ovfmodel.fdmt import TrialBlock
from ovfmodel.frontend import Config

N_DM = TEST_SIZE.n_dm
RUN_SHIFT = P["RUN_SHIFT"]
RUN_REACH = P["RUN_REACH"]
CAND = 7 * 256
TRIG = 10 * 256


def config(link_t=8, link_delay=8, hold=16):
    regs = Config()
    regs.regs["THRESH"] = (TRIG << R["THR_TRIG_LSB"]) | CAND
    regs.regs["CLUSTER_CTRL"] = ((hold << R["CLU_HOLD_LSB"]) | (link_delay << R["CLU_LINK_DM_LSB"])
                                 | (link_t << R["CLU_LINK_T_LSB"]))
    return regs


def points_of(values, res=0, rnd=100, previous=None):
    """Points of one stream step whose best S/N per trial is values (Q8.8)."""
    snr = np.zeros(N_DM, dtype=np.int64)
    snr[:len(values)] = values
    block = SimpleNamespace(beam=0, res=res, rnd=rnd, epoch=0, since_gap=1 << 20)
    out = MfOutput(snr=snr, box=np.zeros(N_DM, dtype=np.int64), live=True, seeded_steps=100,
                   previous=previous)
    return find_peaks(block, out, config(), time=rnd)


def plateau(first, values, length=N_DM):
    snr = np.zeros(length, dtype=np.int64)
    snr[first:first + len(values)] = values
    return snr


# ============================================================================
# Centre trial
# ============================================================================
PEAK = 3200
FLOOR = PEAK - (PEAK >> RUN_SHIFT)


def test_constants_as_specified():
    assert (RUN_SHIFT, RUN_REACH, P["EST_SHIFT"]) == (4, 12, 2)


@pytest.mark.parametrize("first, length, centre", [(10, 1, 10), (10, 2, 10), (10, 6, 12),
                                                   (10, 7, 13)])
def test_flat_run_centre(first, length, centre):
    (point,) = points_of(plateau(first, [PEAK] * length))
    assert point.trial == first
    assert point.centre == centre


def test_run_floor_is_inclusive():
    # trial 23 runs from 21, exactly at the floor, to 24
    points = points_of(plateau(20, [FLOOR - 1, FLOOR, FLOOR + 1, PEAK, FLOOR, FLOOR - 1]))
    assert [(p.trial, p.centre) for p in points] == [(23, 22)]


def test_run_stops_below_floor_on_either_side():
    # trial 33 runs from 32 to 35, whose lower middle is 33
    values = [PEAK, 1000, FLOOR + 10, PEAK, FLOOR + 20, FLOOR, 1000, PEAK]
    points = points_of(plateau(30, values))
    assert [(p.trial, p.centre) for p in points] == [(30, 30), (33, 33), (37, 37)]


def test_run_reach():
    # a plateau of 30 equal trials: the point is its first trial, and its run takes
    # RUN_REACH trials to the right only
    (point,) = points_of(plateau(40, [PEAK] * 30))
    assert point.trial == 40
    assert point.centre == (40 + 40 + RUN_REACH) >> 1


def test_run_reaches_over_a_higher_trial():
    # trial 54 is a local maximum above trial 51, and the run of 51 takes every trial
    # at or above its floor, higher or not, while 54's own floor stops at 53
    higher = PEAK + 200
    values = [1000, PEAK, FLOOR + 40, FLOOR + 60, higher, FLOOR, 100]
    assert FLOOR + 60 < higher - (higher >> RUN_SHIFT)
    points = points_of(plateau(50, values))
    assert [(p.trial, p.centre) for p in points] == [(51, 53), (54, 54)]


def test_run_ends_at_the_trial_range():
    snr = np.zeros(N_DM, dtype=np.int64)
    snr[:4] = [PEAK, PEAK, PEAK, 1000]
    snr[N_DM - 3:] = [PEAK, PEAK, PEAK]
    points = points_of(snr)
    assert [(p.trial, p.centre) for p in points] == [(0, 0), (N_DM - 3, N_DM - 3)]


def test_run_to_trial_zero_keeps_the_point():
    # only trial 3 is a point, and its run reaches trial 0
    (point,) = points_of(plateau(0, [FLOOR, FLOOR + 1, FLOOR + 2, PEAK, 1000]))
    assert (point.trial, point.centre) == (3, 3)


@pytest.mark.parametrize("trial, centre", [(RUN_REACH, RUN_REACH),
                                           (RUN_REACH + 1, (RUN_REACH + 2) >> 1)])
def test_run_reach_at_trial_zero(trial, centre):
    # trials below the point rise towards it, so only the point is a local maximum
    snr = np.zeros(N_DM, dtype=np.int64)
    snr[:trial] = FLOOR + np.arange(trial)
    snr[trial] = PEAK
    (point,) = points_of(snr)
    assert (point.trial, point.centre) == (trial, centre)


def test_run_to_the_last_trial_keeps_the_point():
    (point,) = points_of(plateau(N_DM - 6, [1000, PEAK, FLOOR + 2, FLOOR + 1, FLOOR, FLOOR]))
    assert (point.trial, point.centre) == (N_DM - 5, N_DM - 5)


def test_peak_below_the_last_trial():
    # a ridge that peaks at 124 and falls off towards the last trial reports 124, where the
    # middle of its cut run would give 123
    values = [2800, 2900, 2950, 3000, 3050, 3072, 3050, 3000, 2950]
    (point,) = points_of(plateau(N_DM - 9, values))
    assert (point.trial, point.run_lo, point.run_hi) == (N_DM - 4, N_DM - 8, N_DM - 1)
    assert point.centre == N_DM - 4


def test_run_short_of_the_last_trial():
    # the run stops one trial before the end, so its middle is reported
    (point,) = points_of(plateau(N_DM - 6, [1000, PEAK, FLOOR + 2, FLOOR + 1, FLOOR, 1000]))
    assert (point.trial, point.centre) == (N_DM - 5, (2 * N_DM - 7) >> 1)


# ============================================================================
# Maximum over time
# ============================================================================
def test_point_needs_the_previous_step():
    values = plateau(10, [1000, PEAK, 1000])
    for before, kept in ((PEAK + 1, False), (PEAK, True), (0, True)):
        previous = np.zeros(N_DM, dtype=np.int64)
        previous[11] = before
        previous[12] = PEAK + 500
        points = points_of(values, previous=previous)
        assert [p.trial for p in points] == ([11] if kept else [])


def test_previous_step_of_the_stream():
    # the previous S/N is the stream's last step, and zero after a step that was not live
    filter_ = MatchedFilter(TEST_SIZE)
    regs = Config()
    regs.regs["MF_CTRL"] &= ~(0xFFF << R["MF_SETTLE_LSB"])
    seeds = np.full(N_DM, 64 << 8, dtype=np.int64)
    factors = np.full((N_DM, 10), 1 << 12, dtype=np.int64)
    rng = np.random.default_rng(5)
    outputs = []
    for step in range(90):
        warm = step != 70
        block = TrialBlock(beam=1, res=2, rnd=step, epoch=0, trials=np.arange(N_DM),
                           values=rng.integers(-8, 8, N_DM), warm=warm, since_gap=1 << 20,
                           step=step)
        outputs.append(filter_.process(block, regs, seeds, factors))
        # another stream in between must not count as the previous step
        other = TrialBlock(beam=0, res=2, rnd=step, epoch=0, trials=np.arange(N_DM),
                           values=rng.integers(-8, 8, N_DM), warm=True, since_gap=1 << 20,
                           step=step)
        filter_.process(other, regs, seeds, factors)
    assert any(out.live for out in outputs) and not all(out.live for out in outputs)
    assert not outputs[0].previous.any()
    for before, after in zip(outputs, outputs[1:]):
        expected = before.snr if before.live else np.zeros(N_DM, dtype=np.int64)
        assert np.array_equal(after.previous, expected)


# ============================================================================
# Reported position
# ============================================================================
def make_point(trial, run, snr, res=0, rnd=100):
    low, high = run
    return Point(beam=1, res=res, trial=trial, box=2, snr=snr, gap=False, rnd=rnd, epoch=0,
                 time=rnd, centre=middle_trial(low, high, N_DM - 1, trial), run_lo=low,
                 run_hi=high)


def test_trigger_and_record_report_the_centre():
    # a cluster of one point reports the point's centre trial
    clusterer = Clusterer(TEST_SIZE)
    regs = config(hold=4)
    clusterer.point(make_point(trial=20, run=(20, 26), snr=12 * 256), regs)
    clusterer.end_of_job(110, regs)
    (trigger,) = clusterer.triggers
    assert (trigger.trial, trigger.res, trigger.snr) == (23, 0, 12 * 256)
    clusterer.end_of_job(200, regs)
    (record,) = clusterer.records
    assert record.trial == 23
    # the delay span comes from the point's own trial
    assert (record.delay_min, record.delay_max) == (20, 20)


def test_linking_uses_the_own_trial():
    clusterer = Clusterer(TEST_SIZE)
    regs = config(link_delay=4)
    clusterer.point(make_point(trial=20, run=(20, 36), snr=9 * 256, rnd=100), regs)
    # own delay 29 is outside 20 + 4 + 3 + 1 (boxes of three samples, one round later)
    # although the first point's centre is 28
    clusterer.point(make_point(trial=29, run=(29, 29), snr=8 * 256, rnd=101), regs)
    assert len(clusterer.slots[1]) == 2


def test_estimate_floor():
    clusterer = Clusterer(TEST_SIZE)
    regs = config()
    peak = 16 * 256
    floor = peak - (peak >> P["EST_SHIFT"])
    clusterer.point(make_point(trial=40, run=(40, 42), snr=peak, res=0), regs)
    clusterer.point(make_point(trial=20, run=(20, 22), snr=floor - 1, res=1, rnd=101), regs)
    assert clusterer.slots[1][0].est.centre == 41
    clusterer.point(make_point(trial=10, run=(8, 10), snr=floor, res=2, rnd=103), regs)
    assert clusterer.slots[1][0].est.centre == 9
