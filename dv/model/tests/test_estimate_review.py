# ----------------------------------------------------------------------------
# test_estimate_review.py: review cases of the DM estimate rule
# ----------------------------------------------------------------------------
from types import SimpleNamespace

import numpy as np
import pytest

from ovfmodel.consts import R, TEST_SIZE
from ovfmodel.detect import FLAG_TRIGGERED, Clusterer, MfOutput, find_peaks
from ovfmodel.frontend import Config

N_DM = TEST_SIZE.n_dm
TRIG_HOLD = 16


def q88(value):
    return int(round(value * 256))


def snr_row(values):
    """Best S/N per trial of one stream step, from {trial: S/N} in float."""
    snr = np.zeros(N_DM, dtype=np.int64)
    for trial, value in values.items():
        snr[trial] = q88(value)
    return snr


def flat(first, last, value):
    return {trial: value for trial in range(first, last + 1)}


def points_of(snr, res, rnd, regs):
    block = SimpleNamespace(beam=0, res=res, rnd=rnd, epoch=0, since_gap=1 << 20)
    out = MfOutput(snr=snr, box=np.zeros(N_DM, dtype=np.int64), live=True, seeded_steps=100)
    return find_peaks(block, out, regs, time=rnd)


def search(steps, regs=None, last=300):
    """Drive stream steps {round: [(res, snr), ...]} through the peak finder and clusterer.

    An end marker follows every round, and each trigger is returned with the
    round of the marker that raised it.
    """
    regs = regs or Config()
    clusterer = Clusterer(TEST_SIZE)
    raised = []
    for rnd in range(min(steps), last + 1):
        for res, snr in steps.get(rnd, []):
            for point in points_of(snr, res, rnd, regs):
                clusterer.point(point, regs)
        before = len(clusterer.triggers)
        clusterer.end_of_job(rnd, regs)
        raised += [(trigger, rnd) for trigger in clusterer.triggers[before:]]
    return raised, clusterer.records


def only_record(records):
    assert len(records) == 1
    return records[0]


# ============================================================================
# Register values assumed by the cases
# ============================================================================
def test_reset_values_of_the_cases():
    regs = Config()
    assert regs.reg_field("THRESH", R["THR_CAND_LSB"], 16) == q88(6.0)
    assert regs.reg_field("THRESH", R["THR_TRIG_LSB"], 16) == q88(8.0)
    assert regs.reg_field("CLUSTER_CTRL", R["CLU_LINK_T_LSB"], 8) == 32
    assert regs.reg_field("CLUSTER_CTRL", R["CLU_LINK_DM_LSB"], 8) == 8
    assert regs.reg_field("CLUSTER_CTRL", R["CLU_HOLD_LSB"], 8) == TRIG_HOLD


# ============================================================================
# Reported trial on a ridge
# ============================================================================
def test_noisy_flat_ridge():
    noise = [10.4, 10.0, 9.9, 10.0, 9.9, 10.0, 10.2, 9.9, 10.0]
    values = {39: 7.0, 49: 7.0}
    values.update({40 + index: value for index, value in enumerate(noise)})
    raised, records = search({100: [(0, snr_row(values))]})
    record = only_record(records)
    (trigger, _), = raised
    assert abs(trigger.trial - 44) <= 1
    assert abs(record.trial - 44) <= 1


DIAGONAL_CASES = [
    pytest.param(step, marks=pytest.mark.xfail(strict=True, reason=reason)) if reason else step
    for step, reason in [
        (0, "ER-2: reports trial 42 for a diagonal ridge centred on 44 when step 0 holds the peak"),
        (1, None),
        (2, None),
        (3, None),
        (4, "ER-2: reports trial 46 for a diagonal ridge centred on 44 when step 4 holds the peak"),
    ]
]


@pytest.mark.parametrize("peak_step", DIAGONAL_CASES)
def test_diagonal_ridge(peak_step):
    # a 20-sample pulse in a 24-sample box at trial 44 is flat on trials 40 + k to 44 + k of
    # round 100 + k, and noise decides which round holds the peak
    steps = {}
    for step in range(5):
        value = 10.2 if step == peak_step else 10.0
        values = flat(40 + step, 44 + step, value)
        values.update({39 + step: 7.0, 45 + step: 7.0})
        steps[100 + step] = [(0, snr_row(values))]
    raised, records = search(steps)
    record = only_record(records)
    (trigger, _), = raised
    assert abs(trigger.trial - 44) <= 1
    assert abs(record.trial - 44) <= 1


# ============================================================================
# Edges and ties
# ============================================================================
def test_pulse_at_top_of_dm_range():
    values = flat(N_DM - 5, N_DM - 2, 10.0)
    values[N_DM - 1] = 10.1
    values[N_DM - 6] = 7.0
    raised, records = search({100: [(0, snr_row(values))]})
    record = only_record(records)
    assert abs(record.trial - (N_DM - 1)) <= 1


def test_zero_dm_burst_at_x16():
    values = flat(0, 8, 30.0)
    values[9] = 20.0
    raised, records = search({112: [(4, snr_row(values))]})
    record = only_record(records)
    (trigger, _), = raised
    assert (record.res, trigger.res) == (4, 4)
    assert trigger.trial <= 1
    assert record.trial <= 1


def test_equal_plateau():
    values = flat(94, 106, 12.0)
    values.update({93: 6.5, 107: 6.5})
    raised, records = search({100: [(0, snr_row(values))]})
    record = only_record(records)
    assert abs(record.trial - 100) <= 1


# ============================================================================
# Triggers and record contents
# ============================================================================
def test_second_burst_at_one_dm():
    steps = {
        100: [(0, snr_row({49: 4.0, 50: 9.0, 51: 4.0}))],
        125: [(0, snr_row({49: 8.0, 50: 20.0, 51: 8.0}))],
    }
    raised, records = search(steps)

    # one trigger per crossing, each within the hold of its own peak
    crossings = [(100, q88(9.0)), (125, q88(20.0))]
    assert len(raised) == len(crossings)
    for (trigger, marker), (rnd, snr) in zip(raised, crossings):
        assert (trigger.snr, trigger.rnd, trigger.trial) == (snr, rnd, 50)
        assert marker <= rnd + TRIG_HOLD

    # a record flagged TRIGGERED describes a burst that triggered
    reported = {(trigger.snr, trigger.time) for trigger, _ in raised}
    for record in records:
        if record.flags & FLAG_TRIGGERED:
            assert (record.snr, record.time) in reported


@pytest.mark.xfail(strict=True, reason="ER-6: reports S/N 11.0 of the x1 pulse at trial 123 "
                   "with the position of the x8 pulse (RES 3, TRIAL 15, round 100) in trigger "
                   "and record")
def test_two_events_in_one_cluster():
    # event A at x8, delay 120, and event B at x1, delay 123, within LINK_T and LINK_DELAY
    events = {
        "A": dict(res=3, trial=15, rnd=100, snr=9.0),
        "B": dict(res=0, trial=123, rnd=110, snr=11.0),
    }
    steps = {}
    for event in events.values():
        trial = event["trial"]
        values = {trial - 1: 5.0, trial: event["snr"], trial + 1: 5.0}
        steps[event["rnd"]] = [(event["res"], snr_row(values))]
    raised, records = search(steps)

    def describes_one_event(snr, res, trial, rnd):
        return any(snr == q88(event["snr"]) and res == event["res"]
                   and abs(trial - event["trial"]) <= 1 and rnd == event["rnd"]
                   for event in events.values())

    assert raised and records
    for trigger, _ in raised:
        assert describes_one_event(trigger.snr, trigger.res, trigger.trial, trigger.rnd)
    for record in records:
        assert describes_one_event(record.snr, record.res, record.trial, record.time)


@pytest.mark.xfail(strict=True, reason="ER-7: an x1 peak at 10.4 drops the x16 estimate at 7.6 "
                   "and forgets the x8 member at 8.0, so the record gives x1 trial 76 for a "
                   "pulse at delay 80")
def test_passed_over_coarse_member():
    # one pulse at delay 80, where the last x1 point has its own peak at one end of a ridge
    ridge = {75: 6.5, 76: 10.4}
    ridge.update(flat(77, 84, 10.0))
    ridge[85] = 6.5
    steps = {
        100: [(0, snr_row({79: 6.5, 80: 10.0, 81: 6.5}))],
        104: [(3, snr_row({9: 6.5, 10: 8.0, 11: 6.5}))],
        112: [(4, snr_row({4: 6.5, 5: 7.6, 6: 6.5}))],
        114: [(0, snr_row(ridge))],
    }
    raised, records = search(steps)
    record = only_record(records)

    # the x8 member stays at or above the final estimate floor of 7.80
    assert record.res == 3
    assert abs((record.trial << record.res) - 80) <= 1 << record.res
