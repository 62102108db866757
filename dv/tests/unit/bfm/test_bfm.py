# ----------------------------------------------------------------------------
# test_bfm.py: stream source and AXI4 write slave timing tests
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[2] / "bfm"))

from ovf_axi_slave import OKAY, SLVERR, AxiWriteSlave  # noqa: E402
from ovf_axis_source import AxisSource                 # noqa: E402
from ovf_bfm_util import CLOCK_PS, value, wait_cycles  # noqa: E402

# ============================================================================
# Clock and ports
# ============================================================================
# The clock starts low, as in the top-level bench. Rising edge k of a test is
# at its first rising edge plus k clock periods.
HIGH_PS = CLOCK_PS // 2 + 1
ALL_READY = 0xFFFF
STALLS = 0b0110_1001_1100_0101
BEATS = 4
RESPONSE_WAIT = 64


def time_limit(cycles):
    """Simulated-time limit of a test, so that a stuck handshake fails it."""
    return {"timeout_time": cycles * CLOCK_PS, "timeout_unit": "ps"}


first_rise_ps = 0


def edge_of(time_ps):
    """Index of the rising edge at time_ps."""
    assert (time_ps - first_rise_ps) % CLOCK_PS == 0, f"{time_ps} ps is not a rising edge"
    return (time_ps - first_rise_ps) // CLOCK_PS


def next_edge_after(time_ps):
    """Index of the first rising edge later than time_ps."""
    return (time_ps - first_rise_ps) // CLOCK_PS + 1


def now():
    return int(get_sim_time("ps"))


class PortMonitor:
    """Handshakes at the stub's ports, sampled at every rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.beats = []             # (edge, tdata, tlast)
        self.aw_edges = []
        self.wlast_edges = []
        self.b_offers = []          # first edge of each BVALID
        self.responses = []         # (edge, bresp)

    async def run(self):
        dut = self.dut
        offered = False
        while True:
            await RisingEdge(dut.clk)
            edge = edge_of(now())
            if value(dut.s_axis_tvalid) and value(dut.s_axis_tready):
                self.beats.append((edge, value(dut.s_axis_tdata), value(dut.s_axis_tlast)))
            if value(dut.m_axi_awvalid) and value(dut.m_axi_awready):
                self.aw_edges.append(edge)
            if value(dut.m_axi_wvalid) and value(dut.m_axi_wready) and value(dut.m_axi_wlast):
                self.wlast_edges.append(edge)
            bvalid = value(dut.m_axi_bvalid)
            if bvalid and not offered:
                self.b_offers.append(edge)
            offered = bvalid and not value(dut.m_axi_bready)
            if bvalid and value(dut.m_axi_bready):
                self.responses.append((edge, value(dut.m_axi_bresp)))


async def start(dut, ready=ALL_READY, bready=ALL_READY):
    global first_rise_ps
    dut.rst_n.value = 1
    dut.clk.value = 0
    dut.stub_ready_pattern.value = ready
    dut.stub_bready_pattern.value = bready
    dut.stub_bursts.value = 0
    await Timer(1, unit="ps")
    first_rise_ps = now() + CLOCK_PS - HIGH_PS
    Clock(dut.clk, CLOCK_PS, unit="ps", period_high=HIGH_PS).start(start_high=False)
    dut.rst_n.value = 0
    await wait_cycles(3)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await wait_cycles(3)
    await RisingEdge(dut.clk)
    monitor = PortMonitor(dut)
    cocotb.start_soon(monitor.run())
    return monitor


# ============================================================================
# Stream source
# ============================================================================
@cocotb.test(**time_limit(300))
async def stream_call_contexts(dut):
    """A beat is taken at the first rising edge after the time step of the call,
    however the caller reached that time step."""
    monitor = await start(dut)
    source = AxisSource(dut, dut.clk)
    calls = []

    await RisingEdge(dut.clk)
    calls.append(("after a rising edge", now()))
    await source.send_beat(1, 1)

    await wait_cycles(3)
    await RisingEdge(dut.clk)
    await wait_cycles(4)
    calls.append(("timer ending on a rising edge", now()))
    await source.send_beat(2, 1)

    await wait_cycles(3)
    await FallingEdge(dut.clk)
    calls.append(("after a falling edge", now()))
    await source.send_beat(3, 1)

    await RisingEdge(dut.clk)
    await Timer(CLOCK_PS // 4, unit="ps")
    calls.append(("timer ending in the high phase", now()))
    await source.send_beat(4, 1)

    await FallingEdge(dut.clk)
    await wait_cycles(2)
    calls.append(("timer ending on a falling edge", now()))
    await source.send_beat(5, 1)

    await wait_cycles(4)
    assert [beat[1] for beat in monitor.beats] == [1, 2, 3, 4, 5], monitor.beats
    for (context, call_ps), (edge, _, _) in zip(calls, monitor.beats):
        assert edge == next_edge_after(call_ps), (
            f"call {context} at {call_ps} ps: beat taken at edge {edge}, "
            f"expected {next_edge_after(call_ps)}")


@cocotb.test(**time_limit(600))
async def stream_gaps(dut):
    """A gap of n cycles leaves TVALID low at exactly n rising edges, whether the
    caller waits or the source draws the gap."""
    monitor = await start(dut)
    source = AxisSource(dut, dut.clk)
    for gap in range(1, 5):
        await source.send_beat(10 * gap, 0)
        await wait_cycles(gap)
        await source.send_beat(10 * gap + 1, 1)
        await wait_cycles(6)
    pairs = list(zip(monitor.beats[0::2], monitor.beats[1::2]))
    for gap, (first, second) in zip(range(1, 5), pairs):
        assert second[0] - first[0] == gap + 1, (
            f"caller gap of {gap}: beats at edges {first[0]} and {second[0]}")

    monitor.beats.clear()
    source = AxisSource(dut, dut.clk, gap_rate=1.0, gap_max=1)
    await source.send_packet([(index, int(index == 7)) for index in range(8)])
    await wait_cycles(2)
    edges = [beat[0] for beat in monitor.beats]
    assert [later - earlier for earlier, later in zip(edges, edges[1:])] == [2] * 7, edges


@cocotb.test(**time_limit(1_500))
async def stream_back_to_back(dut):
    """Packets sent one after another fill every cycle, and under TREADY stalls
    every beat is taken once and in order."""
    monitor = await start(dut)
    source = AxisSource(dut, dut.clk)
    packets = [[(16 * packet + index, int(index == 8)) for index in range(9)]
               for packet in range(4)]
    for beats in packets:
        await source.send_packet(beats)
    await wait_cycles(2)
    edges = [beat[0] for beat in monitor.beats]
    assert edges == list(range(edges[0], edges[0] + 36)), f"bubbles between beats: {edges}"

    monitor.beats.clear()
    dut.stub_ready_pattern.value = STALLS
    source = AxisSource(dut, dut.clk, seed=3, gap_rate=0.3, gap_max=3)
    for beats in packets:
        await source.send_packet(beats)
    await wait_cycles(4)
    sent = [(data, last) for beats in packets for data, last in beats]
    assert [(data, last) for _, data, last in monitor.beats] == sent
    assert source.beats_sent == len(sent)
    assert source.stall_cycles > 0


# ============================================================================
# AXI4 write slave
# ============================================================================
@cocotb.test(**time_limit(1_500))
async def response_delay(dut):
    """BVALID rises d cycles after the handshake that completes a burst, for a
    delay d of at least one, whether or not the slave slept through the delay."""
    monitor = await start(dut)
    slave = AxiWriteSlave(dut, dut.clk, seed=5)
    cocotb.start_soon(slave.run())
    delays = list(range(1, 9)) + [20, 2, 1, 3]
    for index, delay in enumerate(delays):
        slave.b_delay = (delay, delay)
        dut.stub_bursts.value = index + 1
        waited = 0
        while len(monitor.responses) <= index:
            if waited == delay + RESPONSE_WAIT:
                raise AssertionError(f"burst {index}: no response within {waited} cycles")
            await RisingEdge(dut.clk)
            waited += 1
        await wait_cycles(3)
    for index, delay in enumerate(delays):
        done = max(monitor.aw_edges[index], monitor.wlast_edges[index])
        assert monitor.b_offers[index] - done == delay, (
            f"burst {index}: BVALID {monitor.b_offers[index] - done} cycles after the "
            f"burst completed, delay {delay}")
    assert len(slave.bursts) == len(delays)


@cocotb.test(**time_limit(5_000))
async def response_handshakes(dut):
    """Under random readies, BREADY stalls, long response delays and errors,
    every burst gets one response, in order, with its own BRESP."""
    monitor = await start(dut, bready=STALLS)
    errors = {3, 10, 11}
    slave = AxiWriteSlave(dut, dut.clk, seed=9, aw_rate=0.6, w_rate=0.6, b_rate=0.7,
                          b_delay=(0, 12), b_long=(0.2, (30, 60)), check_handshakes=True,
                          error_for=lambda index: SLVERR if index in errors else OKAY)
    cocotb.start_soon(slave.run())
    bursts = 24
    dut.stub_bursts.value = bursts
    for _ in range(4000):
        await RisingEdge(dut.clk)
        if len(monitor.responses) == bursts:
            break
    await wait_cycles(20)
    assert [bresp for _, bresp in monitor.responses] == \
        [SLVERR if index in errors else OKAY for index in range(bursts)]
    assert len(slave.b_events) == bursts and not slave.pending
    assert not slave.protocol_errors, slave.protocol_errors
    for index in range(bursts):
        address = 32 * index
        if index in errors:
            assert slave.read_record(address) == [None] * BEATS
        else:
            assert slave.read_record(address) == list(range(BEATS * index, BEATS * index + 4))


# ============================================================================
# pytest entry point
# ============================================================================
BFM_TESTS = ["stream_call_contexts", "stream_gaps", "stream_back_to_back", "response_delay",
             "response_handshakes"]


def test_bfm():
    from ovf_build import REPO, run_cocotb
    run_cocotb(
        toplevel="ovf_bus_stub",
        filelists=[],
        test_module="test_bfm",
        build_name="bfm",
        extra_sources=[HERE / "ovf_bus_stub.sv", REPO / "dv/sva/ovf_bus_chk.sv",
                       REPO / "dv/sva/ovf_chk_arm.sv"],
        testcase=BFM_TESTS,
        test_dir=HERE,
        timing=False,
    )
