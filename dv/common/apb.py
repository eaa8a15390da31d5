"""APB4 requester for cocotb testbenches."""

from cocotb.triggers import ReadOnly, RisingEdge

APB_SIGNALS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "prdata", "pready", "pslverr")


class ApbError(Exception):
    pass


class ApbMaster:
    """Drives one transfer at a time: a setup cycle, then access cycles until PREADY.

    Transfers are serialized by a lock, so several coroutines may share one master.
    """

    def __init__(self, dut, clk, prefix="", timeout=64):
        self.clk = clk
        self.timeout = timeout
        self.sig = {name: getattr(dut, prefix + name) for name in APB_SIGNALS}
        self.busy = False
        self.idle()

    def idle(self):
        self.sig["psel"].value = 0
        self.sig["penable"].value = 0
        self.sig["pwrite"].value = 0
        self.sig["paddr"].value = 0
        self.sig["pwdata"].value = 0
        self.sig["pstrb"].value = 0

    async def _lock(self):
        while self.busy:
            await RisingEdge(self.clk)
        self.busy = True

    async def transfer(self, write, addr, data=0, strb=0xF, on_setup=None, on_access=None, now=False):
        """One transfer; returns (prdata, pslverr).

        The hooks run in the setup and first access cycle. With now set, the caller has just seen a
        rising edge and the setup cycle starts at once.
        """
        await self._lock()
        try:
            if not now:
                await RisingEdge(self.clk)
            self.sig["psel"].value = 1
            self.sig["penable"].value = 0
            self.sig["pwrite"].value = int(write)
            self.sig["paddr"].value = addr
            self.sig["pwdata"].value = data if write else 0
            self.sig["pstrb"].value = strb if write else 0
            if on_setup is not None:
                on_setup()
            await RisingEdge(self.clk)
            self.sig["penable"].value = 1
            if on_access is not None:
                on_access()
            for _ in range(self.timeout):
                await ReadOnly()
                if int(self.sig["pready"].value):
                    rdata = int(self.sig["prdata"].value)
                    err = int(self.sig["pslverr"].value)
                    await RisingEdge(self.clk)
                    self.idle()
                    return rdata, err
                await RisingEdge(self.clk)
            raise ApbError(f"no PREADY within {self.timeout} cycles at 0x{addr:04x}")
        finally:
            self.busy = False

    async def write(self, addr, data, strb=0xF, **hooks):
        _, err = await self.transfer(True, addr, data, strb, **hooks)
        return err

    async def read(self, addr, **hooks):
        return await self.transfer(False, addr, **hooks)

    async def write_ok(self, addr, data, strb=0xF):
        if await self.write(addr, data, strb):
            raise ApbError(f"PSLVERR on write of 0x{data:08x} to 0x{addr:04x}")

    async def read_ok(self, addr):
        data, err = await self.read(addr)
        if err:
            raise ApbError(f"PSLVERR on read of 0x{addr:04x}")
        return data
