from cocotb.triggers import ReadOnly, RisingEdge


class ApbError(Exception):
    pass


class ApbMaster:
    """APB requester on one npl_top instance of the wrapper (signal suffix _a or _b)."""

    def __init__(self, dut, side, clock, timeout_cycles=64):
        self.dut = dut
        self.clock = clock
        self.psel = getattr(dut, f"psel_{side}")
        self.penable = getattr(dut, f"penable_{side}")
        self.pwrite = getattr(dut, f"pwrite_{side}")
        self.paddr = getattr(dut, f"paddr_{side}")
        self.pwdata = getattr(dut, f"pwdata_{side}")
        self.prdata = getattr(dut, f"prdata_{side}")
        self.pready = getattr(dut, f"pready_{side}")
        self.pslverr = getattr(dut, f"pslverr_{side}")
        self.timeout_cycles = timeout_cycles
        self.idle()

    def idle(self):
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0

    async def transfer(self, address, data=None, aligned=True):
        """One transfer starting at the next rising edge. Returns (read data, slave error)."""
        if aligned:
            await RisingEdge(self.clock)
        self.psel.value = 1
        self.penable.value = 0
        self.pwrite.value = int(data is not None)
        self.paddr.value = address
        self.pwdata.value = 0 if data is None else data & 0xFFFFFFFF
        await RisingEdge(self.clock)
        self.penable.value = 1
        for _ in range(self.timeout_cycles):
            await ReadOnly()
            if self.pready.value.is_resolvable and int(self.pready.value):
                rdata = int(self.prdata.value) if self.prdata.value.is_resolvable else None
                error = bool(int(self.pslverr.value)) if self.pslverr.value.is_resolvable else None
                await RisingEdge(self.clock)
                self.idle()
                return rdata, error
            await RisingEdge(self.clock)
        self.idle()
        raise ApbError(f"no pready within {self.timeout_cycles} cycles at 0x{address:04x}")

    async def write(self, address, data, expect_error=False):
        _, error = await self.transfer(address, data)
        if error != expect_error:
            raise ApbError(f"write 0x{address:04x}: pslverr {error}, expected {expect_error}")

    async def read(self, address, expect_error=False):
        data, error = await self.transfer(address)
        if error != expect_error:
            raise ApbError(f"read 0x{address:04x}: pslverr {error}, expected {expect_error}")
        if data is None:
            raise ApbError(f"read 0x{address:04x}: prdata unknown")
        return data
