# ----------------------------------------------------------------------------
# test_amplitude_review.py: review cases of placement by amplitude
# ----------------------------------------------------------------------------
from dataclasses import replace
from itertools import permutations

import numpy as np
import pytest

from ovfmodel.consts import BOX_WIDTHS, P, R, TEST_SIZE
from ovfmodel.detect import Point, _estimate
from ovfmodel.frontend import Config
from ovfmodel.plan import compile_plan
from ovfmodel.top import TopModel, make_config

from test_estimate_review import q88
from test_rule_review import bursts

AMP_GATE = P["AMP_GATE"]
WIDE_ROUNDS = 660
WIDE_WIDTH = 32


def wide_pulse_record(seed, beam, trial, end, sigma):
    """One 32-sample pulse along a trial's path delays, through the whole model at x1.

    The noise is that of the bright wide pulses of the top-level rules (mean 100, sigma
    10, NORM_CTRL 0x608, MF_CTRL.SHIFT 8, THRESH.CAND 6 and THRESH.TRIG 10), drawn as
    for four beams with the given seed, of which only the given beam is sent.
    """
    plan = compile_plan()
    noise = np.random.default_rng(seed).normal(0.0, 1.0, size=(WIDE_ROUNDS, 4, plan.freqs.size))
    noise = noise[:, beam, :]
    for channel, delay in enumerate(plan.delays[trial]):
        last = end - int(delay)
        noise[last - WIDE_WIDTH + 1:last + 1, channel] += sigma
    raw = np.clip(np.floor(100 + 10 * noise + 0.5), 0, 255).astype(np.int64)
    regs = {"NORM_CTRL": 0x608, "MF_CTRL": 0x100408,
            "THRESH": ((10 * 256) << R["THR_TRIG_LSB"]) | (6 * 256)}
    model = TopModel(TEST_SIZE, Config(), seed)
    model.commit(make_config(plan, beams=1 << beam, resolutions=0x1, **regs))
    for rnd, spectrum in enumerate(raw):
        model.packet(beam, rnd, spectrum)
    (trigger,) = model.triggers
    (record,) = model.records
    return trigger, record


def placed(point, trial, end):
    return abs(point.trial - trial) <= 1 and abs(point.time - end) <= 1


def x1_point(trial, rnd, snr, amp, run=None, width=8):
    low, high = run or (trial, trial)
    return Point(beam=0, res=0, trial=trial, box=BOX_WIDTHS.index(width), snr=q88(snr),
                 gap=False, rnd=rnd, epoch=0, time=rnd, run_lo=low, run_hi=high, amp=amp)


# ============================================================================
# AR-1: wide pulses below AMP_GATE
# ============================================================================
@pytest.mark.xfail(strict=True, reason="AR-1: a 32-sample pulse at trial 123 ending at round "
                   "500 (peak S/N 28.9) is reported at trial 116 and round 495, where the "
                   "noise estimate of trial 115 is lowest, while its amplitudes peak at trial "
                   "123 and round 500")
def test_wide_pulse_below_the_gate():
    trigger, record = wide_pulse_record(seed=1, beam=3, trial=123, end=500, sigma=0.76)
    assert record.snr < AMP_GATE
    assert placed(trigger, 123, 500)
    assert placed(record, 123, 500)


# ============================================================================
# AR-2: bright cluster whose highest amplitude lies below AMP_GATE
# ============================================================================
@pytest.mark.xfail(strict=True, reason="AR-2: a 32-sample pulse at trial 114 ending at round "
                   "380 peaks at S/N 32.3, and its member of highest amplitude (trial 114, "
                   "round 380, S/N 31.4) ranks behind every member at or above AMP_GATE, so "
                   "trial 117 at round 382 is reported")
def test_bright_cluster_top_below_the_gate():
    trigger, record = wide_pulse_record(seed=15, beam=0, trial=114, end=380, sigma=0.88)
    assert record.snr >= AMP_GATE
    assert placed(trigger, 114, 380)
    assert placed(record, 114, 380)


# ============================================================================
# AR-3: two events of one resolution in one cluster
# ============================================================================
@pytest.mark.xfail(strict=True, reason="AR-3: x1 events at trial 100, round 300 (S/N 35.0) "
                   "and trial 110, round 310 (S/N 34.0, larger amplitude) form one cluster, "
                   "which reports trial 110 and round 310 with S/N 35.0")
def test_two_bright_events_report_the_larger_snr():
    first = x1_point(100, 300, 35.0, 104_800)
    second = x1_point(110, 310, 34.0, 107_000)
    raised, records = bursts([first, second], 400)
    (trigger, _), = raised
    (record,) = records
    assert trigger.snr == record.snr == q88(35.0)
    assert (trigger.trial, trigger.time) == (100, 300)
    assert (record.trial, record.time) == (100, 300)


# ============================================================================
# Properties of the rank
# ============================================================================
def test_rank_does_not_depend_on_candidate_order():
    # Points at or above AMP_GATE rank by amplitude and ahead of every point below it, and
    # points below it rank by S/N, so the rank is an order. With the peak C, the candidates
    # A, B and D give one estimate in every order, although A is ahead of C by amplitude and
    # B and D are behind C by S/N with larger amplitudes.
    a = x1_point(50, 300, 33.0, 100)
    b = x1_point(51, 301, 31.0, 200)
    c = x1_point(52, 302, 34.0, 90)
    d = x1_point(53, 303, 31.9, 210)
    chosen = {id(_estimate(c, list(order))) for order in permutations([a, b, d])}
    assert len(chosen) == 1


def test_amplitudes_change_no_trigger_round_and_no_record_count():
    # the amplitudes place the estimate only, so the hold, the links and the peak are the same
    ridge = [(97, 418, 60.5), (99, 419, 62.0), (100, 420, 61.8), (102, 421, 61.0),
             (104, 422, 59.9), (40, 425, 33.5), (106, 423, 58.0)]
    rising = [x1_point(t, r, s, 10_000 + 100 * index, width=32)
              for index, (t, r, s) in enumerate(ridge)]
    falling = [replace(item, amp=20_000 - 100 * index) for index, item in enumerate(rising)]
    raised_a, records_a = bursts(rising, 600)
    raised_b, records_b = bursts(falling, 600)
    assert [(t.snr, marker) for t, marker in raised_a] == \
        [(t.snr, marker) for t, marker in raised_b]
    assert [(r.snr, r.delay_min, r.delay_max, r.members, r.flags) for r in records_a] == \
        [(r.snr, r.delay_min, r.delay_max, r.members, r.flags) for r in records_b]
    assert [t.trial for t, _ in raised_a] != [t.trial for t, _ in raised_b]
