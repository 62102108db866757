# ----------------------------------------------------------------------------
# ovf_axis_source.py: AXI4-Stream source driven from beat lists
# ----------------------------------------------------------------------------
import random

from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge

from ovf_bfm_util import value


class AxisSource:
    """Drives s_axis_* from prepared packets.

    Each packet is a list of (tdata, tlast) beats. Python wakes on the clock
    only while a beat is offered. Random gaps of up to gap_max cycles can be
    put between beats with probability gap_rate. A beat is offered at the
    first rising edge after the time step of the call.
    """

    def __init__(self, dut, clock, seed=1, gap_rate=0.0, gap_max=4):
        self.dut = dut
        self.clock = clock
        self.rng = random.Random(seed)
        self.gap_rate = gap_rate
        self.gap_max = gap_max
        self.beats_sent = 0
        self.stall_cycles = 0
        self.longest_stall = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tdata.value = 0

    async def _low_phase(self):
        # Drive only while the clock is low. Written from a timer that ends in the time
        # step of a rising edge, a beat would be taken by that edge, a cycle early.
        await ReadWrite()
        if value(self.clock):
            await FallingEdge(self.clock)

    async def _offer(self, tdata, tlast):
        """Drive one beat and return at the rising edge that takes it."""
        await self._low_phase()
        self.dut.s_axis_tdata.value = tdata
        self.dut.s_axis_tlast.value = tlast
        self.dut.s_axis_tvalid.value = 1
        waited = 0
        while True:
            await RisingEdge(self.clock)
            if value(self.dut.s_axis_tready):
                break
            waited += 1
        self.stall_cycles += waited
        self.longest_stall = max(self.longest_stall, waited)
        self.beats_sent += 1

    async def _release(self):
        await self._low_phase()
        self.dut.s_axis_tvalid.value = 0

    async def _idle(self, cycles):
        """Hold TVALID low at the next cycles rising edges."""
        await self._release()
        for _ in range(cycles):
            await RisingEdge(self.clock)

    async def send_beat(self, tdata, tlast):
        await self._offer(tdata, tlast)
        await self._release()

    async def send_packet(self, beats):
        for tdata, tlast in beats:
            if self.gap_rate and self.rng.random() < self.gap_rate:
                await self._idle(self.rng.randint(1, self.gap_max))
            await self._offer(tdata, tlast)
        await self._release()
