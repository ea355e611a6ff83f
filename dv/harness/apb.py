"""APB4 manager driver for the top-level testbench."""

import random

from cocotb.triggers import FallingEdge, Lock, RisingEdge


class ApbError(Exception):
    pass


class ApbDriver:
    """Drives psel/penable/paddr/pwrite/pwdata/pstrb/pprot and waits for pready.

    A call may start right after the edge that releases rst_n, so the setup
    phase is the first clock out of reset. A transfer caught by a reset keeps
    waiting and completes after it, and clocks in reset do not count towards
    the timeout. We sample pready at the falling edge, which keeps the result
    independent of when the simulator updates flops.
    """

    def __init__(self, dut, timeout=64, seed=1):
        self.dut = dut
        self.clk = dut.clk
        self.timeout = timeout
        self.rng = random.Random(seed)
        self.lock = Lock()
        self.idle()

    def idle(self):
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = self.rng.getrandbits(1)
        dut.paddr.value = self.rng.getrandbits(len(dut.paddr))
        dut.pwdata.value = self.rng.getrandbits(32)
        dut.pstrb.value = self.rng.getrandbits(4)
        dut.pprot.value = self.rng.getrandbits(3)

    async def _transfer(self, addr, write, data, strb, prot):
        dut = self.dut
        async with self.lock:
            dut.psel.value = 1
            dut.penable.value = 0
            dut.paddr.value = addr
            dut.pwrite.value = int(write)
            dut.pwdata.value = data if write else self.rng.getrandbits(32)
            dut.pstrb.value = strb if write else 0
            dut.pprot.value = prot
            await RisingEdge(self.clk)
            dut.penable.value = 1
            waited = 0
            while True:
                await FallingEdge(self.clk)
                ready = dut.pready.value
                if not dut.rst_n.value.is_resolvable or int(dut.rst_n.value) == 0:
                    if not ready.is_resolvable or int(ready):
                        self.idle()
                        raise ApbError(f"pready is {ready} in reset, in a transfer to {addr:#06x}")
                    await RisingEdge(self.clk)
                    continue
                if not ready.is_resolvable:
                    self.idle()
                    raise ApbError(f"pready is {ready} in the access phase to {addr:#06x}")
                if int(ready):
                    error = dut.pslverr.value
                    rdata = dut.prdata.value
                    if not error.is_resolvable or (not write and not rdata.is_resolvable):
                        self.idle()
                        raise ApbError(f"unknown pslverr or prdata from {addr:#06x}")
                    await RisingEdge(self.clk)
                    self.idle()
                    return (0 if write else int(rdata)), bool(int(error))
                waited += 1
                if waited >= self.timeout:
                    self.idle()
                    raise ApbError(f"no pready within {self.timeout} clocks at {addr:#06x}")
                await RisingEdge(self.clk)

    async def write(self, addr, data, strb=0xF, prot=0):
        """Write one word and return pslverr."""
        _, error = await self._transfer(addr, True, data, strb, prot)
        return error

    async def read(self, addr, prot=0):
        """Read one word and return (data, pslverr)."""
        return await self._transfer(addr, False, 0, 0, prot)
