# ----------------------------------------------------------------------------
# ovf_monitors.py: trigger, job and trial monitors
# ----------------------------------------------------------------------------
from cocotb.triggers import First, RisingEdge, Timer

from ovf_bfm_util import CLOCK_PS, cycle, value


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

    prefix is the name of the bus, for example dec_job; fields are the
    suffixes to record. Each beat also holds the cycle it was accepted in.
    """

    def __init__(self, dut, clock, prefix, fields):
        self.dut = dut
        self.clock = clock
        self.prefix = prefix
        self.valid = getattr(dut, prefix + "_valid")
        self.ready = getattr(dut, prefix + "_ready")
        self.signals = {name: getattr(dut, f"{prefix}_{name}") for name in fields}
        self.beats = []

    async def run(self, stop_cycle=None):
        while stop_cycle is None or cycle() < stop_cycle:
            if not value(self.valid):
                if stop_cycle is None:
                    await RisingEdge(self.valid)
                else:
                    await First(RisingEdge(self.valid),
                                Timer(max(1, stop_cycle - cycle()) * CLOCK_PS, unit="ps"))
                    continue
            await RisingEdge(self.clock)
            while value(self.valid):
                if value(self.ready):
                    beat = {name: value(sig) for name, sig in self.signals.items()}
                    beat["cycle"] = cycle()
                    self.beats.append(beat)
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
                beat = {name: value(sig) for name, sig in self.signals.items()}
                beat["cycle"] = cycle()
                self.beats.append(beat)
                await RisingEdge(self.clock)


class CrossingMonitor:
    """Trigger-threshold crossings and job end markers at the matched filter's output.

    The bound module ovf_mf_crossing_mon filters the bus in the simulator, so
    Python wakes only for a live trial at or above the deposited threshold and
    for an end marker. Each event holds its cycle.
    """

    FIELDS = ("mark", "beam", "res", "rnd", "trial", "snr", "epoch")

    def __init__(self, dut, clock):
        self.clock = clock
        self.unit = dut.u_mf_crossing_mon
        self.valid = self.unit.mon_valid
        self.signals = {name: getattr(self.unit, "mon_" + name) for name in self.FIELDS}
        self.events = []
        self.threshold = None
        self.running = False

    def set_threshold(self, threshold):
        """Lower the reporting threshold to threshold; it is never raised within a run."""
        if self.threshold is None or threshold < self.threshold:
            self.threshold = threshold
            self.unit.mon_threshold.value = threshold

    def live_beats(self):
        return value(self.unit.mon_live_beats)

    async def run(self):
        self.running = True
        while True:
            if not value(self.valid):
                await RisingEdge(self.valid)
            await RisingEdge(self.clock)
            while value(self.valid):
                event = {name: value(sig) for name, sig in self.signals.items()}
                event["cycle"] = cycle()
                self.events.append(event)
                await RisingEdge(self.clock)
