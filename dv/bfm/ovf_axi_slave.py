# ----------------------------------------------------------------------------
# ovf_axi_slave.py: AXI4 write slave with host memory and backpressure
# ----------------------------------------------------------------------------
import random
from collections import deque

from cocotb.triggers import FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from ovf_bfm_util import CLOCK_PS, cycle, value

OKAY = 0
SLVERR = 2


class AxiWriteSlave:
    """Write-only AXI4 slave over a dictionary of 64-bit host words.

    AWREADY, WREADY and BVALID are random with the given probabilities, and
    each response waits a random delay. error_for(burst_index) returns the
    BRESP of a burst (OKAY by default). Python wakes on the clock only while
    a burst is in progress or a response is owed.

    Once offered, BVALID stays high with its BID and BRESP until BREADY, as
    AXI requires of every valid.

    stalls maps "aw", "w" and "b" to (start probability per cycle, longest
    stall in cycles): each channel then also holds its ready or valid low for
    stretches of its own, drawn from a generator separate from the default
    one. b_long is (probability, (shortest, longest)) of a long response
    delay.
    check_handshakes records in protocol_errors any AWVALID or WVALID that
    drops or changes its payload before its ready, a missing or early WLAST
    and a fixed AW field other than the specified one.
    """

    def __init__(self, dut, clock, seed=1, aw_rate=1.0, w_rate=1.0, b_rate=1.0,
                 b_delay=(0, 0), error_for=None, stalls=None, b_long=None,
                 check_handshakes=False):
        self.dut = dut
        self.clock = clock
        self.rng = random.Random(seed)
        self.aw_rate, self.w_rate, self.b_rate = aw_rate, w_rate, b_rate
        self.b_delay = b_delay
        self.error_for = error_for or (lambda index: OKAY)
        self.memory = {}
        self.addresses = deque()
        self.bursts = []            # (address, words, bresp) in response order
        self.pending = deque()      # [ready cycle countdown, bresp]
        self.burst_count = 0
        self.protocol_errors = []
        self.aw_events = []         # (cycle, address) of every accepted address
        self.b_events = []          # (cycle, bresp) of every accepted response
        self.words = []
        self.data_bursts = deque()  # data bursts that arrived ahead of their address
        self.stalls = stalls
        self.b_long = b_long
        self.stall_rng = random.Random(seed * 7919 + 17)
        self.stall_left = {"aw": 0, "w": 0, "b": 0}
        self.b_offered = False
        self.check_handshakes = check_handshakes
        self.aw_held = None
        self.w_held = None
        self.w_beats = 0
        self.stalled_cycles = {"aw": 0, "w": 0, "b": 0}
        self.valid_waits = {"aw": 0, "w": 0}
        self.aw_offers = []         # first cycle of each AWVALID, with check_handshakes
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_bresp.value = 0
        dut.m_axi_bid.value = 0

    def busy(self):
        return bool(self.addresses or self.data_bursts or self.pending
                    or value(self.dut.m_axi_awvalid)
                    or value(self.dut.m_axi_wvalid))

    def _only_waiting(self):
        """Only responses are owed, and the first is not due for a while."""
        return (not self.addresses and not self.data_bursts and not self.words
                and self.pending and self.pending[0][0] > 1
                and not value(self.dut.m_axi_awvalid) and not value(self.dut.m_axi_wvalid))

    def reset(self):
        """The interconnect is reset with the block: bursts in flight are forgotten."""
        self.addresses.clear()
        self.data_bursts.clear()
        self.pending.clear()
        self.words = []
        self.dut.m_axi_bvalid.value = 0
        self.b_offered = False
        self.aw_held = None
        self.w_held = None
        self.w_beats = 0

    async def run(self):
        dut = self.dut
        while True:
            # Every cycle's readies and response are driven from the falling edge before
            # the rising edge that samples them. Driven from a timer that ends on a
            # rising edge, they would be applied at that edge, a cycle early.
            await FallingEdge(self.clock)
            if not self.busy():
                self._drive(0, 0, False)
                await First(RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_wvalid))
                continue
            if self._only_waiting():
                # sleep through a response delay instead of waking on every edge
                self._drive(0, 0, False)
                start = get_sim_time("ps")
                await First(Timer(self.pending[0][0] * CLOCK_PS - CLOCK_PS // 2, unit="ps"),
                            RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_wvalid))
                await FallingEdge(self.clock)
                passed = round((get_sim_time("ps") - start) / CLOCK_PS)
                for entry in self.pending:
                    entry[0] -= passed
            if self.stalls is None:
                aw_ready = self.rng.random() < self.aw_rate
                w_ready = self.rng.random() < self.w_rate
                # Draw even while a response is held, so that the AW and W
                # sequences do not depend on BREADY.
                draw_b = bool(self.pending) and self.pending[0][0] <= 0 and \
                    self.rng.random() < self.b_rate
                offer_b = self.b_offered or draw_b
            else:
                aw_ready = self._ready("aw", self.aw_rate)
                w_ready = self._ready("w", self.w_rate)
                offer_b = self.b_offered or (bool(self.pending) and self.pending[0][0] <= 0
                                             and self._ready("b", self.b_rate))
            self.b_offered = offer_b
            self._drive(aw_ready, w_ready, offer_b)

            await RisingEdge(self.clock)
            if self.check_handshakes:
                self._check_handshakes()
            if value(dut.m_axi_awvalid) and value(dut.m_axi_awready):
                self._check_aw()
                self.addresses.append(value(dut.m_axi_awaddr))
                self.aw_events.append((cycle(), value(dut.m_axi_awaddr)))
                self._pair()
            if value(dut.m_axi_wvalid) and value(dut.m_axi_wready):
                self.words.append(value(dut.m_axi_wdata))
                if value(dut.m_axi_wstrb) != 0xFF:
                    self.protocol_errors.append("WSTRB not all ones")
                if value(dut.m_axi_wlast):
                    if len(self.words) != 4:
                        self.protocol_errors.append(f"burst of {len(self.words)} beats")
                    self._complete(self.words)
                    self.words = []
            if offer_b and value(dut.m_axi_bready) and self.pending:
                self.b_events.append((cycle(), self.pending[0][1]))
                self.pending.popleft()
                self.b_offered = False
            for entry in self.pending:
                entry[0] -= 1

    def _drive(self, aw_ready, w_ready, offer_b):
        dut = self.dut
        dut.m_axi_awready.value = int(aw_ready)
        dut.m_axi_wready.value = int(w_ready)
        dut.m_axi_bvalid.value = int(offer_b)
        if offer_b:
            dut.m_axi_bresp.value = self.pending[0][1]

    def _ready(self, channel, rate):
        """Ready (or BVALID) of one channel under its own random stalls."""
        if self.stall_left[channel] > 0:
            self.stall_left[channel] -= 1
            self.stalled_cycles[channel] += 1
            return False
        start, longest = self.stalls.get(channel, (0.0, 0))
        if start and self.stall_rng.random() < start:
            self.stall_left[channel] = self.stall_rng.randint(1, longest) - 1
            self.stalled_cycles[channel] += 1
            return False
        return self.stall_rng.random() < rate

    def _check_handshakes(self):
        """Valid held until ready with a stable payload, WLAST on the fourth beat only."""
        dut = self.dut
        aw_valid, aw_ready = value(dut.m_axi_awvalid), value(dut.m_axi_awready)
        w_valid, w_ready = value(dut.m_axi_wvalid), value(dut.m_axi_wready)
        now = cycle()
        if aw_valid and self.aw_held is None:
            self.aw_offers.append(now)
        if self.aw_held is not None:
            if not aw_valid:
                self.protocol_errors.append(f"cycle {now}: AWVALID dropped before AWREADY")
            elif self._aw_payload() != self.aw_held:
                self.protocol_errors.append(f"cycle {now}: AW payload changed while stalled")
        self.aw_held = self._aw_payload() if aw_valid and not aw_ready else None
        self.valid_waits["aw"] += int(self.aw_held is not None)
        if aw_valid and aw_ready:
            fixed = (value(dut.m_axi_awlock), value(dut.m_axi_awcache),
                     value(dut.m_axi_awprot), value(dut.m_axi_awqos))
            if fixed != (0, 0b0011, 0, 0):
                self.protocol_errors.append(f"cycle {now}: AW lock, cache, prot, qos {fixed}")
        if self.w_held is not None:
            if not w_valid:
                self.protocol_errors.append(f"cycle {now}: WVALID dropped before WREADY")
            elif self._w_payload() != self.w_held:
                self.protocol_errors.append(f"cycle {now}: W payload changed while stalled")
        self.w_held = self._w_payload() if w_valid and not w_ready else None
        self.valid_waits["w"] += int(self.w_held is not None)
        if w_valid and w_ready:
            self.w_beats += 1
            last = value(dut.m_axi_wlast)
            if last != (self.w_beats == 4):
                self.protocol_errors.append(f"cycle {now}: WLAST {last} on beat {self.w_beats}")
            if last or self.w_beats == 4:
                self.w_beats = 0

    def _aw_payload(self):
        dut = self.dut
        return tuple(value(s) for s in (dut.m_axi_awaddr, dut.m_axi_awlen, dut.m_axi_awsize,
                                        dut.m_axi_awburst, dut.m_axi_awid, dut.m_axi_awlock,
                                        dut.m_axi_awcache, dut.m_axi_awprot, dut.m_axi_awqos))

    def _w_payload(self):
        dut = self.dut
        return (value(dut.m_axi_wdata), value(dut.m_axi_wstrb), value(dut.m_axi_wlast))

    def _check_aw(self):
        dut = self.dut
        fields = (value(dut.m_axi_awlen), value(dut.m_axi_awsize), value(dut.m_axi_awburst),
                  value(dut.m_axi_awid))
        if fields != (3, 3, 1, 0):
            self.protocol_errors.append(f"AW fields {fields}")

    def _complete(self, words):
        """Pair a finished data burst with its address; AXI4 lets data come first."""
        self.data_bursts.append(list(words))
        self._pair()

    def _pair(self):
        while self.addresses and self.data_bursts:
            address = self.addresses.popleft()
            data = self.data_bursts.popleft()
            bresp = self.error_for(self.burst_count)
            self.burst_count += 1
            if bresp == OKAY:
                for index, word in enumerate(data):
                    self.memory[address + 8 * index] = word
            self.bursts.append((address, data, bresp))
            delay = self.rng.randint(*self.b_delay)
            if self.b_long is not None and self.stall_rng.random() < self.b_long[0]:
                delay = self.stall_rng.randint(*self.b_long[1])
            self.pending.append([delay, bresp])

    def read_record(self, address):
        return [self.memory.get(address + 8 * i) for i in range(4)]
