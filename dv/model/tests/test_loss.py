# ----------------------------------------------------------------------------
# test_loss.py: loss attribution chain checks
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from ovfmodel import loss
from ovfmodel.consts import R, TEST_SIZE
from ovfmodel.frontend import Config
from ovfmodel.plan import compile_plan
from ovfmodel.search import pulse_optimum
from ovfmodel.stimulus import Pulse, make_spectra
from ovfmodel.top import TopModel, make_config

RESOLUTIONS = (0, 1, 2)
N_ROUNDS = 400


@pytest.fixture(scope="module")
def scenario():
    plan = compile_plan(max_delay=31)
    pulses = [Pulse(0, 20.0, 2.0, 300.5, 20.0), Pulse(1, 12.0, 24.0, 310.0, 20.0)]
    data = make_spectra(N_ROUNDS, TEST_SIZE.n_beam, plan.freqs, pulses, seed=5)
    config = make_config(plan, resolutions=0x7,
                         NORM_CTRL=(0x60 << R["NORM_CLIP_LSB"]) | 8,
                         RFI_CTRL=(0x060 << R["RFI_CHAN_THR_LSB"]) | 0x1,
                         MF_CTRL=(16 << R["MF_SETTLE_LSB"]) | (0x40 << R["MF_CLIP_LSB"]) | 8)
    return plan, pulses, data, config


# ============================================================================
# Block setting
# ============================================================================
def test_block_setting_equals_model(scenario):
    """With no stage exact, every live S/N equals the bit-exact matched filter's."""
    plan, _, data, config = scenario
    model = TopModel(TEST_SIZE, Config(), 5)
    model.commit(config)
    for index in range(N_ROUNDS):
        for beam in range(TEST_SIZE.n_beam):
            model.packet(beam, index, data[index, beam])
    model.flush()
    for beam in (0, 1):
        planes = loss.stream_planes(data[:, beam, :], plan, config, RESOLUTIONS)
        compared = 0
        for block, out in zip(model.trace.blocks, model.trace.mf):
            if block.beam != beam or not out.live:
                continue
            snr, live, _ = planes[block.res]
            step = block.rnd >> block.res
            assert live[step]
            assert np.array_equal(out.snr / 256.0, snr[step]), \
                f"beam {beam} x{1 << block.res} round {block.rnd}"
            compared += 1
        assert compared > 200


# ============================================================================
# Exact setting
# ============================================================================
def test_every_stage_exact_meets_optimum(scenario):
    """With every stage exact the chain is the float64 search of the optimum."""
    plan, pulses, data, config = scenario
    _, ratios = loss.attribute(data, plan, config, pulses, RESOLUTIONS,
                               {"exact": loss.STAGES})
    for index, ratio in ratios["exact"].items():
        assert ratio == pytest.approx(1.0, abs=0.06), f"pulse {index}"


def test_unknown_stage_fails(scenario):
    plan, _, data, config = scenario
    with pytest.raises(ValueError):
        loss.stream_planes(data[:, 0, :], plan, config, (0,), frozenset({"normalizer"}))
