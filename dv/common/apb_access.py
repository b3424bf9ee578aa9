"""Timed APB access"""

from cocotb.triggers import FallingEdge, RisingEdge


class ApbProbe:
    """One APB access at a time, driven on the bus directly so that PSLVERR is returned, not
    raised, with the pclk cycles the access waited for PREADY. Never use it while the bench's
    ApbMaster of the same prefix has an access in flight."""

    def __init__(self, dut, prefix, limit=50000):
        self.pclk = dut.pclk
        self.psel = getattr(dut, f"{prefix}_psel")
        self.penable = getattr(dut, f"{prefix}_penable")
        self.pwrite = getattr(dut, f"{prefix}_pwrite")
        self.paddr = getattr(dut, f"{prefix}_paddr")
        self.pwdata = getattr(dut, f"{prefix}_pwdata")
        self.pstrb = getattr(dut, f"{prefix}_pstrb")
        self.pready = getattr(dut, f"{prefix}_pready")
        self.prdata = getattr(dut, f"{prefix}_prdata")
        self.pslverr = getattr(dut, f"{prefix}_pslverr")
        self.limit = limit

    async def access(self, addr, write=False, data=0):
        """Return (pslverr, read data, pclk cycles in the access phase), or raise when PREADY
        stays low for limit pclk cycles."""
        # Drive the setup phase
        self.psel.value = 1
        self.paddr.value = addr
        self.pwrite.value = int(write)
        self.pwdata.value = data if write else 0
        self.pstrb.value = 0xF
        self.penable.value = 0
        await RisingEdge(self.pclk)

        # Wait for PREADY, sampled between edges as the bench's master does
        self.penable.value = 1
        waited = 0
        while True:
            await FallingEdge(self.pclk)
            waited += 1
            if self.pready.value:
                break
            if waited >= self.limit:
                raise AssertionError(f"PREADY low for {waited} pclk cycles at {addr:#x}")
        error = int(self.pslverr.value)
        value = 0 if write else self.prdata.value.to_unsigned()
        await RisingEdge(self.pclk)
        self.idle()
        return error, value, waited

    def idle(self):
        """Return the bus to idle."""
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.pwdata.value = 0
        self.pstrb.value = 0

    async def read(self, addr):
        return await self.access(addr)

    async def write(self, addr, data):
        return await self.access(addr, write=True, data=data)
