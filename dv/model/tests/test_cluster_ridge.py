# ----------------------------------------------------------------------------
# test_cluster_ridge.py: ridge ends and the reported trial of a cluster
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from ovfmodel.consts import R, TEST_SIZE
from ovfmodel.detect import Clusterer, Point
from ovfmodel.frontend import Config
from ovfmodel.plan import compile_plan
from ovfmodel.top import TopModel, make_config

N_DM = TEST_SIZE.n_dm
BEAM = 1
S_E = 10 * 256
BESIDE = S_E - (S_E >> 5)


def config(link_delay=8, hold=16):
    regs = Config()
    regs.regs["THRESH"] = ((9 * 256) << R["THR_TRIG_LSB"]) | (7 * 256)
    regs.regs["CLUSTER_CTRL"] = ((hold << R["CLU_HOLD_LSB"]) | (link_delay << R["CLU_LINK_DM_LSB"])
                                 | (32 << R["CLU_LINK_T_LSB"]))
    return regs


def point(trial, run, snr, rnd=100, res=0):
    return Point(beam=BEAM, res=res, trial=trial, box=0, snr=snr, gap=False, rnd=rnd, epoch=0,
                 time=rnd, run_lo=run[0], run_hi=run[1])


def feed(points, regs=None):
    regs = regs or config()
    clusterer = Clusterer(TEST_SIZE)
    for item in points:
        clusterer.point(item, regs)
    return clusterer


def ridge(clusterer):
    return [(c.ridge_lo, c.ridge_hi, clusterer._trial(c)) for c in clusterer.slots[BEAM]]


# ============================================================================
# Estimate is the new point
# ============================================================================
def test_new_cluster_takes_the_run():
    assert ridge(feed([point(40, (38, 45), S_E)])) == [(38, 45, 41)]


@pytest.mark.parametrize("rnd, snr, beside", [
    (100, BESIDE, True), (101, BESIDE, True), (102, BESIDE, False), (101, BESIDE - 1, False),
])
def test_point_estimate_takes_ridges_beside_it(rnd, snr, beside):
    # the first point is the cluster's estimate until the second, of S/N S_E, replaces it
    clusterer = feed([point(40, (36, 44), snr), point(42, (42, 48), S_E, rnd=rnd)])
    assert clusterer.slots[BEAM][0].est.rnd == rnd
    assert ridge(clusterer) == ([(36, 48, 42)] if beside else [(42, 48, 45)])


def test_beside_spans_one_sample_of_the_resolution():
    # at x4 the rounds may differ by 4
    for rnd, beside in ((104, True), (105, False)):
        clusterer = feed([point(10, (8, 11), BESIDE, res=2),
                          point(11, (11, 14), S_E, rnd=rnd, res=2)])
        assert ridge(clusterer)[0][:2] == ((8, 14) if beside else (11, 14))


def test_beside_needs_the_same_resolution():
    # the x1 estimate of the first cluster is replaced by the x2 point, and its run is in
    # x1 trials, so it is not taken
    clusterer = feed([point(40, (36, 44), S_E), point(21, (20, 23), BESIDE, res=1)])
    assert clusterer.slots[BEAM][0].est.res == 1
    assert ridge(clusterer) == [(20, 23, 21)]


# ============================================================================
# Estimate is a joined cluster's
# ============================================================================
def test_point_beside_the_estimate_widens_the_ridge():
    clusterer = feed([point(40, (38, 42), S_E), point(43, (41, 47), BESIDE, rnd=101)])
    assert clusterer.slots[BEAM][0].est.trial == 40
    assert ridge(clusterer) == [(38, 47, 42)]


@pytest.mark.parametrize("rnd, snr", [(102, BESIDE), (101, BESIDE - 1)])
def test_point_not_beside_leaves_the_ridge(rnd, snr):
    clusterer = feed([point(40, (38, 42), S_E), point(43, (41, 47), snr, rnd=rnd)])
    assert ridge(clusterer) == [(38, 42, 40)]


def test_merge_keeps_only_the_estimate_owner_ridge():
    # clusters at trials 40 and 56 merge through a point at trial 48; the estimate is that
    # of the second cluster, whose ridge alone is kept although the first cluster's
    # estimate lies beside it
    regs = config()
    clusterer = feed([point(40, (38, 42), S_E), point(56, (54, 58), S_E + 26)], regs)
    assert len(clusterer.slots[BEAM]) == 2
    clusterer.point(point(48, (47, 49), 9 * 256, rnd=101), regs)
    (cluster,) = clusterer.slots[BEAM]
    assert cluster.est.trial == 56
    assert ridge(clusterer) == [(54, 58, 56)]


def test_merge_into_the_point_takes_every_ridge_beside_it():
    regs = config()
    clusterer = feed([point(40, (38, 42), S_E), point(56, (54, 58), S_E + 26)], regs)
    clusterer.point(point(48, (46, 50), S_E + 52, rnd=101), regs)
    (cluster,) = clusterer.slots[BEAM]
    assert cluster.est.trial == 48
    assert ridge(clusterer) == [(38, 58, 48)]


# ============================================================================
# Reported trial
# ============================================================================
def test_ridge_to_trial_zero_keeps_the_estimate_trial():
    clusterer = feed([point(3, (0, 6), S_E), point(5, (2, 10), BESIDE, rnd=101)])
    assert ridge(clusterer) == [(0, 10, 3)]


def test_ridge_to_the_last_trial_keeps_the_estimate_trial():
    clusterer = feed([point(N_DM - 6, (N_DM - 9, N_DM - 3), S_E),
                      point(N_DM - 3, (N_DM - 5, N_DM - 1), BESIDE, rnd=101)])
    assert ridge(clusterer) == [(N_DM - 9, N_DM - 1, N_DM - 6)]


def test_ridge_short_of_the_range_takes_its_middle():
    # the middle, not the estimate's own trial, once the ridge ends inside the range
    clusterer = feed([point(3, (1, 6), S_E), point(5, (2, 10), BESIDE, rnd=101)])
    assert ridge(clusterer) == [(1, 10, 5)]


def test_trigger_and_record_take_the_ridge_when_sent():
    # the trigger reports the ridge at its end marker and the record the ridge at closing
    regs = config(hold=0)
    clusterer = feed([point(40, (38, 42), S_E)], regs)
    clusterer.end_of_job(100, regs)
    clusterer.point(point(44, (42, 48), BESIDE, rnd=101), regs)
    clusterer.end_of_job(200, regs)
    (trigger,) = clusterer.triggers
    (record,) = clusterer.records
    assert (trigger.trial, record.trial) == (40, 43)
    assert (trigger.snr, record.snr) == (S_E, S_E)


# ============================================================================
# Ridge ends are not handed on
# ============================================================================
def rising_ridge():
    """A bright wide pulse whose peak climbs from side lobes at low trials.

    Each round from 390 holds a new peak within a thirty-second of the one
    before, along a ridge that climbs from trial 80 (run 73 to 85) to trial 116
    at round 420 (run 114 to 120). Returns the points in round order.
    """
    points = []
    for step in range(31):
        rnd = 390 + step
        trial = 80 + (36 * step) // 30
        snr = int(40 * 256 * (55.02 / 40) ** (step / 30))
        run = (73, 85) if step == 0 else (trial - 2, trial + 4)
        points.append(point(trial, run, snr, rnd=rnd))
    return points


def test_rising_peak_keeps_its_own_ridge():
    regs = config(hold=16)
    clusterer = Clusterer(TEST_SIZE)
    for item in rising_ridge():
        clusterer.point(item, regs)
        clusterer.end_of_job(item.rnd, regs)
    for rnd in range(421, 480):
        clusterer.end_of_job(rnd, regs)
    (trigger,) = clusterer.triggers
    (record,) = clusterer.records
    assert abs(trigger.trial - 116) <= 1 and abs(trigger.rnd - 420) <= 1
    assert abs(record.trial - 116) <= 1 and abs(record.time - 420) <= 1


def test_new_estimate_takes_the_own_run_of_the_estimate_beside_it():
    # the estimate at round 100 has widened its ridge to 30..44 by a point beside it,
    # and the new estimate at round 101 takes that estimate's own run 38..42 alone
    clusterer = feed([point(40, (38, 42), S_E), point(35, (30, 44), BESIDE, rnd=101),
                      point(43, (42, 46), S_E + 26, rnd=101)])
    (cluster,) = clusterer.slots[BEAM]
    assert cluster.est.trial == 43
    assert ridge(clusterer) == [(38, 46, 42)]


def test_bright_wide_pulse_through_the_model():
    # A 32-sample pulse of 2.15 sigma per sample along trial 114's path delays ends at
    # round 420 in beam 1, on noise of mean 100 and sigma 10 (S/N 65 at the block). Its
    # estimate is the point at trial 114, round 420, whose ridge would reach trial 107
    # through the estimates before it.
    plan = compile_plan()
    noise = np.random.default_rng(6).normal(0.0, 1.0, size=(680, 4, plan.freqs.size))[:, 1, :]
    for channel in range(plan.freqs.size):
        last = 420 - int(plan.delays[114][channel])
        noise[last - 31:last + 1, channel] += 2.154740913802025
    raw = np.clip(np.floor(100 + 10 * noise + 0.5), 0, 255).astype(np.int64)
    regs = {"NORM_CTRL": 0x608, "MF_CTRL": 0x100408,
            "THRESH": ((10 * 256) << R["THR_TRIG_LSB"]) | (6 * 256)}
    model = TopModel(TEST_SIZE, Config(), 6)
    model.commit(make_config(plan, beams=0x2, resolutions=0x1, **regs))
    for rnd, spectrum in enumerate(raw):
        model.packet(1, rnd, spectrum)
    (trigger,) = model.triggers
    (record,) = model.records
    assert abs(trigger.trial - 114) <= 1 and abs(trigger.time - 420) <= 1
    assert abs(record.trial - 114) <= 1 and abs(record.time - 420) <= 1
