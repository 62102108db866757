# ----------------------------------------------------------------------------
# test_gls.py: gate-level reset, register and spectrum test
# ----------------------------------------------------------------------------
import os

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from ovf_apb_master import ApbMaster
from ovf_axi_slave import AxiWriteSlave
from ovf_bfm_util import CLOCK_PS, cycle, wait_cycles, wait_until_cycle
from ovfmodel.consts import R, TEST_SIZE
from ovfmodel.frontend import SHADOWED, Config
from ovfmodel.plan import compile_plan
from ovfmodel.top import spectrum_beats

CONTROL_OUTPUTS = ("trig_valid", "irq", "pready", "pslverr", "s_axis_tready",
                   "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready")
RESET_CYCLES = 8
SETTLE_CYCLES = 4
ROUNDS = 4
ROUND_CYCLES = 2289
COMMIT_POLLS = 64


def reg(name):
    return R["REG_" + name]


def unknown_controls(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


def note_known(dut, index, known_since):
    for name in CONTROL_OUTPUTS:
        if getattr(dut, name).value.is_resolvable:
            known_since.setdefault(name, index)
        else:
            known_since.pop(name, None)


async def send_packet(dut, beats):
    """Send one packet, driving every beat from the falling edge.

    The top-level bench's source drives just after the rising edge, and in
    Icarus that loses beats of back-to-back packets, so it is not used here.
    """
    for tdata, tlast in beats:
        await FallingEdge(dut.clk)
        dut.s_axis_tdata.value = tdata
        dut.s_axis_tlast.value = tlast
        dut.s_axis_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if dut.s_axis_tready.value:
                break
    await FallingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0


async def watch_controls(dut, errors):
    while True:
        await RisingEdge(dut.clk)
        bad = unknown_controls(dut)
        if bad:
            errors.append(bad)


@cocotb.test()
async def test_gate_level(dut):
    """Reset from X, register accesses and a few rounds of spectra on the netlist."""
    dut.rst_n.value = 0
    dut.test_en.value = 0
    apb = ApbMaster(dut, dut.clk)
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tlast.value = 0
    dut.s_axis_tdata.value = 0
    AxiWriteSlave(dut, dut.clk)
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2 + 1).start()

    # Reset release from X
    # Cycle 0 is the first cycle after rst_n rises, and the outputs are
    # sampled at every falling edge.
    known_since = {}
    for index in range(-RESET_CYCLES, 0):
        await FallingEdge(dut.clk)
        note_known(dut, index, known_since)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for index in range(SETTLE_CYCLES):
        await FallingEdge(dut.clk)
        note_known(dut, index, known_since)
    for name in CONTROL_OUTPUTS:
        dut._log.info("%-14s known from cycle %s", name, known_since.get(name, "never"))
    bad = unknown_controls(dut)
    assert not bad, f"control outputs unknown after reset: {bad}"
    dut._log.info("every control output known after reset")
    # The functional part can run in a faster simulator on the same netlist
    if os.environ.get("OVF_GLS_PART") == "reset":
        return
    errors = []
    cocotb.start_soon(watch_controls(dut, errors))

    # Register accesses
    assert await apb.read(reg("ID")) == R["OVF_ID_VALUE"]
    params = TEST_SIZE.n_beam | (TEST_SIZE.chan_w << 8) | (TEST_SIZE.dm_w << 16) | (5 << 24)
    assert await apb.read(reg("PARAMS")) == params
    assert await apb.read(reg("STATUS")) == 0
    assert await apb.read(reg("THRESH")) == R["RST_THRESH"]
    await apb.write(reg("ID"), 0xFFFFFFFF, expect_error=True)
    await apb.read(0x004C, expect_error=True)
    dut._log.info("register accesses done at cycle %d", cycle())

    # Plan and configuration
    plan = compile_plan(max_delay=31)
    config = Config(plan=plan, plan_swap=True)
    config.regs.update({"BEAM_EN": 0xF, "RES_EN": 0x1})
    writes = plan.apb_writes()
    await apb.write_list(writes)
    dut._log.info("plan of %d words written by cycle %d", len(writes), cycle())
    for name in SHADOWED:
        await apb.write(reg(name), config.regs[name])
    await apb.write(reg("COMMIT"), (1 << R["COMMIT_GO"]) | (1 << R["COMMIT_PLAN_SWAP"]))
    for _ in range(COMMIT_POLLS):
        if not await apb.read(reg("STATUS")) & (1 << R["STATUS_COMMIT_PENDING"]):
            break
        await wait_cycles(ROUND_CYCLES // 8)
    else:
        raise AssertionError("commit not taken")
    dut._log.info("commit taken by cycle %d", cycle())

    # A few rounds of spectra
    rng = np.random.default_rng(1)
    data = rng.normal(100, 12, (ROUNDS, TEST_SIZE.n_beam, TEST_SIZE.n_chan)).clip(0, 255)
    start = cycle()
    for index in range(ROUNDS):
        await wait_until_cycle(start + index * ROUND_CYCLES)
        for beam in range(TEST_SIZE.n_beam):
            await send_packet(dut, spectrum_beats(beam, index, data[index, beam]))
        dut._log.info("round %d of %d sent by cycle %d", index + 1, ROUNDS, cycle())
    await wait_cycles(ROUND_CYCLES)

    spectra = await apb.read(R["REG_CNT_BASE"] + 4 * R["CNT_SPECTRA"])
    disabled = await apb.read(R["REG_CNT_BASE"] + 4 * R["CNT_DISABLED"])
    assert (spectra, disabled) == (ROUNDS * TEST_SIZE.n_beam, 0), \
        f"CNT_SPECTRA {spectra}, CNT_DISABLED {disabled}"
    assert not errors, f"control outputs unknown on {len(errors)} cycles, first {errors[0]}"
    dut._log.info("%d spectra counted, control outputs known on every cycle", spectra)
