# ----------------------------------------------------------------------------
# test_top.py: top-level tests of ovf_top
# ----------------------------------------------------------------------------
import sys
import time
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ovf_top_bench import (Bench, config_for, counter, noise_rounds,  # noqa: E402
                           pulse_scenario, reg)
from ovf_bfm_util import value, wait_cycles                                  # noqa: E402
from ovfmodel.consts import R, TEST_SIZE                                     # noqa: E402
from ovfmodel.plan import compile_plan                                       # noqa: E402

SHORT_SCALE = 31 / (TEST_SIZE.n_dm - 1)


def log_time(dut, name, start):
    dut._log.info("%s took %.1f s of wall time", name, time.time() - start)


# ============================================================================
# Registers
# ============================================================================
RESET_VALUES = {
    "ID": R["OVF_ID_VALUE"],
    "PARAMS": (TEST_SIZE.n_beam | (TEST_SIZE.chan_w << 8) | (TEST_SIZE.dm_w << 16)
               | (5 << 24)),
    "STATUS": 0, "COMMIT": 0, "IRQ_STATUS": 0, "IRQ_ENABLE": 0, "ERR_STATUS": 0,
    "DMA_CTRL": 0, "DMA_BASE_LO": 0, "DMA_BASE_HI": 0, "DMA_WR_IDX": 0, "DMA_RD_IDX": 0,
    "DMA_STATUS": 0,
}
SHADOW_RESET = ("BEAM_EN", "RES_EN", "NORM_CTRL", "NORM_VAR_MIN", "REQ_CTRL", "RFI_CTRL",
                "RFI_SPEC", "RFI_SK", "MF_CTRL", "MF_VAR_MIN", "THRESH", "CLUSTER_CTRL", "SPP")


@cocotb.test()
async def test_register_reset_and_access(dut):
    """Reset values, access types, PSLVERR on read-only and unmapped addresses."""
    start = time.time()
    bench = Bench(dut)
    await bench.start()
    for name, expected in RESET_VALUES.items():
        assert await bench.apb.read(reg(name)) == expected, name
    for name in SHADOW_RESET:
        assert await bench.apb.read(reg(name)) == R["RST_" + name], name
    for index in range(R["N_COUNTERS"]):
        assert await bench.apb.read(R["REG_CNT_BASE"] + 4 * index) == 0
    for name in ("ID", "PARAMS", "STATUS", "DMA_WR_IDX"):
        await bench.apb.write(reg(name), 0xFFFFFFFF, expect_error=True)
    assert await bench.apb.read(reg("ID")) == R["OVF_ID_VALUE"]
    for address in (0x004C, 0x0070, 0x0098, R["REG_CNT_BASE"] + 4 * R["N_COUNTERS"]):
        await bench.apb.read(address, expect_error=True)
        await bench.apb.write(address, 1, expect_error=True)
    # shadow write with strobes, window reads as zero
    await bench.apb.write(reg("THRESH"), 0x12345678, strobe=0x5)
    assert await bench.apb.read(reg("THRESH")) == (R["RST_THRESH"] & 0xFF00FF00) | 0x00340078
    assert await bench.apb.read(R["WIN_PLAN"]) == 0
    await bench.apb.write(reg("IRQ_ENABLE"), 0xFF)
    assert await bench.apb.read(reg("IRQ_ENABLE")) == 0xFF
    log_time(dut, "registers", start)


# ============================================================================
# Commit rules
# ============================================================================
@cocotb.test()
async def test_commit_rules(dut):
    """Second commit and plan write while pending fail; an empty commit completes."""
    start = time.time()
    bench = Bench(dut)
    await bench.start()
    plan = compile_plan(max_delay=15)
    config = config_for(plan, beams=0x0)
    await bench.commit(config, wait=False)
    status = await bench.apb.read(reg("STATUS"))
    if status & 1:
        await bench.apb.write(reg("COMMIT"), 1, expect_error=True)
        await bench.apb.write(R["WIN_PLAN"], 0, expect_error=True)
    await bench.wait_commit()
    assert (await bench.apb.read(reg("STATUS")) >> R["STATUS_EPOCH_LSB"]) & 0xF == 1

    # committed threshold stays in force while the shadow changes at once
    data = noise_rounds(8, plan.freqs, seed=3)
    threshold = config.copy(plan_swap=False)
    threshold.regs["BEAM_EN"] = 0xF
    threshold.regs["THRESH"] = 0x0B000700
    await bench.commit(threshold, wait=False)
    await bench.apb.write(reg("THRESH"), 0x01000100)
    await bench.apb.write(reg("COMMIT"), 1, expect_error=True)
    await bench.send(data)
    await bench.wait_commit()
    assert await bench.apb.read(reg("THRESH")) == 0x01000100
    await bench.drain(8)
    bench.check_jobs()
    assert not bench.triggers.events
    log_time(dut, "commit rules", start)


# ============================================================================
# Pulses at full rate
# ============================================================================
@cocotb.test()
async def test_pulses_full_rate(dut):
    """Four beams at full rate with random DMA backpressure; the three invariants."""
    start = time.time()
    axi = {"aw_rate": 0.4, "w_rate": 0.5, "b_rate": 0.5, "b_delay": (0, 20)}
    bench = Bench(dut, seed=11, axi=axi)
    await bench.start()
    plan, pulses, data = pulse_scenario(seed=1)
    await bench.setup_dma()
    await bench.commit(config_for(plan, resolutions=0x1F))
    await bench.apb.write(reg("DMA_RD_IDX"), 0)
    await bench.send(data)
    await bench.drain()
    bench.check_jobs()
    compared = bench.check_trials()
    assert compared > 0, "no warm trial block was compared"
    bench.check_triggers()
    bench.check_records()
    spectra = await bench.apb.read(counter("CNT_SPECTRA"))
    assert spectra == bench.sent_packets, f"CNT_SPECTRA {spectra}, sent {bench.sent_packets}"
    assert await bench.apb.read(counter("CNT_DROPPED")) == 0
    misses = bench.check_pulses(pulses, SHORT_SCALE)
    for pulse in misses:
        dut._log.warning("missed %s", pulse)
    dut._log.info("longest TREADY stall %d cycles", bench.source.longest_stall)
    log_time(dut, "pulses at full rate", start)
    assert not misses, f"{len(misses)} of {len(pulses)} pulses missed"


# ============================================================================
# Corner cases
# ============================================================================
@cocotb.test()
async def test_gaps_and_restart(dut):
    """Lost packet, long-silent beam, sequence restart at 0, gap flags in records."""
    start = time.time()
    bench = Bench(dut, seed=5, source_gaps=0.05)
    await bench.start()
    plan, pulses, data = pulse_scenario(seed=2, n_rounds=1100)
    await bench.setup_dma()
    await bench.commit(config_for(plan, resolutions=0x3))
    silent = {(r, 3) for r in range(300, 380)}
    lost = {(820, 1)}
    await bench.send(data, rounds=range(0, 900), drop=silent | lost)
    # sequence restart at 0
    await bench.send(data, rounds=range(900, 1100), seq_of=lambda index: index - 900)
    await bench.drain()
    bench.check_jobs()
    bench.check_trials()
    bench.check_triggers()
    bench.check_records()
    assert await bench.apb.read(counter("CNT_RESYNC")) >= 1
    assert await bench.apb.read(counter("CNT_LOST")) >= 1
    log_time(dut, "gaps and restart", start)


@cocotb.test()
async def test_plan_change_in_flight(dut):
    """A plan swap while sweeps are in flight: no trigger from mixed sums."""
    start = time.time()
    bench = Bench(dut, seed=7)
    await bench.start()
    plan, pulses, data = pulse_scenario(seed=3, n_rounds=700, start=420, spacing=200)
    await bench.commit(config_for(plan, resolutions=0x3))
    await bench.send(data, rounds=range(0, 350))
    other = compile_plan(max_delay=23)
    await bench.commit(config_for(other, resolutions=0x3), wait=False)
    await bench.send(data, rounds=range(350, 700))
    await bench.drain()
    bench.check_jobs()
    bench.check_trials()
    bench.check_triggers()
    log_time(dut, "plan change", start)


@cocotb.test()
async def test_beam_sleep_and_wake(dut):
    """Beam 2 disabled (clock-gated, asleep) and enabled again."""
    start = time.time()
    bench = Bench(dut, seed=9)
    await bench.start()
    plan, pulses, data = pulse_scenario(seed=4, n_rounds=900, start=700, spacing=100)
    config = config_for(plan, resolutions=0x1)
    await bench.commit(config)
    await bench.send(data, rounds=range(0, 200))
    asleep = config.copy(plan_swap=False)
    asleep.regs["BEAM_EN"] = 0xB
    await bench.commit(asleep)
    await bench.send(data, rounds=range(200, 400))
    awake = config.copy(plan_swap=False)
    await bench.commit(awake)
    await bench.send(data, rounds=range(400, 900))
    await bench.drain()
    bench.check_jobs()
    bench.check_trials()
    bench.check_triggers()
    log_time(dut, "sleep and wake", start)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic, then an access on every port in the first cycle after it."""
    start = time.time()
    bench = Bench(dut, seed=13)
    await bench.start()
    plan = compile_plan(max_delay=15)
    await bench.commit(config_for(plan))
    data = noise_rounds(40, plan.freqs, seed=5)
    await bench.send(data, rounds=range(0, 20))
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    for name in ("s_axis_tready", "pready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready",
                 "trig_valid", "irq"):
        assert value(getattr(dut, name)) == 0, f"{name} high in reset"
    await wait_cycles(4)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert await bench.apb.read(reg("ID")) == R["OVF_ID_VALUE"]
    assert await bench.apb.read(reg("BEAM_EN")) == 0
    log_time(dut, "reset in traffic", start)


# ============================================================================
# pytest entry
# ============================================================================
def test_ovf_top():
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
    from ovf_build import TEST_SIZE as SIZE, run_cocotb
    run_cocotb("ovf_top", ["rtl/ovf_top.f"], "test_top", "top", parameters=SIZE,
               test_dir=Path(__file__).resolve().parent)
