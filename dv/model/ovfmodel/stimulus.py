# ----------------------------------------------------------------------------
# stimulus.py: noise spectra with injected dispersed pulses
# ----------------------------------------------------------------------------
"""Input spectra for the model tests and the top-level tests.

Raw samples are round(MEAN + SIGMA * (noise + pulse)) clipped to 8 bits,
with unit Gaussian noise and pulses in units of the noise sigma.
"""
from dataclasses import dataclass

import numpy as np

from .detect import amplitude_for, optimum_snr, pulse_signal

MEAN = 64.0
SIGMA = 8.0


@dataclass
class Pulse:
    beam: int
    dm_delay: float      # delay across the band (channel centres), base samples
    width: float         # base samples
    t_end: float         # end at the lowest channel, base samples from round 0
    snr: float           # float64 optimum S/N after zero-DM subtraction
    amplitude: float = 0.0
    optimum: float = 0.0

    @property
    def last_round(self):
        """Round holding the pulse's last sample at the lowest channel."""
        return int(np.ceil(self.t_end)) - 1


def make_spectra(n_rounds, n_beam, freqs, pulses=(), seed=1, noise=True):
    """Raw samples [round, beam, channel] as uint8-range int64."""
    rng = np.random.default_rng(seed)
    n_chan = len(freqs)
    data = rng.normal(0.0, 1.0, size=(n_rounds, n_beam, n_chan)) if noise else \
        np.zeros((n_rounds, n_beam, n_chan))
    for pulse in pulses:
        pulse.amplitude = amplitude_for(freqs, pulse.dm_delay, pulse.width, pulse.snr)
        signal = pulse_signal(freqs, pulse.dm_delay, pulse.width, pulse.t_end,
                              pulse.amplitude, n_rounds)
        pulse.optimum = optimum_snr(signal)
        data[:, pulse.beam, :] += signal
    return np.clip(np.floor(MEAN + SIGMA * data + 0.5), 0, 255).astype(np.int64)
