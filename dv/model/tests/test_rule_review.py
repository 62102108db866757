# ----------------------------------------------------------------------------
# test_rule_review.py: review cases of the run, ridge and linking rules
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from ovfmodel.consts import BOX_WIDTHS, TEST_SIZE
from ovfmodel.detect import Clusterer, Point
from ovfmodel.frontend import Config

from test_estimate_review import only_record, q88, search, snr_row

N_DM = TEST_SIZE.n_dm
TRIGGER_BOUND = 64


def bursts(points, last):
    """Drive Points through the clusterer with an end marker after every round.

    Returns each trigger with the round of the marker that raised it, and the records.
    """
    regs = Config()
    clusterer = Clusterer(TEST_SIZE)
    by_round = {}
    for point in points:
        by_round.setdefault(point.rnd, []).append(point)
    raised = []
    for rnd in range(min(by_round), last + 1):
        for point in by_round.get(rnd, []):
            clusterer.point(point, regs)
        before = len(clusterer.triggers)
        clusterer.end_of_job(rnd, regs)
        raised += [(trigger, rnd) for trigger in clusterer.triggers[before:]]
    return raised, clusterer.records


def x1_point(rnd, snr, width=1, trial=40):
    return Point(beam=0, res=0, trial=trial, box=BOX_WIDTHS.index(width), snr=q88(snr),
                 gap=False, rnd=rnd, epoch=0, time=rnd)


# ============================================================================
# ridge ends of separate maxima
# ============================================================================
def test_zero_dm_burst_beside_a_pulse():
    # the DM-0 burst's run reaches trial 0, so the pulse's own trial 5 is reported
    snr = np.zeros(N_DM, dtype=np.int64)
    snr[:8] = [4992, 4950, 4900, 4000, 4900, 5120, 4900, 4000]
    raised, records = search({100: [(0, snr)]})
    (trigger, _), = raised
    assert trigger.trial == 5
    assert only_record(records).trial == 5


@pytest.mark.xfail(strict=True, reason="R-2: reports trial 44 for maxima at trials 40 (S/N "
                   "20.0) and 48 (19.8) of one step, whose runs 39..41 and 47..49 are joined "
                   "into the ridge 39..49")
def test_two_maxima_in_one_step():
    values = {38: 4000, 39: 4900, 40: 5120, 41: 4900, 47: 4900, 48: 5069, 49: 4900, 50: 4000}
    values.update({trial: 4000 for trial in range(42, 47)})
    snr = np.zeros(N_DM, dtype=np.int64)
    for trial, value in values.items():
        snr[trial] = value
    raised, records = search({100: [(0, snr)]})
    (trigger, _), = raised
    assert abs(trigger.trial - 40) <= 1
    assert abs(only_record(records).trial - 40) <= 1


# ============================================================================
# weak second burst after a bright one
# ============================================================================
@pytest.mark.xfail(strict=True, reason="R-3: the second burst (own S/N 9 at round 1020) is "
                   "forwarded as the width-24 box 997..1020 that also holds the first burst "
                   "(S/N 22.2), which links the triggered cluster and raises no trigger")
def test_weak_burst_after_a_bright_one():
    points = [x1_point(1000, 100.0), x1_point(1020, 22.2, width=24)]
    raised, _ = bursts(points, 1200)
    assert len(raised) == 2
    trigger, marker = raised[1]
    assert marker <= 1020 + TRIGGER_BOUND


# ============================================================================
# rising bursts within the trigger hold
# ============================================================================
@pytest.mark.xfail(strict=True, reason="R-5: bursts of S/N 20 to 60 every 15 rounds each "
                   "become the peak within TRIG_HOLD, so the only trigger comes at round 1076, "
                   "76 rounds after the first crossing")
def test_rising_bursts_within_the_hold():
    steps = {1000 + 15 * index: [(0, snr_row({39: value / 2, 40: value, 41: value / 2}))]
             for index, value in enumerate((20.0, 30.0, 40.0, 50.0, 60.0))}
    raised, _ = search(steps, last=1200)
    assert raised
    _, first_marker = raised[0]
    assert first_marker <= 1000 + TRIGGER_BOUND


# ============================================================================
# saturated plateau
# ============================================================================
@pytest.mark.xfail(strict=True, reason="R-6: S/N saturated at 65535 on trials 30..60 makes "
                   "trial 30 the only point, whose run 29..42 reports trial 35 for a plateau "
                   "centred on 45")
def test_saturated_plateau():
    snr = np.zeros(N_DM, dtype=np.int64)
    snr[28:63] = [60000, 62000] + [65535] * 31 + [62000, 60000]
    raised, records = search({100: [(0, snr)]})
    (trigger, _), = raised
    assert abs(trigger.trial - 45) <= 1
    assert abs(only_record(records).trial - 45) <= 1
