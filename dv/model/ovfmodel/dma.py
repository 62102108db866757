# ----------------------------------------------------------------------------
# dma.py: host-ring protocol model of the record writer
# ----------------------------------------------------------------------------
"""Host-ring protocol of the DMA, as a checker driven by observed events.

The testbench reports every record the clusterer closes, every burst
address sent, every write response and every register write that touches
the ring. The model says which slot each burst must use, what DMA_WR_IDX
must read and which records count as dropped. Records that the RTL's FIFO
drops for lack of room cannot be predicted without its timing, so the model
takes the order of issued bursts from the records it is told were issued.
``dropped`` counts the records of bursts whose response publishes nothing,
and ``drop`` adds a record that never got a burst.
"""
from collections import deque
from dataclasses import dataclass, field

OKAY = 0
IDX_MOD = 1 << 16
RECORD_BYTES = 32


@dataclass
class DmaModel:
    base: int = 0
    log2: int = 0
    enabled: bool = False
    rd_idx: int = 0
    wr_idx: int = 0
    issue: int = 0
    err: bool = False
    drain: int = 0
    outstanding: deque = field(default_factory=deque)   # (slot, record words, stale)
    published: list = field(default_factory=list)
    dropped: int = 0
    records_ok: int = 0
    axi_errors: int = 0

    @property
    def size(self):
        return 1 << self.log2

    def ring_full(self):
        return (self.issue - self.rd_idx) % IDX_MOD >= self.size

    def can_issue(self):
        return self.enabled and not self.err and self.drain == 0 and not self.ring_full()

    def address(self, slot):
        return self.base | RECORD_BYTES * (slot % self.size)

    def burst(self, words):
        """A burst address was sent for this record; return the address it must carry."""
        slot = self.issue
        self.outstanding.append((slot, list(words), False))
        self.issue = (self.issue + 1) % IDX_MOD
        return self.address(slot)

    def response(self, resp):
        """One write response, in order; return the slot it completes or None."""
        slot, words, stale = self.outstanding.popleft()
        if stale:
            # a burst outstanding at the clear was issued after the error
            self.drain -= 1
            self.dropped += 1
            if self.drain == 0:
                self.issue = self.wr_idx
            return None
        if self.err:
            self.dropped += 1
            return None
        if resp == OKAY:
            self.wr_idx = (self.wr_idx + 1) % IDX_MOD
            self.records_ok += 1
            self.published.append(words)
            return slot
        self.err = True
        self.axi_errors += 1
        self.dropped += 1
        return None

    def clear_error(self):
        """Software writes one to DMA_STATUS.ERR."""
        if not self.err:
            return
        self.err = False
        self.outstanding = deque((slot, words, True) for slot, words, _ in self.outstanding)
        self.drain = len(self.outstanding)
        if self.drain == 0:
            self.issue = self.wr_idx

    def drop(self):
        self.dropped += 1
