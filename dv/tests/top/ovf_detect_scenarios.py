# ----------------------------------------------------------------------------
# ovf_detect_scenarios.py: stimulus and scoring of the detection targets
# ----------------------------------------------------------------------------
import numpy as np

from ovf_top_bench import (N_BEAM, ROUND_CYCLES, completing_round, event_near, noise_rounds,
                           pulse_matches)
from ovfmodel import search
from ovfmodel.consts import BOX_MAX, N_RES
from ovfmodel.detect import amplitude_for, pulse_signal
from ovfmodel.plan import compile_plan
from ovfmodel.stimulus import MEAN, SIGMA, Pulse

# ============================================================================
# Sensitivity grid
# ============================================================================
GRID_DELAYS = (6.0, 30.0, 64.0, 110.0)
GRID_WIDTHS = (1.0, 3.0, 8.0, 16.0)
GRID_PHASES = (0.0, 0.5)
GRID_SNR = 20.0
GRID_ORDER_SEED = 7
BRIGHT_WIDE = ((40.0, 32.0, 0.25, 40.0), (90.0, 32.0, 0.75, 40.0))
LOW_DM_WIDE = ((16.0, 16.0, 0.0, GRID_SNR), (32.0, 32.0, 0.5, GRID_SNR),
               (24.0, 32.0, 0.25, GRID_SNR), (12.0, 16.0, 0.75, GRID_SNR))

# A pulse of one beam starts, at the top of the band, PULSE_GAP spectra after
# the one before it ends, the repeat distance that the matched filter's
# hold-off is specified for.
PULSE_GAP = 64

# The grid searches x1 to x8, which puts a pulse of 32 spectra in four
# samples, and so skips the 2,832 rounds of blanking of the x16 streams.
GRID_RESOLUTIONS = 0xF

# The grids run at full rate, the input rate under which the latency bound is specified.
GRID_ROUND_CYCLES = ROUND_CYCLES


def first_live_round(plan, resolutions, settle=16):
    """First round at which every enabled resolution is searched after a blank at 0."""
    return (plan.warmup + 32 + settle + 1) << coarsest_resolution(resolutions)


def coarsest_resolution(resolutions):
    return max(r for r in range(N_RES) if (resolutions >> r) & 1)


def tail_rounds(resolutions, link_t=8):
    """Rounds after the last pulse for its cluster to close.

    A bright pulse keeps the widest box of the coarsest resolution above the
    candidate threshold for BOX_MAX of its samples, and a cluster closes only
    when later rounds are processed.
    """
    step = 1 << coarsest_resolution(resolutions)
    return BOX_MAX * step + link_t + 2 * (1 << (N_RES - 1)) + 64


def grid_cases():
    """(delay, width, phase, S/N, kind) of every grid pulse, narrow ones first."""
    cases = [(delay, width, phase, GRID_SNR, "grid") for width in GRID_WIDTHS
             for delay in GRID_DELAYS for phase in GRID_PHASES]
    cases += [case + ("bright wide",) for case in BRIGHT_WIDE]
    cases += [case + ("low-DM wide",) for case in LOW_DM_WIDE]
    cases.sort(key=lambda case: (case[1], case[3], case[0]))
    return cases


def search_unit_optimum(plan, pulse, n_rounds, resolutions):
    """Float64 search optimum of the pulse at unit amplitude, without noise."""
    signal = pulse_signal(plan.freqs, pulse.dm_delay, pulse.width, pulse.t_end, 1.0, n_rounds)
    raw = np.full((n_rounds, pulse.beam + 1, len(plan.freqs)), MEAN)
    raw[:, pulse.beam, :] += SIGMA * signal
    return search.pulse_optimum(raw, plan, pulse, resolution_list(resolutions))[0]


def grid_scenario(seed=31, resolutions=GRID_RESOLUTIONS, gap=PULSE_GAP, order_seed=None,
                  scaling="search"):
    """Pulses over DM, width and arrival phase, plus bright and low-DM wide ones.

    Coarse resolutions are enabled so that a wide pulse is reported at the
    resolution that matches its width, and the first pulse comes once the
    coarsest stream is live. order_seed shuffles the pulses, which otherwise
    run narrow first. With scaling "search" each pulse's amplitude makes the
    float64 search optimum of the pulse alone equal to its nominal S/N, and
    with "template" it does so for the exact-template matched filter.
    """
    plan = compile_plan()
    cases = grid_cases()
    if order_seed is not None:
        order = np.random.default_rng(order_seed).permutation(len(cases))
        cases = [cases[index] for index in order]
    free = [first_live_round(plan, resolutions) + gap + 3 * beam for beam in range(N_BEAM)]
    pulses, kinds = [], []
    for index, (delay, width, phase, snr, kind) in enumerate(cases):
        beam = index % N_BEAM
        t_end = float(int(free[beam] + delay + width)) + phase
        free[beam] = int(np.ceil(t_end)) + gap
        pulses.append(Pulse(beam, delay, width, t_end, snr))
        kinds.append(kind)
    n_rounds = max(int(np.ceil(p.t_end)) for p in pulses) + tail_rounds(resolutions)

    # make_spectra sets the amplitude from Pulse.snr, the exact-template S/N
    if scaling == "search":
        for pulse in pulses:
            amplitude = pulse.snr / search_unit_optimum(plan, pulse, n_rounds, resolutions)
            pulse.snr = amplitude / amplitude_for(plan.freqs, pulse.dm_delay, pulse.width, 1.0)
    elif scaling != "template":
        raise ValueError(f"unknown scaling {scaling}")
    data = noise_rounds(n_rounds, plan.freqs, pulses, seed)
    return plan, pulses, kinds, data


# ============================================================================
# Scoring
# ============================================================================
def resolution_list(resolutions):
    return tuple(r for r in range(N_RES) if (resolutions >> r) & 1)


def score_pulses(records, data, plan, pulses, resolutions):
    """Reported S/N against the float64 optimum, and the reported position.

    Returns one dict per pulse with the best record near it, the optimum,
    the ratio to it, the ratio to the exact-template matched filter and
    whether that record's DM and time are within the targets.
    """
    trial_scale = plan.trial_delay[-1] / (len(plan.trial_delay) - 1)
    rows = []
    for pulse in pulses:
        near = [r for r in records if event_near(r, pulse)]
        best = max(near, key=lambda r: r.snr, default=None)
        reported = best.snr / 256.0 if best else 0.0
        optimum = search.pulse_optimum(data, plan, pulse, resolution_list(resolutions))
        rows.append({
            "pulse": pulse,
            "record": best,
            "reported": reported,
            "optimum": optimum[0],
            "optimum_at": optimum[1:],
            "ratio": reported / optimum[0] if optimum[0] > 0 else 0.0,
            "template_ratio": reported / pulse.optimum,
            "position": best is not None and pulse_matches(best, pulse, trial_scale),
        })
    return rows


def describe(row, trial_scale):
    pulse, record = row["pulse"], row["record"]
    text = (f"beam {pulse.beam} delay {pulse.dm_delay:6.1f} width {pulse.width:4.1f} "
            f"phase {pulse.t_end % 1.0:.2f} optimum {row['optimum']:5.1f} "
            f"reported {row['reported']:5.1f} ratio {row['ratio']:.2f} "
            f"template {row['template_ratio']:.2f}")
    if record is not None:
        step = 1 << record.res
        text += (f" at x{step} trial {record.trial} (pulse "
                 f"{pulse.dm_delay / step / trial_scale:.1f}) time "
                 f"{record.time - completing_round(pulse, record.res):+d}")
    return text
