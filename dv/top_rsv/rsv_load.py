from cocotb.triggers import RisingEdge

from glg_env import TestFailure
from rsv_stim import rand_data

DRAM_BURST_SECTORS = 8


class BeLoad:
    """Saturating best-effort traffic of one port: scratchpad and non-allocating DRAM space.

    Each port reads a region it filled before the run and writes a region of
    its own, so every expected value is known when the request is issued.
    """

    def __init__(self, env, port, read_addrs, write_addrs, outstanding=24):
        self.env = env
        self.port = env.be[port]
        self.read_addrs = read_addrs
        self.write_addrs = write_addrs
        self.outstanding = outstanding
        self.running = False
        self.issued = 0
        self.rng = env.rng

    async def fill(self):
        for addr in self.read_addrs:
            self.port.write(addr, [rand_data(self.rng)], cache=0)
        await self.env.drain(limit=20000)

    def _issue(self):
        rng = self.rng
        if rng.random() < 0.5:
            addr = rng.choice(self.read_addrs)
            self.port.read(addr, length=0, cache=0)
        else:
            addr = rng.choice(self.write_addrs)
            if rng.random() < 0.3:
                strb = rng.getrandbits(32) | 1
                self.port.write(addr, [rand_data(rng)], strbs=[strb], cache=0)
            else:
                self.port.write(addr, [rand_data(rng)], cache=0)
        self.issued += 1

    async def run(self):
        self.running = True
        clk = self.env.dut.clk
        while self.running:
            while self.port.outstanding < self.outstanding:
                self._issue()
            await RisingEdge(clk)

    def stop(self):
        self.running = False


def scratch_region(env, part, first, count):
    return [env.scratch(part, n) for n in range(first, first + count)]


def dram_region(env, first_chunk, count):
    # 2 KiB chunks rotate over the channels, so consecutive chunks spread the load
    addrs = []
    for chunk in range(first_chunk, first_chunk + count):
        for s in range(0, 64, 64 // DRAM_BURST_SECTORS):
            addrs.append(chunk * 2048 + 32 * s)
    return addrs


async def reserved_stream(env, port, part, read_first, write_first, span, sectors, rng):
    """Streaming INCR read and write bursts of random length through two regions, kept queued ahead."""
    d = env.drivers[port]
    t = env.timing[port]
    read_left = write_left = sectors
    read_at = write_at = 0
    clk = env.dut.clk
    while read_left or write_left:
        if read_left and len(t.ar_queue) < 4:
            beats = min(read_left, rng.randint(8, 64), span - read_at)
            d.read(env.scratch(part, read_first + read_at), length=beats - 1)
            read_left -= beats
            read_at = (read_at + beats) % span
        if write_left and len(t.aw_queue) + len(t.w_pending) < 4:
            beats = min(write_left, rng.randint(8, 64), span - write_at)
            d.write(env.scratch(part, write_first + write_at), [rand_data(rng) for _ in range(beats)])
            write_left -= beats
            write_at = (write_at + beats) % span
        await RisingEdge(clk)


def latency_summary(env, ports):
    reads = [x for p in ports for x in env.timing[p].read_latencies]
    writes = [x for p in ports for x in env.timing[p].write_latencies]
    if not reads or not writes:
        raise TestFailure("no reserved responses measured")
    return len(reads), min(reads), max(reads), len(writes), min(writes), max(writes)
