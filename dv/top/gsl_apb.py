from dataclasses import dataclass

from cocotb.triggers import ReadOnly, RisingEdge

# pready is expected in the second access cycle
WAIT_STATES = 1


@dataclass
class ApbResult:
    data: int
    slverr: int
    waits: int


class ApbPort:
    """APB4 requester driven pin by pin, so the access cycle and the wait states can be checked."""

    def __init__(self, dut, prefix, clk, limit=16):
        self.clk = clk
        self.limit = limit
        self.psel = getattr(dut, f"{prefix}_psel")
        self.penable = getattr(dut, f"{prefix}_penable")
        self.pwrite = getattr(dut, f"{prefix}_pwrite")
        self.paddr = getattr(dut, f"{prefix}_paddr")
        self.pwdata = getattr(dut, f"{prefix}_pwdata")
        self.pstrb = getattr(dut, f"{prefix}_pstrb")
        self.pprot = getattr(dut, f"{prefix}_pprot")
        self.prdata = getattr(dut, f"{prefix}_prdata")
        self.pready = getattr(dut, f"{prefix}_pready")
        self.pslverr = getattr(dut, f"{prefix}_pslverr")
        self.errors = []
        self.accesses = 0

    def idle(self):
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.pstrb.value = 0

    async def access(self, addr, write=False, data=0, strobe=0xF, aligned=True):
        """One transfer. With aligned, the caller is already just past a rising edge and the
        setup phase starts in this cycle."""
        if not aligned:
            await RisingEdge(self.clk)
        self.psel.value = 1
        self.penable.value = 0
        self.pwrite.value = int(write)
        self.paddr.value = addr
        self.pwdata.value = data if write else 0
        self.pstrb.value = strobe if write else 0
        self.pprot.value = 0
        await RisingEdge(self.clk)
        self.penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            ready = self.pready.value
            if ready.is_resolvable and int(ready):
                result = ApbResult(int(self.prdata.value) if not write else 0, int(self.pslverr.value), waits)
                break
            waits += 1
            if waits > self.limit:
                raise AssertionError(f"APB {addr:#x}: no pready within {self.limit} access cycles")
            await RisingEdge(self.clk)
        await RisingEdge(self.clk)
        self.idle()
        self.accesses += 1
        if waits != WAIT_STATES:
            self.errors.append(f"APB {'write' if write else 'read'} {addr:#x}: pready after {waits} wait "
                               f"states, expected {WAIT_STATES}")
        return result

    async def read(self, addr, aligned=True):
        return await self.access(addr, aligned=aligned)

    async def write(self, addr, data, strobe=0xF, aligned=True):
        return await self.access(addr, write=True, data=data, strobe=strobe, aligned=aligned)
