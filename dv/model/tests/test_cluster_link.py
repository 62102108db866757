# ----------------------------------------------------------------------------
# test_cluster_link.py: clusterer links after a trigger
# ----------------------------------------------------------------------------
import pytest

from ovfmodel.consts import BOX_WIDTHS, R, TEST_SIZE
from ovfmodel.detect import Clusterer, Point
from ovfmodel.frontend import Config

TRIG = 10 * 256
HOLD = 16
LINK_T = 32
BEAM = 2


def config(link_delay=8):
    regs = Config()
    regs.regs["THRESH"] = (TRIG << R["THR_TRIG_LSB"]) | (7 * 256)
    regs.regs["CLUSTER_CTRL"] = ((HOLD << R["CLU_HOLD_LSB"]) | (link_delay << R["CLU_LINK_DM_LSB"])
                                 | (LINK_T << R["CLU_LINK_T_LSB"]))
    return regs


def point(trial, rnd, snr, width=1, res=0):
    return Point(beam=BEAM, res=res, trial=trial, box=BOX_WIDTHS.index(width), snr=snr,
                 gap=False, rnd=rnd, epoch=0, time=rnd)


def triggered(peaks, regs):
    """A clusterer whose clusters, one per (trial, round) of peaks, have triggered."""
    clusterer = Clusterer(TEST_SIZE)
    for trial, rnd in peaks:
        clusterer.point(point(trial, rnd, 12 * 256), regs)
    clusterer.end_of_job(max(rnd for _, rnd in peaks) + HOLD, regs)
    assert len(clusterer.triggers) == len(peaks)
    assert all(cluster.triggered for cluster in clusterer.slots[BEAM])
    return clusterer


def members(clusterer):
    return [(c.peak.trial, c.members, c.follower) for c in clusterer.slots[BEAM]]


# ============================================================================
# Test against the triggered peak
# ============================================================================
# The peak is at round 100, trial 50 of x1. A box of 24 samples ending at round R
# starts at R - 23, and links while the start is at most 100 + max(0, D - 50).
@pytest.mark.parametrize("trial, rnd, links", [
    (50, 123, True), (50, 124, False),
    (54, 127, True), (54, 128, False),
    (46, 123, True), (46, 124, False),
])
def test_box_start_against_the_peak(trial, rnd, links):
    regs = config()
    clusterer = triggered([(50, 100)], regs)
    clusterer.point(point(trial, rnd, 8 * 256, width=24), regs)
    if links:
        assert members(clusterer) == [(50, 2, False)]
    else:
        assert members(clusterer) == [(50, 1, False), (trial, 1, True)]


def test_box_start_in_base_rounds():
    # an x4 box of 6 samples ending at round 125 starts at round 102, which trial 13
    # (delay 52) reaches from the peak at delay 50, and one round later it does not
    regs = config()
    for rnd, links in ((125, True), (126, False)):
        clusterer = triggered([(50, 100)], regs)
        clusterer.point(point(13, rnd, 8 * 256, width=6, res=2), regs)
        assert len(clusterer.slots[BEAM]) == (1 if links else 2)


def test_untriggered_cluster_links_without_the_test():
    regs = config()
    clusterer = Clusterer(TEST_SIZE)
    clusterer.point(point(50, 100, 8 * 256), regs)
    clusterer.end_of_job(100 + HOLD, regs)
    assert not clusterer.triggers
    clusterer.point(point(50, 125, 9 * 256), regs)
    assert members(clusterer) == [(50, 2, False)]


def test_second_burst_triggers_again():
    regs = config()
    clusterer = triggered([(50, 100)], regs)
    clusterer.point(point(50, 125, 11 * 256), regs)
    clusterer.end_of_job(125 + HOLD, regs)
    assert [(t.rnd, t.snr) for t in clusterer.triggers] == [(100, 12 * 256), (125, 11 * 256)]


# ============================================================================
# Followers
# ============================================================================
def test_follower_keeps_apart_from_the_triggered_cluster():
    # the late point at round 125 opens a follower; a wide box at round 126 links both
    # the triggered cluster (start 95) and the follower, and joins the follower only
    regs = config()
    clusterer = triggered([(50, 100)], regs)
    clusterer.point(point(50, 125, 9 * 256), regs)
    clusterer.point(point(51, 126, 9 * 256, width=32), regs)
    assert members(clusterer) == [(50, 1, False), (50, 2, True)]


def test_late_point_makes_the_cluster_it_joins_a_follower():
    # an untriggered cluster at trial 40, below the triggered one's reach, is joined by a
    # point that is late for the triggered one at trial 50
    regs = config(link_delay=6)
    clusterer = triggered([(50, 100)], regs)
    clusterer.point(point(40, 120, 8 * 256), regs)
    assert members(clusterer) == [(50, 1, False), (40, 1, False)]
    clusterer.point(point(45, 121, 9 * 256), regs)
    assert members(clusterer) == [(50, 1, False), (45, 2, True)]


def test_follower_survives_a_merge():
    # a cluster at trial 42 and a follower at trial 56 merge through a point at trial 49,
    # and the merged cluster keeps away from the triggered one although that point
    # itself was not late
    regs = config(link_delay=6)
    clusterer = triggered([(50, 100)], regs)
    clusterer.point(point(42, 129, 8 * 256), regs)
    clusterer.point(point(56, 130, 8 * 256), regs)
    assert members(clusterer) == [(50, 1, False), (42, 1, False), (56, 1, True)]
    clusterer.point(point(49, 131, 9 * 256, width=32), regs)
    assert members(clusterer) == [(50, 1, False), (49, 3, True)]
    clusterer.point(point(51, 132, 9 * 256, width=32), regs)
    assert members(clusterer) == [(50, 1, False), (49, 4, True)]


# ============================================================================
# Triggered clusters
# ============================================================================
def test_only_the_earliest_triggered_cluster_is_joined():
    # the cluster at trial 64 opens first, and a wide box at trial 50 links both
    regs = config(link_delay=14)
    clusterer = triggered([(64, 100), (36, 100)], regs)
    clusterer.point(point(50, 120, 8 * 256, width=24), regs)
    assert members(clusterer) == [(64, 2, False), (36, 1, False)]


def test_untriggered_cluster_merges_into_the_triggered_one():
    # a point that links the triggered cluster and a cluster below TRIG joins both, and
    # the merged cluster does not trigger again
    regs = config(link_delay=6)
    clusterer = triggered([(50, 100)], regs)
    clusterer.point(point(42, 117, 8 * 256), regs)
    clusterer.point(point(46, 118, 9 * 256, width=24), regs)
    assert members(clusterer) == [(50, 3, False)]
    clusterer.end_of_job(140, regs)
    assert len(clusterer.triggers) == 1


# ============================================================================
# Delay reach over time
# ============================================================================
def one_pulse(later):
    """Points of one x1 pulse at trial 59 ending at round 200, then those of later.

    The wider boxes of the pulse at larger trials end a few rounds after its peak, more
    than LINK_DELAY above the delays of the members before them. An end marker follows
    every round, and the triggers and records are returned.
    """
    regs = config()
    clusterer = Clusterer(TEST_SIZE)
    steps = {
        190: [point(37, 190, 7 * 256, width=24)],
        194: [point(45, 194, 9 * 256, width=16)],
        197: [point(52, 197, 12 * 256, width=12)],
        200: [point(59, 200, 19 * 256 + 100, width=6), point(60, 200, 15 * 256, width=8)],
    }
    for item in later:
        steps.setdefault(item.rnd, []).append(item)
    for rnd in range(190, 300):
        for item in sorted(steps.get(rnd, []), key=lambda p: p.trial):
            clusterer.point(item, regs)
        clusterer.end_of_job(rnd, regs)
    return clusterer.triggers, clusterer.records


def test_wider_boxes_of_one_pulse_join_it():
    # boxes at trials 69 to 85, five to twelve rounds after the peak, reach the cluster
    # only through the rounds since its last member
    tail = [point(69, 205, 11 * 256 + 51, width=8), point(74, 207, 10 * 256, width=12),
            point(79, 209, 9 * 256, width=12), point(85, 212, 8 * 256, width=16)]
    triggers, records = one_pulse(tail)
    assert [(t.trial, t.snr) for t in triggers] == [(59, 19 * 256 + 100)]
    (record,) = records
    assert (record.delay_min, record.delay_max, record.members) == (37, 85, 9)


@pytest.mark.parametrize("trial, rnd, joins", [
    (81, 205, True), (82, 205, False), (91, 215, True), (92, 215, False),
])
def test_reach_grows_one_delay_per_round(trial, rnd, joins):
    # the cluster's last member is at round 200, its largest delay 60 and its widest
    # box 24, so a box of 8 reaches 60 + 8 + 8 plus the rounds since round 200
    triggers, records = one_pulse([point(trial, rnd, 11 * 256, width=8)])
    assert len(records) == (1 if joins else 2)
    assert len(triggers) == (1 if joins else 2)


def test_later_event_beyond_the_reach_keeps_its_own_trigger():
    # a second pulse at trial 100 five rounds after the first opens its own cluster
    triggers, records = one_pulse([point(100, 205, 12 * 256, width=4)])
    assert sorted(t.trial for t in triggers) == [59, 100]
    assert len(records) == 2


# ============================================================================
# Delay reach of wide boxes
# ============================================================================
def run_rounds(steps, first, last, regs):
    """Points of steps (round to points) in trial order, an end marker after each round."""
    clusterer = Clusterer(TEST_SIZE)
    for rnd in range(first, last):
        for item in sorted(steps.get(rnd, []), key=lambda p: p.trial):
            clusterer.point(item, regs)
        clusterer.end_of_job(rnd, regs)
    return clusterer


def test_wide_x4_pulse_in_one_round_gives_one_event():
    # local maxima of one wide x4 pulse at trials 50, 59 and 66 (delays 200, 236 and
    # 264) with boxes of 96, 48 and 24 base rounds, all in round 707. Delay 236 links
    # with K = 48 (reach 256) and delay 264 with K = 24 (reach 268).
    regs = config()
    steps = {707: [point(50, 707, 13 * 256, width=24, res=2),
                   point(59, 707, 12 * 256, width=12, res=2),
                   point(66, 707, 11 * 256, width=6, res=2)]}
    clusterer = Clusterer(TEST_SIZE)
    for item in steps[707]:
        clusterer.point(item, regs)
    (cluster,) = clusterer.slots[BEAM]
    assert (cluster.delay_min, cluster.delay_max, cluster.widest) == (200, 264, 96)
    clusterer = run_rounds(steps, 700, 800, regs)
    assert [(t.trial, t.res, t.snr) for t in clusterer.triggers] == [(50, 2, 13 * 256)]
    (record,) = clusterer.records
    assert (record.delay_min, record.delay_max, record.members) == (200, 264, 3)


@pytest.mark.parametrize("width, apart, joins", [
    (1, 16, False), (2, 16, False), (1, 9, True), (1, 10, False), (2, 10, True),
    (2, 11, False),
])
def test_narrow_x1_pulses_keep_apart(width, apart, joins):
    # two x1 points of one round, with a reach of LINK_DELAY + min(b, W_C) = 8 + width
    regs = config()
    steps = {300: [point(40, 300, 12 * 256, width=width),
                   point(40 + apart, 300, 12 * 256, width=width)]}
    clusterer = run_rounds(steps, 290, 400, regs)
    assert len(clusterer.records) == (1 if joins else 2)
    assert len(clusterer.triggers) == (1 if joins else 2)


@pytest.mark.parametrize("lower, upper, apart, joins", [
    (24, 1, 9, True), (24, 1, 10, False), (24, 1, 32, False),
    (1, 24, 9, True), (1, 24, 10, False), (1, 24, 32, False),
    (32, 1, 10, False), (32, 1, 40, False),
])
def test_narrow_event_beside_a_wide_cluster_keeps_apart(lower, upper, apart, joins):
    # an x1 point of box lower at trial 40 and one of box upper at 40 + apart in one
    # round, so the narrow one reaches LINK_DELAY + 1 whichever side is wide
    regs = config()
    steps = {300: [point(40, 300, 12 * 256, width=lower),
                   point(40 + apart, 300, 12 * 256, width=upper)]}
    clusterer = run_rounds(steps, 290, 400, regs)
    assert len(clusterer.records) == (1 if joins else 2)
    assert len(clusterer.triggers) == (1 if joins else 2)
    if not joins:
        assert sorted(r.members for r in clusterer.records) == [1, 1]


def test_reach_below_takes_the_narrower_box():
    # a cluster at trial 80 and a point of one round below it, reaching 8 + min(b, W_C)
    regs = config()
    cases = ((1, 24, 71, True), (1, 24, 70, False), (24, 1, 71, True), (24, 1, 70, False),
             (24, 16, 56, True), (24, 16, 55, False), (16, 24, 56, True),
             (16, 24, 55, False))
    for cluster_width, width, trial, joins in cases:
        clusterer = Clusterer(TEST_SIZE)
        clusterer.point(point(80, 100, 9 * 256, width=cluster_width), regs)
        clusterer.point(point(trial, 100, 8 * 256, width=width), regs)
        assert len(clusterer.slots[BEAM]) == (1 if joins else 2), (cluster_width, width, trial)


def test_joining_point_raises_the_widest_box():
    # a box of 16 samples joins at trial 45, which raises W_C to 16. At the next round a
    # box of one sample still reaches only 45 + 8 + 1 + 1, and a box of 16 reaches
    # 45 + 8 + 16 + 1, which it does not when the member at 45 has a box of one sample.
    regs = config()
    cases = ((16, 1, 55, True), (16, 1, 56, False), (16, 16, 70, True), (16, 16, 71, False),
             (1, 16, 55, True), (1, 16, 56, False))
    for second_width, width, trial, joins in cases:
        clusterer = Clusterer(TEST_SIZE)
        clusterer.point(point(40, 100, 9 * 256), regs)
        clusterer.point(point(45, 101, 9 * 256, width=second_width), regs)
        assert len(clusterer.slots[BEAM]) == 1
        assert clusterer.slots[BEAM][0].widest == second_width
        clusterer.point(point(trial, 102, 8 * 256, width=width), regs)
        assert len(clusterer.slots[BEAM]) == (1 if joins else 2), (second_width, width, trial)


def test_merge_keeps_the_widest_box():
    # clusters at trial 60 (box 4, opened first) and trial 20 (box 32) merge through a
    # box of 24 at trial 50 at round 101. At round 102 a box of 32 reaches
    # 60 + 8 + 32 + 1, and a box of one sample 60 + 8 + 1 + 1.
    regs = config()
    for width, trial, joins in ((32, 101, True), (32, 102, False), (1, 70, True),
                                (1, 71, False)):
        clusterer = Clusterer(TEST_SIZE)
        clusterer.point(point(60, 99, 9 * 256, width=4), regs)
        clusterer.point(point(20, 100, 9 * 256, width=32), regs)
        assert len(clusterer.slots[BEAM]) == 2
        clusterer.point(point(50, 101, 8 * 256, width=24), regs)
        (cluster,) = clusterer.slots[BEAM]
        assert (cluster.delay_min, cluster.delay_max, cluster.widest) == (20, 60, 32)
        clusterer.point(point(trial, 102, 8 * 256, width=width), regs)
        assert len(clusterer.slots[BEAM]) == (1 if joins else 2), (width, trial)
