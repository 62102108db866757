# ----------------------------------------------------------------------------
# test_amplitude.py: bright points placed by their amplitude
# ----------------------------------------------------------------------------
from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from ovfmodel.consts import BOX_WIDTHS, HIST_DEPTH, P, R, TEST_SIZE
from ovfmodel.detect import Clusterer, MatchedFilter, MfOutput, find_peaks
from ovfmodel.fdmt import TrialBlock
from ovfmodel.frontend import Config
from ovfmodel.plan import compile_plan
from ovfmodel.top import TopModel, make_config
from test_cluster_ridge import BEAM, config, point, ridge, rising_ridge
from test_estimate import CAND, RUN_REACH, RUN_SHIFT

N_DM = TEST_SIZE.n_dm
AMP_W = 24
AMP_SHIFT = 12
AMP_MAX = (1 << AMP_W) - 1
AMP_GATE = 32 * 256


def test_constants_as_specified():
    assert (P["AMP_W"], P["AMP_SHIFT"], P["AMP_GATE"]) == (AMP_W, AMP_SHIFT, AMP_GATE)


# ============================================================================
# Matched filter
# ============================================================================
def stream_step(filter_, values, step, regs, seeds, factors, beam=2, res=1):
    block = TrialBlock(beam=beam, res=res, rnd=step, epoch=0, trials=np.arange(N_DM),
                       values=np.asarray(values, dtype=np.int64), warm=True,
                       since_gap=1 << 20, step=step)
    return filter_.process(block, regs, seeds, factors)


def expected_amp(window, mean, factors):
    """A of one trial from its values, newest first, its mean and its FACTOR row."""
    best = 0
    for index, width in enumerate(BOX_WIDTHS):
        numerator = (sum(int(v) for v in window[:width]) << 8) - width * int(mean)
        best = max(best, max(numerator, 0) * int(factors[index]))
    return min(best >> AMP_SHIFT, AMP_MAX)


def mf_regs():
    regs = Config()
    regs.regs["MF_CTRL"] &= ~(0xFFF << R["MF_SETTLE_LSB"])
    return regs


def saturating_history(rng, steps):
    """Values per step and the FACTOR table with three trials at the top of the range.

    Trial 0 sums to 4097 over 32 samples with FACTOR 65520 on the widest box only,
    so that P >> AMP_SHIFT is exactly 2^24 - 1. Trial 1 has FACTOR 65521 and goes
    just over, and trial 2 holds the largest value with the largest factor.
    """
    values = rng.integers(-512, 512, size=(steps, N_DM))
    factors = rng.integers(0, 1 << 16, size=(N_DM, len(BOX_WIDTHS)))
    values[:, :2] = 128
    values[HIST_DEPTH, :2] = 129
    values[:, 2] = 511
    factors[:3] = 0
    factors[:3, -1] = [65520, 65521, 65535]
    return values, factors


def test_amplitude_of_a_seeded_stream():
    # the step after 31 known values, with the mean of the seed still zero
    rng = np.random.default_rng(11)
    regs = mf_regs()
    values, factors = saturating_history(rng, HIST_DEPTH + 1)
    seeds = rng.integers(1 << 8, 1 << 20, size=N_DM)
    filter_ = MatchedFilter(TEST_SIZE)
    for step in range(HIST_DEPTH + 1):
        out = stream_step(filter_, values[step], step, regs, seeds, factors)
    assert out.seeded_steps == HIST_DEPTH
    window = values[::-1]
    assert window[:, 0].sum() == 4097
    expected = [expected_amp(window[:, trial], 0, factors[trial]) for trial in range(N_DM)]
    assert out.amp.tolist() == expected
    assert out.amp[:3].tolist() == [AMP_MAX] * 3
    assert (4097 * 256 * 65520) >> AMP_SHIFT == AMP_MAX
    assert (4097 * 256 * 65521) >> AMP_SHIFT > AMP_MAX
    assert 0 < np.count_nonzero(out.amp == 0) < N_DM - 3


def test_amplitude_takes_the_mean_of_the_trial():
    rng = np.random.default_rng(12)
    regs = mf_regs()
    steps = 90
    values = rng.integers(-40, 60, size=(steps, N_DM))
    factors = rng.integers(0, 1 << 16, size=(N_DM, len(BOX_WIDTHS)))
    seeds = rng.integers(1 << 8, 1 << 16, size=N_DM)
    filter_ = MatchedFilter(TEST_SIZE)
    for step in range(steps):
        mean = filter_.mean[2, 1].copy()
        out = stream_step(filter_, values[step], step, regs, seeds, factors)
        if step < HIST_DEPTH:
            continue
        window = values[step::-1]
        expected = [expected_amp(window[:, trial], mean[trial], factors[trial])
                    for trial in range(N_DM)]
        assert out.amp.tolist() == expected
    assert filter_.mean[2, 1].any()


def test_amplitude_leaves_out_the_measured_noise():
    # two streams that differ only in their seeded variance give one amplitude
    rng = np.random.default_rng(13)
    regs = mf_regs()
    values = rng.integers(-8, 40, size=(HIST_DEPTH + 1, N_DM))
    factors = rng.integers(1 << 11, 1 << 13, size=(N_DM, len(BOX_WIDTHS)))
    outputs = []
    for seed_var in (1 << 10, 1 << 14):
        filter_ = MatchedFilter(TEST_SIZE)
        seeds = np.full(N_DM, seed_var, dtype=np.int64)
        for step in range(HIST_DEPTH + 1):
            out = stream_step(filter_, values[step], step, regs, seeds, factors)
        outputs.append(out)
    narrow, wide = outputs
    assert np.array_equal(narrow.amp, wide.amp)
    assert (narrow.snr > wide.snr).any()


# ============================================================================
# Peak finder
# ============================================================================
def points_of(snr, amp, previous=None):
    """Points of one stream step from the best S/N (Q8.8) and amplitude of every trial."""
    block = SimpleNamespace(beam=0, res=0, rnd=100, epoch=0, since_gap=1 << 20)
    out = MfOutput(snr=np.asarray(snr, dtype=np.int64), box=np.zeros(N_DM, dtype=np.int64),
                   live=True, seeded_steps=100, previous=previous,
                   amp=np.asarray(amp, dtype=np.int64))
    regs = Config()
    regs.regs["THRESH"] = ((10 * 256) << R["THR_TRIG_LSB"]) | CAND
    return find_peaks(block, out, regs, time=100)


def row(values):
    """One value per trial from {trial: value}, zero elsewhere."""
    out = np.zeros(N_DM, dtype=np.int64)
    for trial, value in values.items():
        out[trial] = value
    return out


def flat(first, last, value):
    return {trial: value for trial in range(first, last + 1)}


def hill(centre, top, step, reach):
    """Values falling by step on each side of centre, reach trials each way."""
    return {centre + k: top - step * abs(k) for k in range(-reach, reach + 1)
            if 0 <= centre + k < N_DM}


AMP = 100_000
AMP_FLOOR = AMP - (AMP >> RUN_SHIFT)


def test_bright_run_follows_the_amplitude():
    # S/N within its floor over 55..65, amplitude within its floor over 58..64 only,
    # and trial 56 above the amplitude floor again beyond 57
    snr = row(hill(60, 40 * 256, 20, 5))
    amp = row({55: AMP, 56: AMP_FLOOR + 5, 57: AMP_FLOOR - 1, 58: AMP_FLOOR, 59: AMP - 10,
               60: AMP, 61: AMP - 20, 62: AMP_FLOOR + 1, 63: AMP_FLOOR, 64: AMP_FLOOR,
               65: AMP_FLOOR - 1, 66: AMP})
    (found,) = points_of(snr, amp)
    assert (found.trial, found.run_lo, found.run_hi, found.centre) == (60, 58, 64, 61)
    assert found.amp == AMP


@pytest.mark.parametrize("snr, run", [(AMP_GATE, (60, 60)), (AMP_GATE - 1, (58, 62))])
def test_amplitude_run_from_the_gate(snr, run):
    # the S/N floor of both is 7680, and the neighbours' amplitudes are far below
    values = {58: 7690, 59: 7700, 60: snr, 61: 7700, 62: 7690}
    (found,) = points_of(row(values), row({58: 10, 59: 10, 60: AMP, 61: 10, 62: 10}))
    assert (found.trial, (found.run_lo, found.run_hi)) == (60, run)
    assert found.amp == AMP


def test_dim_point_carries_its_amplitude():
    # below the gate the run follows the S/N even where the amplitudes are flat
    (found,) = points_of(row(hill(40, 20 * 256, 400, 3)), row(flat(30, 50, 7777)))
    assert (found.run_lo, found.run_hi, found.amp) == (40, 40, 7777)


def test_amplitude_run_reach():
    # amplitudes equal over 40 trials, S/N falling steeply from trial 60
    (found,) = points_of(row(hill(60, 40 * 256, 1000, 7)), row(flat(40, 80, AMP)))
    assert (found.run_lo, found.run_hi) == (60 - RUN_REACH, 60 + RUN_REACH)
    assert found.centre == 60


@pytest.mark.parametrize("trial, low, centre", [(RUN_REACH, 0, RUN_REACH),
                                                (RUN_REACH + 1, 1, (RUN_REACH + 2) >> 1)])
def test_amplitude_run_reach_at_trial_zero(trial, low, centre):
    (found,) = points_of(row({trial: 40 * 256}), row(flat(0, trial, AMP)))
    assert (found.run_lo, found.run_hi, found.centre) == (low, trial, centre)


def test_amplitude_run_ends_at_the_trial_range():
    # the amplitude runs 0..5 and 122..127 reach the range ends, so the points keep their
    # own trials where the middles would be 2 and 124, and the S/N gives runs of one trial
    snr = row({3: 40 * 256, N_DM - 5: 40 * 256})
    amp = row({**flat(0, 5, AMP_FLOOR), 6: AMP_FLOOR - 1,
               N_DM - 7: AMP_FLOOR - 1, **flat(N_DM - 6, N_DM - 1, AMP_FLOOR)})
    amp[3] = amp[N_DM - 5] = AMP
    low, high = points_of(snr, amp)
    assert (low.trial, low.run_lo, low.run_hi, low.centre) == (3, 0, 5, 3)
    assert (high.trial, high.run_lo, high.run_hi, high.centre) == \
        (N_DM - 5, N_DM - 6, N_DM - 1, N_DM - 5)


def test_points_stay_maxima_of_the_snr():
    # trial 61 has the larger amplitude and trial 70 a bright amplitude below THRESH.CAND,
    # yet only trial 60 is a point, and its run takes trial 61
    snr = row({**hill(60, 40 * 256, 300, 3), 70: CAND - 1})
    amp = row({59: AMP_FLOOR - 1, 60: AMP, 61: 2 * AMP, 62: AMP_FLOOR - 1, 70: 4 * AMP})
    (found,) = points_of(snr, amp)
    assert (found.trial, found.run_lo, found.run_hi, found.amp) == (60, 60, 61, AMP)


def test_point_over_time_stays_on_the_snr():
    # a higher S/N at the stream's previous step still holds the point back
    snr = row(hill(60, 40 * 256, 300, 2))
    amp = row(flat(55, 65, AMP))
    previous = row({60: 40 * 256 + 1})
    assert points_of(snr, amp, previous) == []
    assert [p.trial for p in points_of(snr, amp, row({60: 40 * 256}))] == [60]


# ============================================================================
# Estimate
# ============================================================================
def bright(trial, snr, amp, rnd=100, res=0, run=None):
    run = run or (trial, trial)
    return replace(point(trial, run, snr, rnd=rnd, res=res), amp=amp)


def estimate_of(points, regs=None):
    regs = regs or config()
    clusterer = Clusterer(TEST_SIZE)
    for item in points:
        clusterer.point(item, regs)
    (cluster,) = clusterer.slots[BEAM]
    return cluster.est


def test_amplitude_decides_between_bright_points():
    est = estimate_of([bright(40, 40 * 256, 1000), bright(41, 38 * 256, 1001, rnd=101)])
    assert (est.trial, est.snr) == (41, 38 * 256)


@pytest.mark.parametrize("snr, trial", [(AMP_GATE, 41), (AMP_GATE - 1, 40)])
def test_amplitude_needs_both_at_the_gate(snr, trial):
    est = estimate_of([bright(40, 40 * 256, 1000), bright(41, snr, 5000, rnd=101)])
    assert est.trial == trial


def test_snr_decides_below_the_gate():
    # the lower S/N with the higher amplitude is not taken, and the higher S/N
    # with the lower amplitude is
    est = estimate_of([bright(40, 30 * 256, 1000), bright(41, 29 * 256, 9000, rnd=101)])
    assert est.trial == 40
    est = estimate_of([bright(40, 29 * 256, 9000), bright(41, 30 * 256, 1000, rnd=101)])
    assert est.trial == 41


def test_coarser_resolution_first():
    # the x2 point wins with the smallest amplitude, and a brighter x1 point after it
    # does not take it back
    points = [bright(40, 40 * 256, 5000), bright(20, 36 * 256, 10, rnd=101, res=1)]
    est = estimate_of(points)
    assert (est.res, est.trial) == (1, 20)
    est = estimate_of(points + [bright(41, 39 * 256, 90000, rnd=102)])
    assert (est.res, est.trial) == (1, 20)


def test_equal_amplitude_keeps_the_earlier():
    # trial 42 has the amplitude of the estimate at trial 40 and the higher S/N, below
    # the peak at trial 41
    points = [bright(40, 38 * 256, 5000), bright(41, 45 * 256, 4000, rnd=101)]
    assert estimate_of(points).trial == 40
    est = estimate_of(points + [bright(42, 40 * 256, 5000, rnd=102)])
    assert est.trial == 40


def test_equal_amplitude_keeps_the_first_opened_estimate():
    # the point at 48 joins and merges the clusters at 40 and 56, and is their peak.
    # Of their estimates, of equal amplitude, the first opened is kept although the
    # second has the higher S/N.
    regs = config()
    clusterer = Clusterer(TEST_SIZE)
    for item in (bright(40, 38 * 256, 5000), bright(56, 39 * 256, 5000)):
        clusterer.point(item, regs)
    assert len(clusterer.slots[BEAM]) == 2
    clusterer.point(bright(48, 45 * 256, 4000, rnd=101), regs)
    (cluster,) = clusterer.slots[BEAM]
    assert (cluster.peak.trial, cluster.est.trial) == (48, 40)


PEAK = 60 * 256
EST_FLOOR = PEAK - (PEAK >> P["EST_SHIFT"])


@pytest.mark.parametrize("snr, trial", [(EST_FLOOR - 1, 40), (EST_FLOOR, 41)])
def test_estimate_floor_whatever_the_amplitude(snr, trial):
    assert EST_FLOOR - 1 >= AMP_GATE
    est = estimate_of([bright(40, PEAK, 1000), bright(41, snr, AMP_MAX, rnd=101)])
    assert est.trial == trial


def test_estimate_below_a_risen_peak_is_dropped():
    # the estimate of the highest amplitude falls below the floor of the new peak
    points = [bright(40, 41 * 256, 1000), bright(41, 40 * 256, 50000, rnd=101)]
    assert estimate_of(points).trial == 41
    est = estimate_of(points + [bright(42, 60 * 256, 2000, rnd=102)])
    assert est.trial == 42


# ============================================================================
# Ridge
# ============================================================================
def feed_rounds(points, regs):
    """Points in round order, each round followed by its end marker."""
    clusterer = Clusterer(TEST_SIZE)
    for item in points:
        clusterer.point(item, regs)
        clusterer.end_of_job(item.rnd, regs)
    return clusterer


def sent(clusterer, regs):
    """The one trigger and the one record once the cluster has closed."""
    for rnd in range(clusterer.newest + 1, 480):
        clusterer.end_of_job(rnd, regs)
    (trigger,) = clusterer.triggers
    (record,) = clusterer.records
    return trigger, record


@pytest.mark.parametrize("tail_snr", [int(54.02 * 256), int(55.50 * 256)])
def test_bright_estimate_keeps_its_own_run(tail_snr):
    # The ridge climbs to trial 116 at round 420 (S/N 55.02, run 114..120) past the
    # estimate at trial 114 of round 419 (run 112..118), and the point at trial 118 of
    # round 421 (run 116..124) lies beside it. Its amplitude is lower than that of
    # trial 116, also where its S/N is the higher, so trial 116 stays the estimate
    # and its own run the ridge.
    points = [replace(item, amp=item.snr * 16) for item in rising_ridge()]
    assert (points[-1].trial, points[-1].rnd, points[-1].run_lo, points[-1].run_hi) == \
        (116, 420, 114, 120)
    assert (points[-2].trial, points[-2].rnd, points[-2].run_lo, points[-2].run_hi) == \
        (114, 419, 112, 118)
    regs = config(hold=16)
    clusterer = feed_rounds(points, regs)
    assert ridge(clusterer) == [(114, 120, 117)]

    tail = bright(118, tail_snr, points[-1].amp - 1, rnd=421, run=(116, 124))
    clusterer.point(tail, regs)
    clusterer.end_of_job(tail.rnd, regs)
    (cluster,) = clusterer.slots[BEAM]
    assert (cluster.est.trial, cluster.est.rnd) == (116, 420)
    assert ridge(clusterer) == [(114, 120, 117)]

    trigger, record = sent(clusterer, regs)
    assert 115 <= trigger.trial <= 117 and abs(trigger.rnd - 420) <= 1
    assert 115 <= record.trial <= 117 and abs(record.time - 420) <= 1
    assert (trigger.trial, trigger.rnd, record.trial, record.time) == (117, 420, 117, 420)
    assert trigger.snr == record.snr == max(tail_snr, points[-1].snr)


def worked_tail(scale, amps):
    """Trials 114, 116 and 118 of rounds 419 to 421, with their runs, at S/N x scale."""
    return [bright(114, int(54.44 * 256 * scale), amps[0], rnd=419, run=(112, 118)),
            bright(116, int(55.02 * 256 * scale), amps[1], rnd=420, run=(114, 120)),
            bright(118, int(54.02 * 256 * scale), amps[2], rnd=421, run=(116, 124))]


@pytest.mark.parametrize("scale, amps, joined, reported", [
    (0.5, (9000, 1000, 5000), (112, 120, 116), (112, 124, 118)),
    (1.0, (4000, 5000, 3000), (114, 120, 117), (114, 120, 117)),
])
def test_ridge_of_the_worked_tail(scale, amps, joined, reported):
    # Below the gate the S/N makes trial 116 the estimate whatever the amplitudes, rule 2
    # takes the run of trial 114 and rule 3 that of trial 118. At full S/N the
    # amplitudes make it the estimate, and it keeps its own run.
    points = worked_tail(scale, amps)
    assert all((item.snr >= AMP_GATE) == (scale == 1.0) for item in points)
    regs = config(hold=16)
    clusterer = feed_rounds(points[:2], regs)
    assert ridge(clusterer) == [joined]
    clusterer.point(points[2], regs)
    clusterer.end_of_job(points[2].rnd, regs)
    (cluster,) = clusterer.slots[BEAM]
    assert (cluster.est.trial, cluster.est.rnd) == (116, 420)
    assert ridge(clusterer) == [reported]
    trigger, record = sent(clusterer, regs)
    assert (trigger.trial, trigger.rnd, record.trial, record.time) == \
        (reported[2], 420, reported[2], 420)


@pytest.mark.parametrize("snr, ridge_of_point, ridge_of_joined", [
    (AMP_GATE, (42, 48, 45), (38, 42, 40)),
    (AMP_GATE - 1, (36, 48, 42), (38, 47, 42)),
])
def test_ridge_rules_from_the_gate(snr, ridge_of_point, ridge_of_joined):
    beside = snr - (snr >> 5)
    # rule 2: the point is the estimate and the estimate before it lies beside it
    clusterer = Clusterer(TEST_SIZE)
    for item in (bright(40, beside, 10, run=(36, 44)),
                 bright(42, snr, 20, rnd=101, run=(42, 48))):
        clusterer.point(item, config())
    assert clusterer.slots[BEAM][0].est.trial == 42
    assert ridge(clusterer) == [ridge_of_point]
    # rule 3: the estimate is the joined cluster's and the point lies beside it
    clusterer = Clusterer(TEST_SIZE)
    for item in (bright(40, snr, 20, run=(38, 42)),
                 bright(43, beside, 10, rnd=101, run=(41, 47))):
        clusterer.point(item, config())
    assert clusterer.slots[BEAM][0].est.trial == 40
    assert ridge(clusterer) == [ridge_of_joined]


# ============================================================================
# Through the model
# ============================================================================
WIDE_SEED = 1
WIDE_PULSES = ((0, 105, 2.1), (1, 116, 2.2), (2, 123, 2.3), (3, 108, 2.2))  # beam, trial, sigma
WIDE_FIRST_END = 380
WIDE_SPACING = 40
WIDE_ROUNDS = 660
WIDE_TRIG = 10 * 256


def test_bright_wide_pulses_through_the_model():
    # Four 32-sample pulses along the path delays of trials 105 to 123, ending 40 rounds
    # apart from round 380, on noise of mean 100 and sigma 10 in every beam (S/N 62 to
    # 68 at the block). Each beam gives one trigger and one record within one trial and
    # one sample of its pulse.
    plan = compile_plan()
    rng = np.random.default_rng(WIDE_SEED)
    noise = rng.normal(0.0, 1.0, size=(WIDE_ROUNDS, TEST_SIZE.n_beam, plan.freqs.size))
    ends = {}
    for beam, trial, sigma in WIDE_PULSES:
        ends[beam] = (trial, WIDE_FIRST_END + WIDE_SPACING * beam)
        for channel in range(plan.freqs.size):
            last = ends[beam][1] - int(plan.delays[trial][channel])
            noise[last - 31:last + 1, beam, channel] += sigma
    raw = np.clip(np.floor(100 + 10 * noise + 0.5), 0, 255).astype(np.int64)
    regs = {"NORM_CTRL": 0x608, "MF_CTRL": 0x100408,
            "THRESH": (WIDE_TRIG << R["THR_TRIG_LSB"]) | (6 * 256)}
    model = TopModel(TEST_SIZE, Config(), 6)
    model.commit(make_config(plan, beams=0xF, resolutions=0x1, **regs))
    for rnd, spectra in enumerate(raw):
        for beam in range(TEST_SIZE.n_beam):
            model.packet(beam, rnd, spectra[beam])
    reported = {}
    for beam in ends:
        triggers = [(t.trial, t.time) for t in model.triggers if t.beam == beam]
        records = [(r.trial, r.time) for r in model.records
                   if r.beam == beam and r.snr >= WIDE_TRIG]
        reported[beam] = (triggers, records)
    placed = [len(triggers) == 1 and len(records) == 1
              and all(abs(trial - ends[beam][0]) <= 1 and abs(time - ends[beam][1]) <= 1
                      for trial, time in triggers + records)
              for beam, (triggers, records) in reported.items()]
    assert all(placed), reported
