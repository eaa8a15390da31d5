from cocotb.triggers import RisingEdge

from glg_env import TestFailure
from glg_model.cache import LINE_MISS, SECTOR_MISS
from glg_model.params import SCRATCH_BASE
from rsv_stim import rand_data

SECTORS_PER_CHUNK = 8
# DRAM-space requests allocate in the cache
ALLOCATE = 0b1111
NO_ALLOCATE = 0b0000


def cache_attr(addr):
    return ALLOCATE if addr < SCRATCH_BASE else NO_ALLOCATE


def load_id(addr):
    """DRAM space and scratchpad use different IDs, so misses do not hold back scratchpad responses."""
    return 0 if addr < SCRATCH_BASE else 1


class BeLoad:
    """Saturating best-effort traffic of one port: scratchpad and cached DRAM space.

    Each port reads a region it filled before the run and writes a region of
    its own, so every expected value is known when the request is issued.
    Scratchpad and DRAM-space requests are kept in flight up to their own
    limits, so slow misses do not starve the scratchpad lanes.
    """

    def __init__(self, env, port, read_addrs, write_addrs, scratch_depth=32, dram_depth=16):
        self.env = env
        self.port = env.be[port]
        self.read_addrs = read_addrs
        self.classes = []
        for depth, in_dram in ((scratch_depth, False), (dram_depth, True)):
            reads = [a for a in read_addrs if (a < SCRATCH_BASE) == in_dram]
            writes = [a for a in write_addrs if (a < SCRATCH_BASE) == in_dram]
            if reads or writes:
                self.classes.append((depth, reads, writes, []))
        self.running = False
        self.issued = 0
        self.rng = env.stream_rng("best effort", port)

    async def fill(self):
        for addr in self.read_addrs:
            self.port.write(addr, [rand_data(self.rng)], cache=cache_attr(addr))
        await self.env.drain(limit=20000)

    def _issue(self, reads, writes):
        rng = self.rng
        self.issued += 1
        if writes and (not reads or rng.random() < 0.5):
            addr = rng.choice(writes)
            strbs = [rng.getrandbits(32) | 1] if rng.random() < 0.3 else None
            return self.port.write(addr, [rand_data(rng)], strbs=strbs, txid=load_id(addr), cache=cache_attr(addr))
        addr = rng.choice(reads)
        return self.port.read(addr, length=0, txid=load_id(addr), cache=cache_attr(addr))

    async def run(self):
        self.running = True
        clk = self.env.dut.clk
        while self.running:
            for depth, reads, writes, pending in self.classes:
                pending[:] = [t for t in pending if not t.done.is_set()]
                while len(pending) < depth:
                    pending.append(self._issue(reads, writes))
            await RisingEdge(clk)

    def stop(self):
        self.running = False


def scratch_region(env, part, first, count):
    return [env.scratch(part, n) for n in range(first, first + count)]


def dram_region(env, first, count):
    """Sectors of count 2 KiB chunks of DRAM linear space, all in the same few cache sets.

    Chunk j x parts x sets / 16 holds lines of sets 0 to 15 of the slice of
    whichever channel it lands in (every set of the slice in the reduced build),
    so the regions of every port overflow the ways of those sets and keep
    misses, fills and write-backs going. The channel hash spreads the chunks
    over the channels.
    """
    stride = env.build.parts * env.build.sets // 16
    addrs = []
    for j in range(first, first + count):
        for s in range(0, 64, 64 // SECTORS_PER_CHUNK):
            addrs.append(j * stride * 2048 + 32 * s)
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


class DramActivity:
    """DRAM bus use and cache lookups of the load phase; a load that never reached DRAM is an error."""

    def __init__(self, env):
        self.env = env
        self.start = env.dram_data_cycles()
        self.lookups = len(env.model.lookups)

    def finish(self):
        env = self.env
        cycles = [b - a for a, b in zip(self.start, env.dram_data_cycles())]
        misses = sum(1 for r in env.model.lookups[self.lookups:] if r.outcome in (SECTOR_MISS, LINE_MISS))
        env.dut._log.info("DRAM data cycles per channel during the load %s, %d lookups, %d misses in the model",
                          cycles, len(env.model.lookups) - self.lookups, misses)
        if not all(cycles):
            env.errors.append("best-effort load left a DRAM channel idle: %s" % cycles)
        if not misses:
            env.errors.append("best-effort load missed nowhere in the model")


def latency_summary(env, ports):
    reads = [x for p in ports for x in env.timing[p].read_latencies]
    writes = [x for p in ports for x in env.timing[p].write_latencies]
    if not reads or not writes:
        raise TestFailure("no reserved responses measured")
    return len(reads), min(reads), max(reads), len(writes), min(writes), max(writes)
