# ----------------------------------------------------------------------------
# test_idle_close.py: whole-model runs with idle input
# ----------------------------------------------------------------------------
import numpy as np

from ovfmodel.consts import TEST_SIZE
from ovfmodel.frontend import Config
from ovfmodel.plan import compile_plan
from ovfmodel.stimulus import Pulse, make_spectra
from ovfmodel.top import TopModel, make_config

ROUND = TEST_SIZE.round_cycles
PULSE_END = 130
LAST = 135


def stopped_run():
    plan = compile_plan(max_delay=31)
    pulse = Pulse(0, 16.0, 2.0, PULSE_END + 0.5, 25.0)
    data = make_spectra(LAST + 1, TEST_SIZE.n_beam, plan.freqs, [pulse], seed=5)
    model = TopModel(TEST_SIZE, Config(), 5)
    model.commit(make_config(plan, resolutions=0x1, THRESH=(8 << 24) | (6 << 8),
                             MF_CTRL=(4 << 16) | (0x40 << 4) | 8))
    for index in range(LAST + 1):
        for beam in range(TEST_SIZE.n_beam):
            model.packet(beam, index, data[index, beam])
    return model


def test_idle_closes_bring_trigger_and_record():
    model = stopped_run()
    assert not model.triggers and not model.records
    assert model.idle(8 * ROUND - 1) == 0

    # one round per round time from IDLE_ROUNDS on, each emitted with gap spectra
    closes = 0
    while not model.triggers:
        closes += 1
        assert model.idle((8 + closes - 1) * ROUND) == 1
        assert closes < 40, "no trigger after 40 idle closes"
    trigger = model.triggers[0]
    assert trigger.beam == 0 and trigger.time <= PULSE_END
    while not model.records:
        closes += 1
        model.idle((8 + closes - 1) * ROUND)
        assert closes < 120, "no record after 120 idle closes"
    assert model.records[0].time == trigger.time
    assert model.ingest.counts["LOST"] == TEST_SIZE.n_beam
    assert all(s.gap for s in model.trace.rounds[-1].spectra)


def test_old_sequence_after_idle_close_resyncs():
    model = stopped_run()
    assert model.idle(10 * ROUND) == 3
    rounds = len(model.trace.rounds)
    data = np.full(TEST_SIZE.n_chan, 64)
    for beam in range(TEST_SIZE.n_beam):
        model.packet(beam, LAST + 1, data)
    assert model.ingest.counts["RESYNC"] == 1
    assert all(s.blank for s in model.trace.rounds[-1].spectra)
    assert [r.seq for r in model.trace.rounds[rounds:]] == [LAST + 4, LAST + 1]
