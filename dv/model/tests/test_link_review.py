# ----------------------------------------------------------------------------
# test_link_review.py: review cases of the wide-box link rule
# ----------------------------------------------------------------------------
import pytest

from ovfmodel.consts import BOX_WIDTHS, CHIP_SIZE, R, TEST_SIZE
from ovfmodel.detect import FLAG_TRIGGERED, Clusterer, Point
from ovfmodel.frontend import Config


def q88(value):
    return int(round(value * 256))


def pt(res, trial, rnd, snr, width=1, beam=0):
    return Point(beam=beam, res=res, trial=trial, box=BOX_WIDTHS.index(width), snr=q88(snr),
                 gap=False, rnd=rnd, epoch=0, time=rnd, run_lo=trial, run_hi=trial)


def drive(points, last, sizes=TEST_SIZE, regs=None):
    """Points through the clusterer at the reset CLUSTER_CTRL (LINK_T 32, LINK_DELAY 8,
    TRIG_HOLD 16), THRESH CAND 6.0 and TRIG 8.0, with an end marker after every round."""
    regs = regs or Config()
    regs.regs["THRESH"] = (q88(8.0) << R["THR_TRIG_LSB"]) | q88(6.0)
    clusterer = Clusterer(sizes)
    by_round = {}
    for point in points:
        by_round.setdefault(point.rnd, []).append(point)
    raised = []
    for rnd in range(min(by_round), last + 1):
        for point in sorted(by_round.get(rnd, []), key=lambda p: (p.res, p.trial)):
            clusterer.point(point, regs)
        before = len(clusterer.triggers)
        clusterer.end_of_job(rnd, regs)
        raised += [(t.res, t.trial, t.rnd, t.snr / 256, rnd) for t in clusterer.triggers[before:]]
    records = [(r.res, r.trial, r.time, r.snr / 256, r.delay_min, r.delay_max, r.members,
                r.flags) for r in clusterer.records]
    return raised, records


def report(raised, records):
    print("triggers", raised)
    print("records", records)


# LR-1: a narrow pulse beside a wide one at x4, before the wide one triggers
def test_narrow_pulse_beside_a_wide_one_keeps_its_trigger():
    points = [pt(2, 75, 800, 15.0, width=24),      # wide pulse, D 300, b 96
              pt(2, 100, 804, 12.0, width=1)]      # narrow pulse, D 400, b 4
    raised, records = drive(points, 900)
    report(raised, records)
    assert sorted(t[1] for t in raised) == [75, 100]
    assert len(records) == 2


# LR-1: the same after the wide one has triggered; the narrow pulse is brighter
def test_narrow_pulse_after_a_triggered_wide_one_keeps_its_trigger():
    points = [pt(2, 75, 800, 15.0, width=24),      # triggers at the marker of round 816
              pt(2, 100, 830, 20.0, width=1)]      # B 827 <= 800 + (400 - 300): not late
    raised, records = drive(points, 950)
    report(raised, records)
    assert sorted(t[1] for t in raised) == [75, 100]
    assert len(records) == 2


# LR-2: a DM-0 burst found at x16 on top of a narrow x1 pulse
def test_dm0_burst_at_x16_on_a_pulse_keeps_the_pulse_apart():
    points = [pt(4, 0, 1008, 16.0, width=2),       # burst, D 0, b 32
              pt(0, 30, 1014, 20.0, width=2)]      # pulse, D 30, b 2
    raised, records = drive(points, 1100)
    report(raised, records)
    assert (0, 30) in [(t[0], t[1]) for t in raised]
    assert (0, 30) in [(r[0], r[1]) for r in records]


# LR-3: one x16 box of 32 samples (b 512) reaches every x1 to x4 trial of the test size
def test_x16_widest_box_does_not_swallow_the_beam():
    points = [pt(4, 20, 2000, 9.0, width=32),      # D 320, b 512
              pt(0, 5, 2010, 12.0, width=1),       # narrow x1 pulse, D 5
              pt(0, 120, 2020, 14.0, width=1)]     # narrow x1 pulse, D 120
    raised, records = drive(points, 2100)
    report(raised, records)
    assert sorted(t[1] for t in raised if t[0] == 0) == [5, 120]


def test_x16_widest_box_at_the_chip_size():
    points = [pt(4, 48, 2000, 9.0, width=32),      # D 768, b 512
              pt(0, 300, 2010, 12.0, width=1),     # D 300
              pt(0, 1000, 2020, 14.0, width=1)]    # D 1000
    raised, records = drive(points, 2100, sizes=CHIP_SIZE)
    report(raised, records)
    assert sorted(t[1] for t in raised if t[0] == 0) == [300, 1000]


# LR-4: beam 2 of the shuffled sensitivity grid, reduced to 33 of its points (resolution,
# trial, box index, S/N in Q8.8, round, run ends). The bright wide pulse (delay 90, width 32)
# triggers with its peak at x2 trial 42, round 1885. The pulse at delay 30, width 8, ending at
# round 1993, must be reported at x4 trial 8 (round 1991), as under the old link rule.
GRID_BEAM2 = [
    (1, 42, 7, 8642, 1885, 42, 42),
    (2, 18, 6, 6170, 1887, 17, 25),
    (3, 11, 3, 8353, 1887, 11, 11),
    (2, 20, 6, 5929, 1895, 19, 29),
    (3, 13, 3, 7476, 1903, 13, 14),
    (0, 116, 9, 6471, 1911, 113, 118),
    (0, 122, 9, 6392, 1911, 120, 123),
    (1, 64, 7, 5724, 1913, 52, 64),
    (1, 69, 7, 5160, 1921, 57, 69),
    (1, 49, 9, 4490, 1923, 45, 61),
    (1, 72, 8, 4840, 1931, 66, 72),
    (1, 75, 9, 4393, 1939, 68, 78),
    (1, 79, 9, 4269, 1945, 71, 81),
    (1, 85, 9, 3642, 1953, 76, 85),
    (3, 8, 7, 2873, 1959, 7, 8),
    (1, 89, 9, 3517, 1963, 85, 90),
    (2, 44, 8, 3356, 1971, 42, 47),
    (1, 96, 9, 3267, 1975, 96, 97),
    (1, 99, 9, 2941, 1975, 88, 99),
    (2, 47, 8, 3279, 1975, 44, 48),
    (2, 26, 9, 2016, 1979, 19, 27),
    (2, 53, 6, 2810, 1987, 47, 53),
    (0, 29, 5, 4808, 1991, 29, 29),
    (2, 7, 1, 3785, 1991, 7, 7),
    (2, 9, 1, 3741, 1995, 8, 9),
    (2, 26, 9, 2560, 1995, 25, 27),
    (2, 56, 8, 2440, 2003, 52, 56),
    (3, 27, 5, 2414, 2007, 26, 27),
    (1, 116, 9, 2281, 2013, 111, 118),
    (1, 123, 9, 2066, 2019, 116, 123),
    (2, 62, 8, 2091, 2027, 58, 63),
    (1, 123, 8, 1881, 2033, 121, 124),
    (3, 10, 8, 3658, 2039, 10, 10),
]


def test_follower_keeps_the_tail_of_the_earlier_event_away():
    regs = Config()
    regs.regs["THRESH"] = (q88(10.0) << R["THR_TRIG_LSB"]) | q88(7.0)
    regs.regs["CLUSTER_CTRL"] = (16 << R["CLU_HOLD_LSB"]) | (8 << R["CLU_LINK_DM_LSB"]) | 8
    clusterer = Clusterer(TEST_SIZE)
    by_round = {}
    for res, trial, box, snr, rnd, low, high in GRID_BEAM2:
        by_round.setdefault(rnd, []).append(Point(beam=2, res=res, trial=trial, box=box, snr=snr,
                                                  gap=False, rnd=rnd, epoch=0, time=rnd,
                                                  run_lo=low, run_hi=high))
    for rnd in range(1880, 2200):
        for point in by_round.get(rnd, []):
            clusterer.point(point, regs)
        clusterer.end_of_job(rnd, regs)
    print([(r.res, r.trial, r.time, r.snr, r.delay_min, r.delay_max) for r in clusterer.records])
    (record,) = [r for r in clusterer.records if r.snr == 4808]
    assert (record.res, record.trial, record.time) == (2, 8, 1991)
