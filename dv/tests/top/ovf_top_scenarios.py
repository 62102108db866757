# ----------------------------------------------------------------------------
# ovf_top_scenarios.py: stimulus recipes of the top-level pulse scenarios
# ----------------------------------------------------------------------------
from dataclasses import dataclass

import ovf_detect_scenarios as detect
from ovf_top_bench import (LIGHT_ROUND_CYCLES, N_BEAM, N_DM, ROUND_CYCLES, Bench,
                           boundary_scenario, burst_scenario, config_for, live_round,
                           next_arrivals, noise_rounds, pulse_scenario)
from ovfmodel.consts import R
from ovfmodel.plan import compile_plan
from ovfmodel.stimulus import Pulse

FULL_SCALE = 1.0
SHORT_SCALE = 31 / (N_DM - 1)


# ============================================================================
# Steps
# ============================================================================
@dataclass
class Commit:
    config: object
    wait: bool = True

    async def play(self, bench, recipe):
        await bench.commit(self.config, wait=self.wait)

    def feed(self, target, recipe):
        target.commit(self.config)


@dataclass
class Send:
    rounds: range = None
    drop: object = ()
    seq_of: object = None

    async def play(self, bench, recipe):
        await bench.send(recipe.data, drop=self.drop, rounds=self.rounds,
                         period=recipe.period, seq_of=self.seq_of)

    def feed(self, target, recipe):
        target.send(recipe.data, drop=self.drop, rounds=self.rounds, seq_of=self.seq_of)


@dataclass
class Watch:
    """Trial window of the bench, which sends nothing and leaves the model alone."""
    first_round: int
    rounds: int

    async def play(self, bench, recipe):
        bench.watch_trials(self.first_round, self.rounds)

    def feed(self, target, recipe):
        pass


@dataclass
class Recipe:
    """Stimulus of one scenario and the pulses its test judges."""
    seed: int                   # bench and model seed
    plan: object                # plan in force for the judged pulses
    data: object                # data[round, beam, channel]
    pulses: list                # judged pulses
    trial_scale: float
    resolutions: int
    steps: list
    period: int = ROUND_CYCLES
    slack: int = 48
    until: dict = None          # id(pulse) -> time from which nothing belongs to it
    injected: list = None       # every pulse in the data, where fewer are judged
    placed: list = None         # resolution each boundary pulse straddles
    bursts: list = None         # DM 0 bursts as (beam, first round, rounds, sigma)
    kinds: list = None          # grid case of each pulse


async def play(bench, recipe, steps=None):
    """Run the steps on the bench, which feeds its own model as it sends."""
    for step in recipe.steps if steps is None else steps:
        await step.play(bench, recipe)


async def run(dut, recipe, dma=True, **options):
    """A started bench of the recipe's seed that has played the recipe and drained."""
    bench = Bench(dut, seed=recipe.seed, **options)
    await bench.start()
    if dma:
        await bench.setup_dma()
    await play(bench, recipe)
    await bench.drain()
    return bench


def feed(target, recipe):
    """Give the steps to a model feed with commit() and send() alone."""
    for step in recipe.steps:
        step.feed(target, recipe)


# ============================================================================
# Short scenarios
# ============================================================================
def pulses_full_rate():
    plan, pulses, data = pulse_scenario(seed=1)
    steps = [Commit(config_for(plan, resolutions=0x1F)),
             Watch(live_round(plan, 1), 24),
             Send()]
    return Recipe(11, plan, data, pulses, FULL_SCALE, 0x1F, steps)


def dm0_burst_on_pulse():
    plan, pulses, bursts, data = burst_scenario()
    rfi = (0x060 << R["RFI_CHAN_THR_LSB"]) | 0x3 | (3 << R["RFI_SK_M_LSB"])
    steps = [Commit(config_for(plan, resolutions=0x1, rfi_ctrl=rfi)),
             Send()]
    return Recipe(51, plan, data, pulses, FULL_SCALE, 0x1, steps, period=LIGHT_ROUND_CYCLES,
                  bursts=bursts)


def decimation_boundary():
    # Each pulse is judged on the input and the records before the next pulse of its beam
    # arrives, because the window of a width-96 pulse reaches the next one.
    plan, pulses, placed, data = boundary_scenario()
    steps = [Commit(config_for(plan, resolutions=0x7)),
             Watch(live_round(plan, 2), 8),
             Send()]
    return Recipe(41, plan, data, pulses, SHORT_SCALE, 0x7, steps,
                  until=next_arrivals(pulses, data.shape[0]), placed=placed)


def dma_ring_and_errors():
    # The pulses of every beam end together, so that a group of records closes within a few
    # rounds while the slave holds its responses for thousands of cycles.
    plan = compile_plan(max_delay=31)
    pulses = [Pulse(beam, 20.0, 2.0, t_end + 0.5, 15.0) for t_end in range(120, 340, 45)
              for beam in range(N_BEAM)]
    data = noise_rounds(360, plan.freqs, pulses, seed=71)
    steps = [Commit(config_for(plan, resolutions=0x1, cand=7.0, trig=7.0)),
             Send()]
    return Recipe(71, plan, data, pulses, SHORT_SCALE, 0x1, steps, period=LIGHT_ROUND_CYCLES,
                  slack=20)


def gaps_and_restart():
    plan, pulses, data = pulse_scenario(seed=2, n_rounds=1100, max_delay=31, start=400)
    silent = {(r, 3) for r in range(300, 380)}
    lost = {(820, 1)}
    steps = [Commit(config_for(plan, resolutions=0x3)),
             Send(range(0, 900), drop=silent | lost),
             Send(range(900, 1100), seq_of=lambda index: index - 900)]

    # pulses that a live stream can find: not after the restart, and not in beam 3's sweep
    # while it is silent or warming up again
    back = 380 + live_round(plan, 0) + 31
    judged = [p for p in pulses if p.last_round < 880
              and not (p.beam == 3 and 300 <= p.last_round < back)]
    return Recipe(5, plan, data, judged, SHORT_SCALE, 0x3, steps, injected=pulses)


def plan_change_in_flight():
    plan, pulses, data = pulse_scenario(seed=3, n_rounds=700, max_delay=31, start=420,
                                        spacing=150)
    other = compile_plan(max_delay=23)
    steps = [Commit(config_for(plan, resolutions=0x3)),
             Send(range(0, 350)),
             Commit(config_for(other, resolutions=0x3), wait=False),
             Watch(360, 8),
             Send(range(350, 700))]

    # pulses inside the new plan's range once its streams are live again
    live = 350 + live_round(other, 1) + 23
    judged = [p for p in pulses if p.last_round >= live and p.dm_delay <= 22.0]
    return Recipe(7, other, data, judged, 23 / (N_DM - 1), 0x3, steps, injected=pulses)


def beam_sleep_and_wake():
    plan, pulses, data = pulse_scenario(seed=4, n_rounds=900, start=700, spacing=100)
    config = config_for(plan, resolutions=0x1)
    asleep = config.copy(plan_swap=False)
    asleep.regs["BEAM_EN"] = 0xB
    steps = [Commit(config),
             Send(range(0, 200)),
             Commit(asleep),
             Send(range(200, 400)),
             Commit(config.copy(plan_swap=False)),
             Watch(400 + plan.warmup - 30, 60),
             Send(range(400, 900))]
    return Recipe(9, plan, data, pulses, FULL_SCALE, 0x1, steps)


# A pulse of S/N 20 crosses a candidate threshold of 7 at most trials, from about 25
# spectra before its end to about 45 after it. Pulses 64 spectra apart leave crossings
# within LINK_T of each other and merge into one cluster, so the second pulse ends 96
# spectra after the first. That is still well inside the 2^MF_SHIFT steps over which the
# first pulse would raise the trial variance without the hold-off.
REPEAT_GAP = 96
REPEAT_SHAPES = ((30.0, 2.0), (60.0, 8.0), (90.0, 4.0), (110.0, 16.0))


def repeat_pulse():
    plan = compile_plan()
    pulses = []
    for beam, (delay, width) in enumerate(REPEAT_SHAPES):
        first_end = 430.3 + 9 * beam
        pulses.append(Pulse(beam, delay, width, first_end, 20.0))
        pulses.append(Pulse(beam, delay, width, first_end + REPEAT_GAP + width, 20.0))
    data = noise_rounds(640, plan.freqs, pulses, seed=91)
    steps = [Commit(config_for(plan, resolutions=0x1)),
             Send()]
    return Recipe(91, plan, data, pulses, FULL_SCALE, 0x1, steps, period=LIGHT_ROUND_CYCLES)


# ============================================================================
# Sensitivity grids
# ============================================================================
def sensitivity_grid(order_seed=None):
    plan, pulses, kinds, data = detect.grid_scenario(order_seed=order_seed)
    steps = [Commit(config_for(plan, resolutions=detect.GRID_RESOLUTIONS)),
             Send()]
    return Recipe(31, plan, data, pulses, plan.trial_delay[-1] / (N_DM - 1),
                  detect.GRID_RESOLUTIONS, steps, period=detect.GRID_ROUND_CYCLES,
                  kinds=kinds)


def sensitivity_grid_shuffled():
    return sensitivity_grid(detect.GRID_ORDER_SEED)


RECIPES = {
    "test_pulses_full_rate": pulses_full_rate,
    "test_dm0_burst_on_pulse": dm0_burst_on_pulse,
    "test_decimation_boundary": decimation_boundary,
    "test_dma_ring_and_errors": dma_ring_and_errors,
    "test_gaps_and_restart": gaps_and_restart,
    "test_plan_change_in_flight": plan_change_in_flight,
    "test_beam_sleep_and_wake": beam_sleep_and_wake,
    "test_repeat_pulse": repeat_pulse,
    "test_sensitivity_grid": sensitivity_grid,
    "test_sensitivity_grid_shuffled": sensitivity_grid_shuffled,
}
GRIDS = {"test_sensitivity_grid", "test_sensitivity_grid_shuffled"}
