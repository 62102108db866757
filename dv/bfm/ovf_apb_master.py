# ----------------------------------------------------------------------------
# ovf_apb_master.py: APB4 master
# ----------------------------------------------------------------------------
from cocotb.triggers import FallingEdge, Lock, RisingEdge

from ovf_bfm_util import value


class ApbError(Exception):
    pass


class ApbMaster:
    """APB4 transfers; each returns PSLVERR so tests can check it."""

    def __init__(self, dut, clock, timeout=16):
        self.dut = dut
        self.clock = clock
        self.timeout = timeout
        self.lock = Lock()
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def _transfer(self, address, write, data=0, strobe=0xF):
        async with self.lock:
            dut = self.dut

            # The setup phase is driven from a falling edge. Started in the time step of a
            # rising edge, it would be applied after that edge together with PENABLE.
            await FallingEdge(self.clock)
            dut.paddr.value = address
            dut.pwrite.value = int(write)
            dut.pwdata.value = data if write else 0
            dut.pstrb.value = strobe if write else 0
            dut.psel.value = 1
            dut.penable.value = 0
            await RisingEdge(self.clock)
            dut.penable.value = 1
            for _ in range(self.timeout):
                await RisingEdge(self.clock)
                if value(dut.pready):
                    break
            else:
                raise ApbError(f"no PREADY for address {address:#x}")
            read_data = value(dut.prdata) if not write else 0
            error = value(dut.pslverr)
            dut.psel.value = 0
            dut.penable.value = 0
            return read_data, error

    async def write(self, address, data, strobe=0xF, expect_error=False):
        _, error = await self._transfer(address, True, data, strobe)
        if error != int(expect_error):
            raise ApbError(f"write {address:#x}: PSLVERR {error}, expected {int(expect_error)}")
        return error

    async def read(self, address, expect_error=False):
        data, error = await self._transfer(address, False)
        if error != int(expect_error):
            raise ApbError(f"read {address:#x}: PSLVERR {error}, expected {int(expect_error)}")
        return data

    async def write_list(self, writes):
        for address, data in writes:
            await self.write(address, data)
