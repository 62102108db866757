# ----------------------------------------------------------------------------
# test_search.py: float64 pulse optimum checks
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from ovfmodel.consts import BOX_WIDTHS
from ovfmodel.detect import amplitude_for, pulse_signal
from ovfmodel.plan import compile_plan, ideal_delays
from ovfmodel.search import box_sigmas, nearest_delays, pulse_optimum
from ovfmodel.stimulus import MEAN, SIGMA, Pulse, make_spectra


@pytest.fixture(scope="module")
def plan():
    return compile_plan()


def float_input(plan, pulse, n_rounds=400):
    """Unrounded input of one beam holding one noise-free pulse."""
    pulse.amplitude = amplitude_for(plan.freqs, pulse.dm_delay, pulse.width, pulse.snr)
    signal = pulse_signal(plan.freqs, pulse.dm_delay, pulse.width, pulse.t_end,
                          pulse.amplitude, n_rounds)
    shifted = signal - signal.mean(axis=1, keepdims=True)
    pulse.optimum = float(np.sqrt(np.sum(shifted * shifted)))
    return (MEAN + SIGMA * signal)[:, None, :]


# ============================================================================
# Delays and box noise
# ============================================================================
def test_nearest_delays(plan):
    delays = nearest_delays(plan)
    assert np.abs(delays - ideal_delays(plan)).max() <= 0.5
    assert (delays[:, 0] == 0).all()


def test_box_sigma_matches_noise(plan):
    delays = nearest_delays(plan)
    sigmas = box_sigmas(delays)
    rng = np.random.default_rng(9)
    z = rng.normal(0.0, 1.0, size=(20000, delays.shape[1]))
    z -= z.mean(axis=1, keepdims=True)
    channels = np.arange(delays.shape[1])
    times = np.arange(int(delays.max()), z.shape[0])
    for trial in (1, 4, 30, 127):
        series = z[times[:, None] - delays[trial][None, :], channels[None, :]].sum(axis=1)
        for index in (0, 5, 9):
            box = np.convolve(series, np.ones(BOX_WIDTHS[index]), mode="valid")
            assert box.std() == pytest.approx(sigmas[trial, index], rel=0.08)
    assert np.allclose(sigmas[0], 0.0)


# ============================================================================
# Optimum
# ============================================================================
@pytest.mark.parametrize("delay, width, t_end", [(6.0, 1.0, 300.0), (64.0, 8.0, 300.0),
                                                 (110.0, 16.0, 300.5), (32.0, 32.0, 300.5)])
def test_optimum_below_template(plan, delay, width, t_end):
    pulse = Pulse(0, delay, width, t_end, 20.0)
    best, res, trial, box, end = pulse_optimum(float_input(plan, pulse), plan, pulse)
    assert 0.85 * pulse.optimum <= best <= pulse.optimum
    assert res == 0
    assert abs(trial - delay) <= 2
    assert abs(end - pulse.last_round) <= 1


def test_optimum_on_noisy_input(plan):
    pulses = [Pulse(0, 30.0, 3.0, 250.0, 20.0), Pulse(1, 90.0, 8.0, 260.5, 20.0)]
    data = make_spectra(400, 2, plan.freqs, pulses, seed=4)
    for pulse in pulses:
        best, res, trial, _, _ = pulse_optimum(data, plan, pulse, resolutions=(0, 1))
        assert 0.75 * pulse.optimum <= best <= 1.25 * pulse.optimum
        assert abs((trial << res) - pulse.dm_delay) <= 2 << res


def test_optimum_scales_with_amplitude(plan):
    # the grid sets amplitudes from the noise-free optimum at unit amplitude
    pulse = Pulse(0, 30.0, 8.0, 300.25, 20.0)
    n_rounds = 400
    unit = pulse_signal(plan.freqs, pulse.dm_delay, pulse.width, pulse.t_end, 1.0, n_rounds)
    first = pulse_optimum((MEAN + SIGMA * unit)[:, None, :], plan, pulse, resolutions=(0, 1, 2))
    scaled = pulse_optimum((MEAN + SIGMA * 2.5 * unit)[:, None, :], plan, pulse,
                           resolutions=(0, 1, 2))
    assert scaled[0] == pytest.approx(2.5 * first[0], rel=1e-9)
    assert scaled[1:] == first[1:]
