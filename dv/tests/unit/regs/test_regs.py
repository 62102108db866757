# ----------------------------------------------------------------------------
# test_regs.py: control unit register, commit and counter tests
# ----------------------------------------------------------------------------
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

N_BEAM, N_CHAN, N_DM = 4, 64, 128
CHAN_W, DM_W = 6, 7
LEVELS = CHAN_W + 1
PLAN_DEPTH = 16 * N_DM
N_COUNTERS = 20
N_IRQ = 8
EPOCH_MOD = 16
MAX32 = 0xFFFFFFFF

# ============================================================================
# Register map, typed in from the interface specification
# ============================================================================
# name: (offset, type, reset, writable bits)
SHADOWED = {
    "BEAM_EN":       (0x10, 0x0,        (1 << N_BEAM) - 1),
    "RES_EN":        (0x14, 0x0,        0x1F),
    "NORM_CTRL":     (0x18, 0x00000608, 0xFFF),
    "NORM_VAR_MIN":  (0x1C, 0x00000100, 0xFFFFFF),
    "REQ_CTRL":      (0x20, 0x00010180, 0x1FFFF),
    "RFI_CTRL":      (0x24, 0x000060F7, 0xFFFF7),
    "RFI_SPEC":      (0x28, 0x00010660, 0xFFFF0FFF),
    "RFI_SK":        (0x2C, 0x18000000, MAX32),
    "MF_CTRL":       (0x30, 0x00400408, 0x0FFF0FFF),
    "MF_VAR_MIN":    (0x34, 0x00000100, MAX32),
    "THRESH":        (0x38, 0x08000600, MAX32),
    "CLUSTER_CTRL":  (0x3C, 0x00100820, 0xFFFFFF),
    "SPP":           (0x40, 0x00000001, MAX32),
    "TIME_EPOCH_LO": (0x44, 0x0,        MAX32),
    "TIME_EPOCH_HI": (0x48, 0x0,        MAX32),
}
CFG_PORT = {
    "BEAM_EN": "cfg_beam_en", "RES_EN": "cfg_res_en", "NORM_CTRL": "cfg_norm_ctrl",
    "NORM_VAR_MIN": "cfg_norm_var_min", "REQ_CTRL": "cfg_req_ctrl",
    "RFI_CTRL": "cfg_rfi_ctrl", "RFI_SPEC": "cfg_rfi_spec", "RFI_SK": "cfg_rfi_sk",
    "MF_CTRL": "cfg_mf_ctrl", "MF_VAR_MIN": "cfg_mf_var_min", "THRESH": "cfg_thresh",
    "CLUSTER_CTRL": "cfg_cluster_ctrl", "SPP": "cfg_spp",
}
ID, PARAMS, STATUS, COMMIT = 0x0, 0x4, 0x8, 0xC
IRQ_STATUS, IRQ_ENABLE, ERR_STATUS = 0x60, 0x64, 0x68
DMA_CTRL, DMA_BASE_LO, DMA_BASE_HI = 0x80, 0x84, 0x88
DMA_WR_IDX, DMA_RD_IDX, DMA_STATUS = 0x8C, 0x90, 0x94
CNT_BASE = 0x100
CNT_PLAN_ERR = 19
GO, PLAN_SWAP, MASK_SWAP = 1, 2, 4

# window: (base, words, win_wr_sel, plan bank)
WINDOWS = {
    "PLAN_HDR":  (0x800,   LEVELS + 1,          0, True),
    "CHAN_MASK": (0x1000,  N_BEAM * N_CHAN // 32, 1, False),
    "MF_SEED":   (0x8000,  N_DM,                2, True),
    "MF_FACTOR": (0x10000, N_DM * 16,           3, True),
    "PLAN":      (0x20000, 2 * PLAN_DEPTH,      4, True),
}
PARAMS_VALUE = N_BEAM | (CHAN_W << 8) | (DM_W << 16) | (5 << 24)


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.wait_states = set()
        self.win_writes = []
        self.err_clears = 0
        self.evt_plan = {}

    def idle_inputs(self):
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.ing_lost.value = 0
        dut.dma_wr_idx.value = 0
        dut.dma_err.value = 0
        dut.dma_drain.value = 0
        dut.clu_epoch.value = 0
        dut.evt.value = 0
        dut.irq_src.value = 0

    async def monitor(self):
        """Record window writes and DMA error clears, one per cycle."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.win_wr_valid.value):
                self.win_writes.append((int(dut.win_wr_sel.value), int(dut.win_wr_addr.value),
                                        int(dut.win_wr_data.value), int(dut.win_wr_bank.value)))
            if int(dut.reg_dma_err_clear.value):
                self.err_clears += 1

    async def transfer(self, address, write, data=0, strobe=0xF, during=None):
        """One APB transfer; during(phase) is called at the start of every cycle."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.paddr.value = address
        dut.pwrite.value = int(write)
        dut.pwdata.value = data
        dut.pstrb.value = strobe if write else 0
        dut.psel.value = 1
        dut.penable.value = 0
        if during:
            during("setup")
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        waits = 0
        phase = "access"
        while True:
            if during:
                during(phase)
            await ReadOnly()
            if int(dut.pready.value):
                result = int(dut.prdata.value), int(dut.pslverr.value)
                break
            waits += 1
            assert waits <= 2, f"more than two wait states at {address:#x}"
            await RisingEdge(dut.clk)
            phase = "wait"
        self.wait_states.add(waits)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        if during:
            during("after")
        return result

    async def write(self, address, data, strobe=0xF, error=False, during=None):
        _, got = await self.transfer(address, True, data, strobe, during)
        assert got == int(error), f"write {address:#x}: PSLVERR {got}, expected {int(error)}"

    async def read(self, address, error=False):
        value, got = await self.transfer(address, False)
        assert got == int(error), f"read {address:#x}: PSLVERR {got}, expected {int(error)}"
        return value

    async def pulse(self, signal, bit, cycles=1):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            signal.value = 1 << bit
        await RisingEdge(self.dut.clk)
        signal.value = 0

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.pready.value) == 0, "pready high in reset"
            assert int(dut.irq.value) == 0, "irq high in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut)
    await bench.reset()
    cocotb.start_soon(bench.monitor())
    return bench


def cfg_value(dut, name):
    return int(getattr(dut, CFG_PORT[name]).value)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value."""
    bench = await start(dut)
    assert await bench.read(ID) == 0x4F465242
    assert await bench.read(PARAMS) == PARAMS_VALUE
    assert await bench.read(STATUS) == 0
    assert await bench.read(COMMIT) == 0
    for name, (offset, reset, _) in SHADOWED.items():
        assert await bench.read(offset) == reset, name
        if name in CFG_PORT:
            assert cfg_value(dut, name) == reset, f"pending {name}"
    assert int(dut.cfg_time_epoch.value) == 0
    assert int(dut.cfg_epoch.value) == 0
    for offset in (IRQ_STATUS, IRQ_ENABLE, ERR_STATUS, DMA_CTRL, DMA_BASE_LO, DMA_BASE_HI,
                   DMA_WR_IDX, DMA_RD_IDX, DMA_STATUS):
        assert await bench.read(offset) == 0, f"{offset:#x}"
    for index in range(N_COUNTERS):
        assert await bench.read(CNT_BASE + 4 * index) == 0
    for base, words, _, _ in WINDOWS.values():
        assert await bench.read(base) == 0
        assert await bench.read(base + 4 * (words - 1)) == 0
    assert bench.wait_states <= {1, 2}


@cocotb.test()
async def test_access_types(dut):
    """Read/write masks, byte strobes, RO and WO behaviour of every register."""
    bench = await start(dut)
    rng = random.Random(3)
    for name, (offset, reset, mask) in SHADOWED.items():
        value = rng.randrange(1 << 32)
        await bench.write(offset, value)
        assert await bench.read(offset) == value & mask, name
        await bench.write(offset, MAX32)
        assert await bench.read(offset) == mask, name
        await bench.write(offset, 0, strobe=0b0101)
        assert await bench.read(offset) == mask & 0xFF00FF00, f"{name} byte strobes"
        if name in CFG_PORT:
            assert cfg_value(dut, name) == reset, f"{name} reached the pending copy uncommitted"
    for offset, value in ((ID, 0x4F465242), (PARAMS, PARAMS_VALUE), (STATUS, 0)):
        await bench.write(offset, 0x12345678, error=True)
        assert await bench.read(offset) == value
    dut.dma_wr_idx.value = 0xBEEF
    await bench.write(DMA_WR_IDX, 0, error=True)
    assert await bench.read(DMA_WR_IDX) == 0xBEEF
    await bench.write(COMMIT, 0)
    assert await bench.read(COMMIT) == 0
    assert int(dut.cfg_epoch.value) == 0, "COMMIT without GO committed"
    await bench.write(DMA_CTRL, 0x00000300)
    await bench.write(DMA_CTRL, 0xFFFFFF01, strobe=0b0001)
    assert await bench.read(DMA_CTRL) == 0x301, "DMA_CTRL bytes outside the strobe changed"
    await bench.write(DMA_CTRL, MAX32)
    assert await bench.read(DMA_CTRL) == 0xF01
    assert int(dut.reg_dma_ctrl.value) == 0xF01
    await bench.write(DMA_BASE_LO, 0x89ABC000)
    await bench.write(DMA_BASE_HI, 0x01234567)
    assert int(dut.reg_dma_base.value) == 0x0123456789ABC000
    await bench.write(DMA_BASE_HI, 0xFF, strobe=0b0001)
    assert await bench.read(DMA_BASE_HI) == 0x012345FF
    await bench.write(DMA_RD_IDX, 0xFFFF1234)
    assert await bench.read(DMA_RD_IDX) == 0x1234
    assert int(dut.reg_dma_rd_idx.value) == 0x1234
    await bench.write(IRQ_ENABLE, MAX32)
    assert await bench.read(IRQ_ENABLE) == 0xFF
    await bench.write(IRQ_ENABLE, 0x5A)
    assert await bench.read(IRQ_ENABLE) == 0x5A
    await bench.write(DMA_BASE_LO, 0xFFFFFFA5)
    assert await bench.read(IRQ_ENABLE) == 0x5A, "IRQ_ENABLE taken from another register's write"
    await bench.write(DMA_BASE_LO, 0x89ABC000)
    dut.dma_err.value = 1
    dut.dma_drain.value = 1
    assert await bench.read(DMA_STATUS) == 0x3
    await bench.write(DMA_STATUS, 0x2)
    assert bench.err_clears == 0, "DMA error clear without a one in ERR"
    await bench.write(DMA_STATUS, 0x1)
    await RisingEdge(dut.clk)
    assert bench.err_clears == 1, "DMA error clear is not one pulse"
    dut.ing_lost.value = 0b1010
    assert await bench.read(STATUS) == 0b1010 << 8


@cocotb.test()
async def test_pslverr(dut):
    """Unmapped, unaligned, out-of-window and read-only accesses fail and change nothing."""
    bench = await start(dut)
    holes = [0x4C, 0x50, 0x5C, 0x6C, 0x7C, 0x98, 0xFC, CNT_BASE + 4 * N_COUNTERS, 0x1FC, 0x200,
             0x7FC, 0x12, 0x0FFFE]
    for base, words, _, _ in WINDOWS.values():
        holes.append(base + 4 * words)
        holes.append(base + 2)
    holes.append(0x3FFFC)
    for offset in holes:
        await bench.read(offset, error=True)
        await bench.write(offset, MAX32, error=True)
    assert bench.win_writes == [], "a failed window access reached the window bus"
    for base, _, _, _ in WINDOWS.values():
        await bench.write(base, 1, strobe=0x3, error=True)
    assert bench.win_writes == [], "a partial window write reached the window bus"
    assert await bench.read(0x10) == 0


@cocotb.test()
async def test_windows(dut):
    """First and last word of every window, with select, index and bank."""
    bench = await start(dut)
    expected = []
    for name, (base, words, sel, plan) in WINDOWS.items():
        for index in (0, 1, words - 1):
            data = (sel << 28) | index
            await bench.write(base + 4 * index, data)
            expected.append((sel, index, data, 1))
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert bench.win_writes == expected


@cocotb.test()
async def test_commit(dut):
    """Pending copies, epoch, second commit, locked windows and bank toggles."""
    bench = await start(dut)
    await bench.write(IRQ_ENABLE, 1)
    await bench.write(0x10, 0x5)
    await bench.write(0x38, 0x0A000700)
    await bench.write(0x44, 0x11111111)
    await bench.write(0x48, 0x22222222)
    await bench.write(COMMIT, GO | PLAN_SWAP)
    assert int(dut.cfg_epoch.value) == 1
    assert int(dut.cfg_plan_bank.value) == 1 and int(dut.cfg_mask_bank.value) == 0
    assert cfg_value(dut, "BEAM_EN") == 0x5
    assert cfg_value(dut, "THRESH") == 0x0A000700
    assert int(dut.cfg_time_epoch.value) == 0x2222222211111111
    assert await bench.read(STATUS) == 0x1 | 0x2 | (1 << 4)

    # Shadows are free at once and the pending copy holds.
    await bench.write(0x38, 0x01000100)
    assert await bench.read(0x38) == 0x01000100
    assert cfg_value(dut, "THRESH") == 0x0A000700

    # Second commit fails and changes nothing.
    await bench.write(COMMIT, GO | MASK_SWAP, error=True)
    assert int(dut.cfg_epoch.value) == 1 and int(dut.cfg_mask_bank.value) == 0
    assert cfg_value(dut, "THRESH") == 0x0A000700

    # Plan windows locked, mask window open into its inactive copy.
    for name in ("PLAN_HDR", "MF_SEED", "MF_FACTOR", "PLAN"):
        await bench.write(WINDOWS[name][0], 7, error=True)
    assert bench.win_writes == []
    await bench.write(WINDOWS["CHAN_MASK"][0], 9)
    await RisingEdge(dut.clk)
    assert bench.win_writes == [(1, 0, 9, 1)]
    assert int(dut.irq.value) == 0

    # The marker passes the clusterer.
    dut.clu_epoch.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    assert await bench.read(STATUS) == 0x2 | (1 << 4)
    assert await bench.read(IRQ_STATUS) == 1
    assert int(dut.irq.value) == 1
    await bench.write(IRQ_STATUS, 1)
    assert await bench.read(IRQ_STATUS) == 0 and int(dut.irq.value) == 0

    bench.win_writes.clear()
    await bench.write(WINDOWS["PLAN"][0] + 4, 0x55)
    await RisingEdge(dut.clk)
    assert bench.win_writes == [(4, 1, 0x55, 0)], "plan write not in the inactive copy"

    # Mask swap, with the new threshold.
    await bench.write(COMMIT, GO | MASK_SWAP)
    assert int(dut.cfg_epoch.value) == 2 and int(dut.cfg_mask_bank.value) == 1
    assert cfg_value(dut, "THRESH") == 0x01000100
    await bench.write(WINDOWS["CHAN_MASK"][0], 1, error=True)
    bench.win_writes.clear()
    await bench.write(WINDOWS["MF_SEED"][0], 3)
    await RisingEdge(dut.clk)
    assert bench.win_writes == [(2, 0, 3, 0)]
    dut.clu_epoch.value = 2
    for _ in range(2):
        await RisingEdge(dut.clk)
    await bench.write(WINDOWS["CHAN_MASK"][0], 1)

    # Epoch wraps after sixteen commits.
    for number in range(3, 3 + 16):
        await bench.write(COMMIT, GO)
        assert int(dut.cfg_epoch.value) == number % EPOCH_MOD
        dut.clu_epoch.value = number % EPOCH_MOD
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
    assert await bench.read(STATUS) & 1 == 0


@cocotb.test()
async def test_commit_no_beam(dut):
    """A commit with every beam disabled takes effect and completes at its marker."""
    bench = await start(dut)
    await bench.write(0x10, 0x3)
    await bench.write(COMMIT, GO)
    dut.clu_epoch.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    assert await bench.read(STATUS) & 1 == 0

    await bench.write(0x10, 0x0)
    await bench.write(COMMIT, GO | PLAN_SWAP)
    assert int(dut.cfg_epoch.value) == 2 and int(dut.cfg_plan_bank.value) == 1
    assert cfg_value(dut, "BEAM_EN") == 0
    assert await bench.read(STATUS) & 1 == 1
    dut.clu_epoch.value = 2
    for _ in range(3):
        await RisingEdge(dut.clk)
    assert await bench.read(STATUS) & 1 == 0


@cocotb.test()
async def test_counters(dut):
    """Counting, saturation, and a clear in the cycle of an increment."""
    bench = await start(dut)
    for index in range(N_COUNTERS):
        for _ in range(index % 3 + 1):
            await bench.pulse(dut.evt, index)
    for index in range(N_COUNTERS):
        assert await bench.read(CNT_BASE + 4 * index) == index % 3 + 1

    # Saturation: counter 5 is deposited near the top through VPI, since
    # 2^32 events cannot be simulated. The RTL carries no hook for it.
    await RisingEdge(dut.clk)
    vector = int(dut.counter.value)
    vector &= ~(MAX32 << (5 * 32))
    vector |= (MAX32 - 3) << (5 * 32)
    dut.counter.value = vector
    await bench.pulse(dut.evt, 5, cycles=10)
    assert await bench.read(CNT_BASE + 20) == MAX32
    await bench.pulse(dut.evt, 5, cycles=3)
    assert await bench.read(CNT_BASE + 20) == MAX32

    # Clear with an increment in the write's access cycle.
    def one_in_access(phase):
        dut.evt.value = (1 << 5) if phase == "access" else 0

    await bench.write(CNT_BASE + 20, 0, during=one_in_access)
    assert await bench.read(CNT_BASE + 20) == 1

    # Clear with events in every cycle of the transfer: none after the clear is lost.
    def every_cycle(phase):
        dut.evt.value = 0 if phase == "after" else (1 << 7)

    await bench.write(CNT_BASE + 28, 0xFFFF, strobe=0, during=every_cycle)
    assert await bench.read(CNT_BASE + 28) == 2, "events at and after the clear"
    await bench.write(CNT_BASE + 28, 0)
    assert await bench.read(CNT_BASE + 28) == 0

    # ERR_STATUS.PLAN follows the plan error event.
    await bench.pulse(dut.evt, CNT_PLAN_ERR)
    assert await bench.read(ERR_STATUS) == 1
    assert await bench.read(CNT_BASE + 4 * CNT_PLAN_ERR) == CNT_PLAN_ERR % 3 + 2


@cocotb.test()
async def test_w1c_race(dut):
    """A source firing in the cycle of its W1C keeps the bit set."""
    bench = await start(dut)
    await bench.write(IRQ_ENABLE, 0xFE)
    for bit in range(1, N_IRQ):
        await bench.pulse(dut.irq_src, bit)
    assert await bench.read(IRQ_STATUS) == 0xFE
    assert int(dut.irq.value) == 1

    def fire_in_access(phase):
        dut.irq_src.value = (1 << 3) if phase == "access" else 0

    await bench.write(IRQ_STATUS, 0xFF, during=fire_in_access)
    assert await bench.read(IRQ_STATUS) == 0x08
    await bench.write(IRQ_STATUS, 0x08)
    assert await bench.read(IRQ_STATUS) == 0
    assert int(dut.irq.value) == 0

    # Latched but disabled sources keep irq low.
    await bench.write(IRQ_ENABLE, 0x0F)
    await bench.pulse(dut.irq_src, 6)
    assert int(dut.irq.value) == 0
    await bench.write(IRQ_ENABLE, 0x40)
    assert int(dut.irq.value) == 1
    await bench.write(IRQ_STATUS, 0x40)

    def plan_error_in_access(phase):
        dut.evt.value = (1 << CNT_PLAN_ERR) if phase == "access" else 0

    await bench.pulse(dut.evt, CNT_PLAN_ERR)
    await bench.write(ERR_STATUS, 1, during=plan_error_in_access)
    assert await bench.read(ERR_STATUS) == 1
    await bench.write(ERR_STATUS, 1)
    assert await bench.read(ERR_STATUS) == 0


@cocotb.test()
async def test_reset_mid_transfer(dut):
    """Reset in an access phase changes nothing; an access right after reset works."""
    bench = await start(dut)
    dut.paddr.value = 0x3C
    dut.pwrite.value = 1
    dut.pwdata.value = 0x123456
    dut.pstrb.value = 0xF
    dut.psel.value = 1
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.pready.value) == 0
    for _ in range(2):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.pready.value) == 0
    await RisingEdge(dut.clk)
    bench.idle_inputs()
    # Setup phase in the first cycle after reset.
    dut.rst_n.value = 1
    dut.paddr.value = 0x3C
    dut.psel.value = 1
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await ReadOnly()
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.pready.value) == 1 and int(dut.pslverr.value) == 0
    assert int(dut.prdata.value) == 0x00100820, "the write cut by reset took effect"
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    await bench.write(0x3C, 0x77)
    assert await bench.read(0x3C) == 0x77


@cocotb.test()
async def test_setup_in_reset(dut):
    """Setup phase in the last reset cycle, access in the first cycle after reset."""
    bench = await start(dut)
    await bench.write(0x38, 0x0A0B0C0D)
    await bench.pulse(dut.evt, 6, cycles=3)
    dut.rst_n.value = 0
    bench.idle_inputs()
    for _ in range(3):
        await RisingEdge(dut.clk)
    # The shadow and the counter are back at their reset values.
    dut.paddr.value = CNT_BASE + 4 * 6
    dut.pwrite.value = 0
    dut.psel.value = 1
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.penable.value = 1
    dut.evt.value = 1 << 6
    await ReadOnly()
    assert int(dut.pready.value) == 0, "no wait state in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.evt.value = 0
    await ReadOnly()
    assert int(dut.pready.value) == 1 and int(dut.pslverr.value) == 0
    assert int(dut.prdata.value) == 0, "read after reset returned a counter value from before it"
    await RisingEdge(dut.clk)
    # Back-to-back: the next setup phase follows the completed access at once.
    dut.paddr.value = 0x38
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.pready.value) == 1 and int(dut.pslverr.value) == 0
    assert int(dut.prdata.value) == 0x08000600, "THRESH kept its value through reset"
    await RisingEdge(dut.clk)
    dut.paddr.value = CNT_BASE + 4 * 6
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.prdata.value) == 1, "the event in the access cycle was not counted"
    await RisingEdge(dut.clk)
    dut.paddr.value = 0x4C
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.pslverr.value) == 1, "an unmapped address read back to back did not fail"
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    assert await bench.read(0x38) == 0x08000600


@cocotb.test()
async def test_access_without_setup(dut):
    """An access phase with no setup phase before it takes a second wait state."""
    bench = await start(dut)
    await bench.write(0x38, 0x11223344)

    async def bare_access(address, write, data=0):
        await RisingEdge(dut.clk)
        dut.paddr.value = address
        dut.pwrite.value = int(write)
        dut.pwdata.value = data
        dut.pstrb.value = 0xF if write else 0
        dut.psel.value = 1
        dut.penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if int(dut.pready.value):
                break
            waits += 1
            assert waits <= 2, f"more than two wait states at {address:#x}"
            await RisingEdge(dut.clk)
        result = int(dut.prdata.value), int(dut.pslverr.value)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        return waits, result

    waits, (data, error) = await bare_access(0x38, False)
    assert (waits, data, error) == (2, 0x11223344, 0), f"read: {waits} waits, {data:#x}, {error}"
    waits, (_, error) = await bare_access(0x64, True, 0x5A)
    assert (waits, error) == (2, 0), f"write: {waits} waits, PSLVERR {error}"
    waits, (_, error) = await bare_access(0x4C, False)
    assert (waits, error) == (2, 1), f"unmapped read: {waits} waits, PSLVERR {error}"
    bench.wait_states.clear()
    assert await bench.read(0x64) == 0x5A
    assert await bench.read(0x38) == 0x11223344
    assert bench.wait_states == {1}, "a transfer with a setup phase took a second wait state"


# ============================================================================
# pytest entry
# ============================================================================
def test_regs():
    from ovf_build import TEST_SIZE as SIZE, run_cocotb
    run_cocotb(
        toplevel="ovf_regs",
        filelists=["rtl/regs/regs.f"],
        test_module="test_regs",
        build_name="regs",
        parameters=SIZE,
        extra_sources=[HERE.parents[2] / "sva" / "ovf_regs_chk.sv",
                       HERE.parents[2] / "sva" / "ovf_chk_arm.sv"],
        test_dir=HERE,
    )
