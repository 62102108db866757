# ----------------------------------------------------------------------------
# ovf_monitors.py: trigger, job and trial monitors
# ----------------------------------------------------------------------------
from cocotb.triggers import RisingEdge

from ovf_bfm_util import cycle, value


class TriggerMonitor:
    """Collects every trig_valid cycle with its payload and cycle number."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.events = []

    async def run(self):
        dut = self.dut
        while True:
            if not value(dut.trig_valid):
                await RisingEdge(dut.trig_valid)
            await RisingEdge(self.clock)
            while value(dut.trig_valid):
                self.events.append({
                    "cycle": cycle(), "beam": value(dut.trig_beam), "res": value(dut.trig_res),
                    "trial": value(dut.trig_trial), "width": value(dut.trig_width),
                    "snr": value(dut.trig_snr), "time": value(dut.trig_time)})
                await RisingEdge(self.clock)


class HandshakeMonitor:
    """Samples named signals of a valid/ready bus on every accepted beat.

    prefix is the hierarchy path of the bus, for example dut.dec_job; fields
    are the suffixes to record.
    """

    def __init__(self, dut, clock, prefix, fields):
        self.dut = dut
        self.clock = clock
        self.prefix = prefix
        self.valid = getattr(dut, prefix + "_valid")
        self.ready = getattr(dut, prefix + "_ready")
        self.signals = {name: getattr(dut, f"{prefix}_{name}") for name in fields}
        self.beats = []

    async def run(self):
        while True:
            if not value(self.valid):
                await RisingEdge(self.valid)
            await RisingEdge(self.clock)
            while value(self.valid):
                if value(self.ready):
                    self.beats.append({name: value(sig) for name, sig in self.signals.items()})
                await RisingEdge(self.clock)


class WriteMonitor:
    """Samples a write-only strobe bus (dec_jb_*) on every valid cycle."""

    def __init__(self, dut, clock, prefix, fields):
        self.clock = clock
        self.valid = getattr(dut, prefix + "_valid")
        self.signals = {name: getattr(dut, f"{prefix}_{name}") for name in fields}
        self.beats = []

    async def run(self):
        while True:
            if not value(self.valid):
                await RisingEdge(self.valid)
            await RisingEdge(self.clock)
            while value(self.valid):
                self.beats.append({name: value(sig) for name, sig in self.signals.items()})
                await RisingEdge(self.clock)
