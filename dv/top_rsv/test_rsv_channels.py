import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from glg_env import TestFailure
from glg_model import CubeLayout, PartitionMode
from glg_model.cache import LINE_MISS
from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE, SLICES
from rsv_env import RsvEnv
from rsv_stim import one_slot_table, rand_data
from test_rsv_top import check_quiet, clear_counters, report_bubbles, setup

RESERVED = (0,)
WRITERS = (1, 2, 3)
ALLOCATE = 0b1111
PART = 0
# two array accesses per sector and one rotating slot reserved leave three of four array sectors a cycle
ARRAY_BOUND = 1.5


async def reserved_reads(env, port, part, span, stop, rng):
    """Read bursts of 8 to 64 sectors through the first span sectors of a partition, kept queued
    ahead until stop is set. One rotating slot carries one sector a cycle, reads and writes
    together, so the port only reads."""
    timing, driver = env.timing[port], env.drivers[port]
    at = 0
    while not stop:
        if len(timing.ar_queue) < 4:
            beats = min(rng.randint(8, 64), span - at)
            driver.read(env.scratch(part, at), length=beats - 1)
            at = (at + beats) % span
        await RisingEdge(env.dut.clk)


def tile_cube():
    """One chirp of 64 range sectors a tile, so each tile is one 2 KiB chunk in one channel."""
    return CubeLayout(bins=512, chirps=64, chans=1, elem=4, r0=0, rn=16, c0=0, cn=4, v0=0, vn=1, base_row=0,
                      dram_base=0, tile_r_log2=6, tile_c_log2=0, tile_v_log2=0)


class WriteBeats:
    """W handshakes of the writer ports and DRAM data cycles, cumulative, cycle by cycle."""

    def __init__(self, env, ports):
        self.env = env
        self.wvalid = [getattr(env.dut, "s%d_axi_wvalid" % p) for p in ports]
        self.wready = [getattr(env.dut, "s%d_axi_wready" % p) for p in ports]
        self.beats = 0
        self.marks = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            await RisingEdge(self.env.dut.clk)
            await ReadOnly()
            self.beats += sum(int(v.value) & int(r.value) for v, r in zip(self.wvalid, self.wready))

    async def until(self, beats):
        while self.beats < beats:
            await RisingEdge(self.env.dut.clk)
        return self.env.cycle, self.beats, self.env.dram_data_cycles()


@cocotb.test()
async def alloc_writes_beside_reserved(dut):
    """allocating DRAM cube writes into both slices of a partition beside a reserved port that owns one rotating slot: the DRAM-space rate against the array bound, every reserved latency exact"""
    env = RsvEnv(dut, RESERVED, seed=511)
    cube = tile_cube()
    mode = PartitionMode(split=8, cube=cube, cpu_mask=0xFF00, acc_mask=0)
    await setup(env, {PART: one_slot_table(RESERVED)}, modes={PART: mode}, reserved=RESERVED)
    b, model = env.build, env.model

    # the tiles of the partition's two channels, dealt to the writers in turn, written twice
    tiles = []
    for c in range(cube.chirps):
        addr = DRAM_CUBE_BASE + 4 * PART * CUBE_WINDOW + cube.encode(0, 0, c, 0)
        chans = {model.decode(0, addr + 32 * k).chan for k in (0, 63)}
        if len(chans) != 1:
            raise TestFailure("tile of chirp %d spans channels %s" % (c, chans))
        if chans.pop() // SLICES == PART:
            tiles.append(addr)
    chans = {model.decode(0, a).chan for a in tiles}
    if chans != {SLICES * PART + s for s in range(SLICES)}:
        raise TestFailure("the tiles reach channels %s" % chans)
    passes = 2
    total = passes * 64 * len(tiles)

    # reserved reads of rows written before, with latencies measured over the allocating writes only
    for n in range(0, 128, 64):
        env.drivers[0].write(env.scratch(PART, n), [rand_data(env.rng) for _ in range(64)])
    await env.drain()
    await clear_counters(env, RESERVED)
    for t in env.timing.values():
        t.read_latencies.clear()
        t.write_latencies.clear()
    stop = []
    reserved = cocotb.start_soon(reserved_reads(env, 0, PART, 128, stop, env.stream_rng("reserved", 0)))

    lookups = len(model.lookups)
    beats = WriteBeats(env, WRITERS)
    rng = env.stream_rng("writers")
    for n, addr in enumerate(tiles * passes):
        port = env.be[WRITERS[n % len(WRITERS)]]
        port.write(addr, [rand_data(rng) for _ in range(64)], cache=ALLOCATE, txid=n % 4)
    # the cache of the partition holds 512 sectors, so the window starts once it has been filled twice
    start = await beats.until(1024)
    end = await beats.until(total - 512)
    beats.running = False
    stop.append(True)
    await reserved
    await env.drain(limit=60000)
    while not all(t.idle() for t in env.timing.values()):
        await env.clocks(1)

    cycles = end[0] - start[0]
    rate = (end[1] - start[1]) / cycles
    bus = [(e - s) / cycles for s, e in zip(start[2], end[2])][SLICES * PART:SLICES * (PART + 1)]
    written = [r for r in model.lookups[lookups:] if r.chan // SLICES == PART]
    victims = sum(1 for r in written if r.outcome == LINE_MISS and r.writebacks)
    latencies = env.timing[0].read_latencies
    if not latencies:
        raise TestFailure("no reserved read measured")
    env.dut._log.info("make -C dv/top_rsv, alloc_writes_beside_reserved: %d allocating write sectors into "
                      "partition %d, %d cycles measured: %.3f sectors a cycle, %.1f%% of its two channels (array "
                      "bound 75%%), DRAM data-bus use %s; %d lookups with dirty victims in the model; reserved reads "
                      "%d (latency %d to %d)", total, PART, cycles, rate, 50 * rate,
                      ", ".join("channel %d %.1f%%" % (SLICES * PART + s, 100 * u) for s, u in enumerate(bus)),
                      victims, len(latencies), min(latencies), max(latencies))
    if {min(latencies), max(latencies)} != {16}:
        env.errors.append("reserved read latency %d to %d, exactly 16 expected" % (min(latencies), max(latencies)))
    # a port can take up to 64 W beats ahead of the array, so the window allows that many per writer
    if rate > ARRAY_BOUND + 64 * len(WRITERS) / cycles:
        env.errors.append("%.3f sectors a cycle, above the array bound of %.1f" % (rate, ARRAY_BOUND))
    if not victims:
        env.errors.append("no write evicted a dirty line in the model")
    await check_quiet(env, RESERVED, "beside allocating writes")
    report_bubbles(env, RESERVED, "beside allocating writes")

    # a quarter of the tiles read back through the cache
    for n, addr in enumerate(tiles[::4]):
        env.be[WRITERS[0]].read(addr, length=63, cache=ALLOCATE, txid=n % 4)
    await env.drain(limit=60000)
    await env.check_dram()
    env.check()
