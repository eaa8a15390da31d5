from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from glg_model import PartitionMode, bfp, burst_beats
from glg_model.cube import CubeLayout
from test_port import (AMAP, DECERR, FIXED, INCR, NUM_PARTS, OKAY, SLVERR, WRAP, PortBench,
                       cube_fields, read, request_channel, sp_addr, wait_all)

DRAM_CUBE_BASE = 0x30_0000_0000
CUBE_WINDOW = 1 << 30
ORDERS = {"range": 0, "chirp": 1, "channel": 2}
SHAPES = {"8x8x1": (3, 3, 0), "1x8x8": (0, 3, 3), "2x4x8": (1, 2, 3), "4x4x4": (2, 2, 2)}



class Cube:
    def __init__(self, shape="8x8x1", elem=4, compress=True, bins=128, chirps=64, chans=8,
                 dram_base=0x10_0000):
        tr, tc, tv = SHAPES[shape]
        self.compress = compress
        self.layout = CubeLayout(bins=bins, chirps=chirps, chans=chans, elem=elem,
                                 dram_base=dram_base, tile_r_log2=tr, tile_c_log2=tc,
                                 tile_v_log2=tv, compress=compress)

    def fields(self):
        return cube_fields(self.layout, self.compress)

    def block(self, r, c, v):
        """DRAM linear address and half of a compressed block, from the tile and its offset."""
        lay = self.layout
        tr, tc, tv = lay.tile_r_log2, lay.tile_c_log2, lay.tile_v_log2
        tiles_r = lay.range_sectors >> tr
        tiles_v = -(-lay.chans // (1 << tv))
        tile = ((c >> tc) * tiles_v + (v >> tv)) * tiles_r + (r >> tr)
        u = ((((c % (1 << tc)) << tv) + v % (1 << tv)) << tr) + r % (1 << tr)
        return lay.dram_base + tile * 1024 + (u >> 1) * 32, u & 1


def cube_addr(part, order, cube, r, c, v):
    window = DRAM_CUBE_BASE + (part * 4 + ORDERS[order]) * CUBE_WINDOW
    return window + cube.layout.encode(ORDERS[order], r, c, v)


def random_cube_addr(rng, part, order, cube):
    lay = cube.layout
    return cube_addr(part, order, cube, rng.randrange(lay.range_sectors), rng.randrange(lay.chirps),
                     rng.randrange(lay.chans))


class Loc:
    """Expected decode of one beat: a partition sector, and the half of a compressed block."""

    def __init__(self, key, comp=False, half=0, elem8=False):
        self.key = key
        self.comp = comp
        self.half = half
        self.elem8 = elem8


class CompBeat:
    def __init__(self, addr, loc):
        self.addr = addr
        self.loc = loc
        self.group = None
        self.paired = False
        self.rsp_cycle = None


class CompBurst:
    def __init__(self, txn_id, addr, length, size, burst, cache, locate):
        self.id = txn_id
        self.addr = addr
        self.len = length
        self.size = size
        self.burst = burst
        self.cache = cache
        self.seq = 0
        self.beats = [CompBeat(b.addr, locate(b.addr)) for b in
                      burst_beats(addr, length, size, burst)]
        self.groups = group_beats(self.beats)


def group_beats(beats):
    """Sector requests of a burst: beats paired in order from the first, singles otherwise."""
    groups = []
    i = 0
    while i < len(beats):
        a = beats[i]
        if a.loc is None:
            i += 1
            continue
        b = beats[i + 1] if i + 1 < len(beats) else None
        if (a.loc.comp and b is not None and b.loc is not None and b.loc.comp
                and a.loc.key == b.loc.key and a.loc.half != b.loc.half):
            groups.append([i, i + 1])
            a.paired = b.paired = True
            i += 2
        else:
            groups.append([i])
            i += 1
    return groups


class CompBench(PortBench):
    """Read-only bench whose partition model knows compressed DRAM cubes and per-half poison."""

    def __init__(self, dut, seed, **kwargs):
        super().__init__(dut, seed, **kwargs)
        self.cubes = [Cube(compress=False)] * NUM_PARTS
        self.poison = {}
        self.poison_rate = 0.0

    async def start(self):
        await super().start()
        self.configure(self.cubes[0])

    def configure(self, cube):
        self.cubes = [cube] * NUM_PARTS
        self.drive_cube(cube.layout, cube.compress)

    def reset_state(self):
        super().reset_state()
        self.rd_groups = deque()
        self.sector_reqs = 0
        self.pair_reqs = 0
        self.latency = []
        self.poison_seen = set()

    def locate(self, addr):
        modes = [PartitionMode(split=s, cube=c.layout) for s, c in zip(self.split, self.cubes)]
        index = (addr - DRAM_CUBE_BASE) // CUBE_WINDOW
        if 0 <= index < NUM_PARTS * 4 and self.cubes[index >> 2].compress:
            cube = self.cubes[index >> 2]
            coords = cube.layout.decode(index & 3, (addr - DRAM_CUBE_BASE) % CUBE_WINDOW) \
                if index & 3 != 3 else None
            if coords is None:
                return None
            linear, half = cube.block(*coords)
            target = AMAP.dram_linear(linear)
            model = AMAP.decode(addr, modes)
            mine = (target.part, target.dsec, half) if target.ok else None
            theirs = (model.part, model.dsec, model.half) if model.ok and model.comp else None
            if mine != theirs:
                self.fail(f"0x{addr:x}: block at {mine}, the model has {theirs}")
            if not target.ok:
                return None
            return Loc((0, target.part, target.dsec), True, half, cube.layout.elem == 8)
        target = AMAP.decode(addr, modes)
        if not target.ok:
            return None
        if target.dram:
            return Loc((0, target.part, target.dsec))
        return Loc((1, target.part, target.row, target.quad))

    def sector_poison(self, key):
        if key not in self.poison:
            self.poison[key] = self.rng.randrange(1, 4) if self.rng.random() < self.poison_rate \
                else 0
        return self.poison[key]

    def sample(self):
        dut = self.dut
        if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            burst = CompBurst(int(dut.s_axi_arid.value), int(dut.s_axi_araddr.value),
                              int(dut.s_axi_arlen.value), int(dut.s_axi_arsize.value),
                              int(dut.s_axi_arburst.value), int(dut.s_axi_arcache.value),
                              self.locate)
            self.accept_read(burst)
            for beat in burst.beats:
                if beat.loc is None:
                    self.evt_expect.append((1, 0, beat.addr))
            for group in burst.groups:
                self.rd_groups.append((burst, group))
        if int(dut.s_axi_awvalid.value) or int(dut.s_axi_wvalid.value):
            self.fail("write traffic in a read-only bench")
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            self.r_beat_seen()
        if int(dut.rd_req_valid.value) and int(dut.rd_req_ready.value):
            self.read_request()
        self.sample_events()
        self.rd_bytes_seen += int(dut.rd_bytes.value)
        self.max_rd_out = max(self.max_rd_out, len(self.rd_tags))

    def read_request(self):
        dut = self.dut
        tag = int(dut.rd_req_tag.value)
        self.req_count[0] += 1
        self.req_cycles.append(self.cycle)
        self.sector_reqs += 1
        if not self.rd_groups:
            self.fail("unexpected read sector")
            return
        burst, group = self.rd_groups.popleft()
        key = burst.beats[group[0]].loc.key
        dram = int(dut.rd_req_dram.value)
        part = int(dut.rd_req_part.value)
        if key[0] == 0:
            channel = request_channel(part, int(dut.rd_req_slice.value))
            got = (0, channel, int(dut.rd_req_dsec.value)) if dram else None
        else:
            got = (1, part, int(dut.rd_req_row.value), int(dut.rd_req_quad.value)) \
                if not dram else None
        if got != key:
            self.fail(f"sector of beats {group} of 0x{burst.addr:x} went to {got}, "
                      f"expected {key}")
        if int(dut.rd_req_alloc.value) != int((burst.cache >> 2) != 0):
            self.fail("read alloc bit wrong")
        if tag in self.rd_tags:
            self.fail(f"read tag {tag} reused while in flight")
        self.rd_tags.add(tag)
        if len(group) == 2:
            self.pair_reqs += 1
        data = self.sector(key)
        err = self.rng.random() < self.err_rate
        poison = self.sector_poison(key)
        for i in group:
            burst.beats[i].group = (data, err, poison)
            if self.expected(burst.beats[i])[0] == SLVERR:
                self.evt_expect.append((0, 1, burst.beats[i].addr))
        self.schedule(("r", tag, err, poison, data, [burst.beats[i] for i in group]), burst.id)

    def drive(self):
        dut = self.dut
        dut.rd_req_ready.value = int(self.rng.random() < self.req_ready_rate)
        dut.wr_req_ready.value = 0
        dut.rrsp_valid.value = 0
        dut.wrsp_valid.value = 0
        if self.hold:
            return
        due = [p for p in self.pending_rsp if p[0] <= self.cycle]
        if due:
            entry = self.rng.choice(due)
            _, tag, err, poison, data, beats = entry[1]
            dut.rrsp_valid.value = 1
            dut.rrsp_tag.value = tag
            dut.rrsp_err.value = int(err)
            dut.rrsp_poison.value = poison
            dut.rrsp_data.value = data
            for beat in beats:
                beat.rsp_cycle = self.cycle
            self.rd_tags.discard(tag)
            self.pending_rsp.remove(entry)

    def expected(self, beat):
        """RRESP, RUSER[0] and R data of a beat, from the specification and the model's codec."""
        if beat.loc is None:
            return DECERR, 0, 0
        data, err, poison = beat.group
        if beat.loc.comp:
            hit = poison >> beat.loc.half & 1
            if hit:
                return SLVERR, 1, 0
            half = (data >> (128 * beat.loc.half) & ((1 << 128) - 1)).to_bytes(16, "little")
            block = int.from_bytes(bfp.decode(half, beat.loc.elem8), "little")
            return (SLVERR if err else OKAY), 0, block
        hit = int(poison != 0)
        return (SLVERR if err or hit else OKAY), hit, data

    def check_r_beat(self, beat, rid):
        dut = self.dut
        if beat.loc is not None and beat.group is None:
            self.fail(f"R beat of 0x{beat.addr:x} returned before its sector was read")
        else:
            want = self.expected(beat)
            got = (int(dut.s_axi_rresp.value), int(dut.s_axi_ruser.value),
                   int(dut.s_axi_rdata.value))
            if got != want:
                self.fail(f"R beat {self.r_beat} 0x{beat.addr:x} id {rid}: resp {got[0]} user "
                          f"{got[1]}, expected {want[0]} {want[1]}, data match {got[2] == want[2]}")
            if beat.rsp_cycle is not None:
                self.latency.append((beat, self.cycle - beat.rsp_cycle))
            if beat.loc is not None:
                kind = ("pair" if beat.paired else "single") if beat.loc.comp else "plain"
                self.poison_seen.add((kind, beat.group[2]))

    def outstanding(self):
        return any(self.rd_by_id.values()) or self.rd_groups or self.pending_rsp

    def inflight_count(self):
        return int(self.dut.dut.u_inflight.count.value) & 0xFFFF

    def finish(self, check_events=True):
        if int(self.dut.inflight.value) != 0:
            self.fail(f"in-flight count {self.inflight_count()} after the drain")
        super().finish(check_events)


setup = CompBench.started


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_comp_incr_sweeps(dut):
    """INCR bursts of 1 to 16 beats at even and odd sectors, every tile shape, element size and
    window order: one request per pair or single beat, and every beat its decoded half."""
    bench = await setup(dut, 21)
    bench.backpressure(valid_gap=0.1, ready_gap=0.2)
    rng = bench.rng
    total_reqs = 0
    total_pairs = 0
    for shape in SHAPES:
        for elem in (4, 8):
            cube = Cube(shape, elem)
            bench.configure(cube)
            await ClockCycles(dut.clk, 2)
            start_reqs = bench.sector_reqs
            start_pairs = bench.pair_reqs
            want_reqs = 0
            want_pairs = 0
            events = []
            n = 0
            for order in ORDERS:
                for beats in range(1, 17):
                    for parity in (0, 1):
                        lay = cube.layout
                        r = rng.randrange(lay.range_sectors // 2) * 2
                        c = rng.randrange(lay.chirps // 2) * 2
                        v = rng.randrange(lay.chans // 2) * 2
                        if order == "range":
                            r = (r + parity) % lay.range_sectors
                        elif order == "chirp":
                            c = (c + parity) % lay.chirps
                        else:
                            v = (v + parity) % lay.chans
                        addr = cube_addr(0, order, cube, r, c, v)
                        burst = CompBurst(0, addr, beats - 1, 5, INCR, 0, bench.locate)
                        want_reqs += len(burst.groups)
                        want_pairs += sum(len(g) == 2 for g in burst.groups)
                        events.append(read(bench, addr, beats, arid=n % 4))
                        n += 1
            await wait_all(events)
            await bench.drain()
            reqs = bench.sector_reqs - start_reqs
            pairs = bench.pair_reqs - start_pairs
            dut._log.info("%s, %d-byte elements: %d sector requests, %d pairs", shape, elem, reqs,
                          pairs)
            assert reqs == want_reqs, f"{shape} {elem}: {reqs} requests, expected {want_reqs}"
            assert pairs == want_pairs
            total_reqs += reqs
            total_pairs += pairs
    assert total_pairs > 0 and total_reqs > total_pairs
    bench.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_comp_narrow(dut):
    """Narrow INCR, WRAP and FIXED bursts with unaligned starts: beats in one sector never
    pair, the last of one sector and the first of the next can."""
    bench = await setup(dut, 22)
    bench.backpressure(valid_gap=0.1, ready_gap=0.2)
    rng = bench.rng
    for shape, elem in (("8x8x1", 4), ("1x8x8", 8), ("4x4x4", 4)):
        cube = Cube(shape, elem)
        bench.configure(cube)
        await ClockCycles(dut.clk, 2)
        events = []
        start_pairs = bench.pair_reqs
        for size in range(5):
            for kind in (INCR, WRAP, FIXED):
                lengths = (2, 4, 8, 16) if kind == WRAP else (1, 3, 16, 33, 64)
                for beats in lengths:
                    addr = random_cube_addr(rng, 1, rng.choice(list(ORDERS)), cube)
                    addr += rng.randrange(32)
                    if kind == WRAP:
                        addr &= ~((1 << size) - 1)
                    events.append(read(bench, addr, beats, size, kind, arid=size))
        await wait_all(events)
        await bench.drain()
        dut._log.info("%s narrow: %d pairs", shape, bench.pair_reqs - start_pairs)
    assert bench.pair_reqs > 0
    bench.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_comp_poison(dut):
    """Poison per half: a compressed beat sees only its own half, an uncompressed beat either."""
    bench = await setup(dut, 23, err_rate=0.05)
    bench.poison_rate = 0.5
    bench.backpressure(valid_gap=0.1, ready_gap=0.2)
    rng = bench.rng
    cube = Cube("8x8x1", 4)
    bench.configure(cube)
    events = []
    for n in range(48):
        addr = random_cube_addr(rng, n % NUM_PARTS, ("range", "chirp", "channel")[n % 3], cube)
        events.append(read(bench, addr, rng.choice((1, 2, 4, 8)), arid=n % 3))
        events.append(read(bench, rng.randrange(0x40_0000) & ~31, rng.choice((1, 4)), arid=3))
        events.append(read(bench, sp_addr(n % NUM_PARTS, rng.randrange(0x1000) & ~31), 2,
                           arid=4))
    await wait_all(events)
    await bench.drain()
    dut._log.info("beat kinds and poison patterns seen: %s", sorted(bench.poison_seen))
    for kind in ("pair", "single", "plain"):
        for poison in range(4):
            assert (kind, poison) in bench.poison_seen, f"no {kind} beat with poison {poison}"
    bench.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_comp_read_pairs_outstanding(dut):
    """64 read pairs in flight with responses held: the 65th request waits, 128 beats are in
    flight, and the count returns to zero once the pairs respond."""
    bench = await setup(dut, 24, req_ready_rate=1.0)
    cube = Cube("8x8x1", 4)
    bench.configure(cube)
    bench.hold = True
    events = []
    for n in range(9):
        addr = cube_addr(0, "range", cube, 0, n, 0)
        events.append(read(bench, addr, 16, arid=n % 4))
    await ClockCycles(dut.clk, 300)
    dut._log.info("held: %d tags, %d requests, %d pairs, in-flight count %d", len(bench.rd_tags),
                  bench.sector_reqs, bench.pair_reqs, bench.inflight_count())
    assert bench.ar_seq == 9
    assert len(bench.rd_tags) == 64 and bench.sector_reqs == 64 and bench.pair_reqs == 64
    assert bench.inflight_count() == 9 * 16
    bench.hold = False
    await wait_all(events)
    await bench.drain()
    assert bench.sector_reqs == 72 and bench.inflight_count() == 0
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_pairs_behind_late_slots(dut):
    """Past 64 read pairs, a paired burst of ID 1 whose first pair returns early waits for the
    older paired bursts of ID 0, whose data is late and which hold the slots it needs."""
    bench = await setup(dut, 28, req_ready_rate=1.0, min_delay=4, max_delay=8)
    cube = Cube("8x8x1", 4)
    bench.configure(cube)
    bench.late = {0: 300}
    for n in range(8):
        read(bench, cube_addr(0, "range", cube, 0, n, 0), 14 if n == 7 else 16, arid=0)
    read(bench, cube_addr(1, "range", cube, 0, 0, 0), 16, arid=1)
    await ClockCycles(dut.clk, 20)
    await bench.drain(limit=2000)
    dut._log.info("%d of 142 R beats, %d pairs", bench.r_beats, bench.pair_reqs)
    assert not bench.errors, bench.errors[0]
    assert bench.r_beats == 142 and bench.pair_reqs == 71
    bench.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_comp_rate_and_latency(dut):
    """One R beat a cycle over paired and single sweeps of 256 beats, and the decoder's
    latency from the sector response to the R beat against an uncompressed read."""
    bench = await setup(dut, 25, req_ready_rate=1.0, min_delay=6, max_delay=6)
    cube = Cube("8x8x1", 4)
    bench.configure(cube)
    for order, want_pairs in (("range", 128), ("chirp", 0)):
        start = len(bench.r_cycles)
        start_reqs = bench.sector_reqs
        start_pairs = bench.pair_reqs
        await wait_all([read(bench, cube_addr(0, order, cube, 0, 0, 0), 256)])
        await bench.drain()
        cycles = bench.r_cycles[start:]
        reqs = bench.sector_reqs - start_reqs
        dut._log.info("%s-major sweep: 256 R beats in %d cycles, %d requests", order,
                      cycles[-1] - cycles[0] + 1, reqs)
        assert len(cycles) == 256 and cycles[-1] - cycles[0] + 1 == 256, "R channel has bubbles"
        assert bench.pair_reqs - start_pairs == want_pairs and reqs == 256 - want_pairs

    # single-beat reads alone in the port
    lat = {}
    for name, addr in (("compressed", cube_addr(0, "range", cube, 3, 5, 1)),
                       ("uncompressed", 0x4_0000), ("paired", cube_addr(0, "range", cube, 4, 5, 1))):
        start = len(bench.latency)
        beats = 2 if name == "paired" else 1
        await wait_all([read(bench, addr, beats)])
        await bench.drain()
        lat[name] = bench.latency[start][1]
    dut._log.info("cycles from sector response to first R beat: %s", lat)
    assert lat["compressed"] - lat["uncompressed"] in (0, 1)
    assert lat["paired"] == lat["compressed"]
    bench.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_comp_ids_out_of_order(dut):
    """Compressed and uncompressed bursts on many IDs with random latency: per-ID order holds,
    other IDs pass, and every beat is checked."""
    bench = await setup(dut, 26, max_delay=60)
    bench.backpressure(valid_gap=0.1, ready_gap=0.2)
    rng = bench.rng
    cube = Cube("2x4x8", 8)
    bench.configure(cube)
    events = []
    for n in range(160):
        beats = rng.choice((1, 2, 3, 4, 8, 16))
        pick = rng.random()
        if pick < 0.6:
            addr = random_cube_addr(rng, rng.randrange(NUM_PARTS), rng.choice(list(ORDERS)), cube)
        elif pick < 0.8:
            addr = sp_addr(rng.randrange(NUM_PARTS), rng.randrange(0x1000) & ~31)
        else:
            addr = rng.randrange(0x40_0000) & ~31
        events.append(read(bench, addr, beats, arid=rng.randrange(6)))
    await wait_all(events)
    await bench.drain()
    dut._log.info("read bursts that passed an older burst: %d, pairs %d", bench.passing,
                  bench.pair_reqs)
    assert bench.passing > 0 and bench.pair_reqs > 0
    bench.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_comp_read_reset(dut):
    """Reset with pairs, held beats and decoded beats in flight, then a compressed pair read in
    the first cycle after reset and init_done."""
    bench = await setup(dut, 27)
    bench.backpressure(valid_gap=0.1, ready_gap=0.3)
    rng = bench.rng
    cube = Cube("4x4x4", 4)
    bench.configure(cube)
    for n in range(24):
        addr = random_cube_addr(rng, 0, rng.choice(list(ORDERS)), cube)
        read(bench, addr, rng.choice((2, 5, 8, 16)), arid=n % 4)
    await ClockCycles(dut.clk, 120)
    assert bench.pair_reqs > 0 and bench.r_beats > 0, "reset came before any traffic"
    await bench.reset(init_delay=1)
    bench.no_backpressure()
    await RisingEdge(dut.clk)
    await wait_all([read(bench, cube_addr(0, "range", cube, 2, 1, 0), 2, arid=1)])
    await bench.drain()
    assert bench.ar_seq == 1 and bench.pair_reqs == 1 and bench.sector_reqs == 1
    bench.finish()



def frame_start(bench, cube):
    """Apply a new cube layout at a frame start, keeping the old one as the previous set."""
    old = bench.cubes[0]
    kept = {k: v for k, v in old.fields().items() if k not in ("elem8", "compress")}
    # the bench can only vary the element size and COMPRESS of the previous set
    assert kept == {k: v for k, v in cube.fields().items() if k not in ("elem8", "compress")}
    bench.configure(cube)
    bench.toggle_frame(old.layout.elem == 8, old.compress)


def expected_groups(bench, addr, beats):
    burst = CompBurst(0, addr, beats - 1, 5, INCR, 0, bench.locate)
    kinds = [(b.loc.key, b.loc.comp, b.loc.half, b.loc.elem8) if b.loc else None
             for b in burst.beats]
    return burst.groups, kinds


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_comp_read_mode_binding(dut):
    """A frame start that changes COMPRESS and the element size while a burst's beats are
    still queued leaves that burst on the modes of its address handshake."""
    bench = await setup(dut, 28, req_ready_rate=1.0)
    bench.backpressure(valid_gap=0.0, ready_gap=0.2)
    rng = bench.rng
    plain4 = Cube("8x8x1", 4, compress=False)
    comp4 = Cube("8x8x1", 4)
    comp8 = Cube("8x8x1", 8)
    bench.configure(plain4)
    await ClockCycles(dut.clk, 2)

    # a 4 KiB burst held at the partition side across the frame start, then one of the new frame
    steps = [(plain4, comp4, "range"), (comp4, comp8, "range"), (comp8, plain4, "channel")]
    for n, (old, new, order) in enumerate(steps):
        assert bench.cubes[0] is old
        parity = int(dut.cfg_frame_parity.value)
        start_ar = bench.ar_seq
        start_reqs = bench.sector_reqs
        start_pairs = bench.pair_reqs
        bench.req_ready_rate = 0.0
        old_addr = cube_addr(n % NUM_PARTS, order, old, 0, 2 * n, 0)
        old_groups, old_kinds = expected_groups(bench, old_addr, 128)
        events = [read(bench, old_addr, 128, arid=0)]
        for _ in range(100):
            await RisingEdge(dut.clk)
            if bench.ar_seq > start_ar:
                break
        assert bench.ar_seq == start_ar + 1, "held burst not accepted as one burst"
        await ClockCycles(dut.clk, 4)
        assert bench.sector_reqs == start_reqs, "a sector left while the partition side held"

        frame_start(bench, new)
        _, alt_kinds = expected_groups(bench, old_addr, 128)
        assert alt_kinds != old_kinds, "the new modes would decode the held burst alike"
        await ClockCycles(dut.clk, 2)
        lay = new.layout
        new_addr = cube_addr((n + 1) % NUM_PARTS, "range", new, 0, rng.randrange(lay.chirps),
                             rng.randrange(lay.chans))
        new_groups, new_kinds = expected_groups(bench, new_addr, 16)
        events.append(read(bench, new_addr, 16, arid=1))
        await ClockCycles(dut.clk, 4)
        bench.req_ready_rate = 1.0
        await wait_all(events)
        await bench.drain()

        reqs = bench.sector_reqs - start_reqs
        pairs = bench.pair_reqs - start_pairs
        want_pairs = sum(len(g) == 2 for g in old_groups + new_groups)
        dut._log.info("handshake at parity %d, COMPRESS %d to %d, element %d to %d bytes: "
                      "%d requests, %d pairs", parity, old.compress, new.compress,
                      old.layout.elem, new.layout.elem, reqs, pairs)
        assert bench.ar_seq == start_ar + 2
        assert reqs == len(old_groups) + len(new_groups) and pairs == want_pairs
        assert all(k[1] == old.compress for k in old_kinds)
        assert all(k[1] == new.compress for k in new_kinds)

    # parity 1 with COMPRESS set and clear in the previous set
    if int(dut.cfg_frame_parity.value):
        frame_start(bench, plain4)
        await ClockCycles(dut.clk, 2)
    frame_start(bench, comp4)
    await ClockCycles(dut.clk, 2)
    assert int(dut.cfg_frame_parity.value) == 1 and int(dut.cfg_cube_compress_prev.value) == 0
    bench.backpressure(valid_gap=0.1, ready_gap=0.2)
    bench.req_ready_rate = 0.8
    start_reqs = bench.sector_reqs
    start_pairs = bench.pair_reqs
    want_reqs = want_pairs = 0
    events = []
    lay = comp4.layout
    for n in range(24):
        order = ("range", "chirp", "channel")[n % 3]
        beats = rng.choice((2, 3, 8, 16))
        # stay inside the cube and inside 4 KiB, which the manager would split at
        kinds = [None]
        while None in kinds:
            addr = random_cube_addr(rng, n % NUM_PARTS, order, comp4)
            if (addr & 0xFFF) + 32 * beats <= 0x1000:
                groups, kinds = expected_groups(bench, addr, beats)
        assert all(k[1] for k in kinds)
        want_reqs += len(groups)
        want_pairs += sum(len(g) == 2 for g in groups)
        events.append(read(bench, addr, beats, arid=n % 4))
    await wait_all(events)
    await bench.drain()
    reqs = bench.sector_reqs - start_reqs
    pairs = bench.pair_reqs - start_pairs
    dut._log.info("parity 1, compressed over an uncompressed previous set: %d requests, "
                  "%d pairs", reqs, pairs)
    assert reqs == want_reqs and pairs == want_pairs and pairs > 0
    bench.finish()
