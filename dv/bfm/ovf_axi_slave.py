# ----------------------------------------------------------------------------
# ovf_axi_slave.py: AXI4 write slave with host memory and backpressure
# ----------------------------------------------------------------------------
import random
from collections import deque

from cocotb.triggers import First, RisingEdge, Timer

from ovf_bfm_util import CLOCK_PS, cycle, value

OKAY = 0
SLVERR = 2


class AxiWriteSlave:
    """Write-only AXI4 slave over a dictionary of 64-bit host words.

    AWREADY, WREADY and BVALID are random with the given probabilities, and
    each response waits a random delay. error_for(burst_index) returns the
    BRESP of a burst (OKAY by default). Python wakes on the clock only while
    a burst is in progress or a response is owed.
    """

    def __init__(self, dut, clock, seed=1, aw_rate=1.0, w_rate=1.0, b_rate=1.0,
                 b_delay=(0, 0), error_for=None):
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

    async def run(self):
        dut = self.dut
        while True:
            if not self.busy():
                dut.m_axi_awready.value = 0
                dut.m_axi_wready.value = 0
                await First(RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_wvalid))
            elif self._only_waiting():
                # sleep through a response delay instead of waking on every edge
                dut.m_axi_awready.value = 0
                dut.m_axi_wready.value = 0
                dut.m_axi_bvalid.value = 0
                before = cycle()
                await First(Timer(self.pending[0][0] * CLOCK_PS, unit="ps"),
                            RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_wvalid))
                for entry in self.pending:
                    entry[0] -= cycle() - before
                continue
            dut.m_axi_awready.value = int(self.rng.random() < self.aw_rate)
            dut.m_axi_wready.value = int(self.rng.random() < self.w_rate)
            offer_b = bool(self.pending) and self.pending[0][0] <= 0 and \
                self.rng.random() < self.b_rate
            dut.m_axi_bvalid.value = int(offer_b)
            if offer_b:
                dut.m_axi_bresp.value = self.pending[0][1]
            await RisingEdge(self.clock)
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
                dut.m_axi_bvalid.value = 0
            for entry in self.pending:
                entry[0] -= 1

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
            self.pending.append([self.rng.randint(*self.b_delay), bresp])

    def read_record(self, address):
        return [self.memory.get(address + 8 * i) for i in range(4)]
