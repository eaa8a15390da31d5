from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, RisingEdge

from glg_model import CubeLayout, burst_beats
from glg_model import bfp
from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE, SCRATCH_BASE
from test_port import (DECERR, FIXED, INCR, NUM_PARTS, OKAY, OUTSTANDING, PORT, REQ_WRITE, SLVERR,
                       WRAP, AMAP, PortBench, request_channel, wait_all)

FULL_STRB = (1 << 32) - 1
HALF_STRB = (1 << 16) - 1
HALF_BITS = 128
ORDER_RANGE, ORDER_CHIRP, ORDER_CHANNEL = 0, 1, 2

# tile shapes as (range, chirp, channel) extents in log2
TILES = {"8x8x1": (3, 3, 0), "1x8x8": (0, 3, 3), "2x4x8": (1, 2, 3), "4x4x4": (2, 2, 2)}


class Loc:
    """Where one beat lands: a compressed block (half of a DRAM sector) or a plain sector."""

    def __init__(self, comp, part, dsec, half=0):
        self.comp = comp
        self.part = part
        self.dsec = dsec
        self.half = half


class Request:
    """One expected sector write and what its acknowledgement brings back."""

    def __init__(self, burst, beats, part, dsec, strb, data):
        self.burst = burst
        self.beats = beats
        self.part = part
        self.dsec = dsec
        self.strb = strb
        self.data = data
        self.addr = burst.beats[beats[0]].addr
        self.err = False
        self.old = 0
        self.acked = 0
        self.cycle = None


class WriteBurst:
    def __init__(self, aw, bench):
        self.id = aw["id"]
        self.addr = aw["addr"]
        self.len = aw["len"]
        self.size = aw["size"]
        self.burst = aw["burst"]
        self.cache = aw["cache"]
        self.user = aw["user"]
        self.event = aw["event"]
        self.beats = burst_beats(self.addr, self.len, self.size, self.burst)
        self.locs = [bench.locate(beat.addr) for beat in self.beats]
        self.elem8 = bench.layout.elem == 8
        self.requests = []
        self.decerr = False
        self.refused = 0
        self.open = None
        self.data = {}
        self.w_cycles = []


def pack(half, block_bytes, elem8):
    return int.from_bytes(bfp.encode(block_bytes, elem8), "little") << (HALF_BITS * half)


class CompWriteBench(PortBench):
    """Port bench whose own AXI write manager sets every strobe, with the pairing rule of the
    specification applied to each burst as its W beats arrive."""

    def __init__(self, dut, seed, layout, compress=True, **kwargs):
        self.layout = layout
        self.compress = compress
        super().__init__(dut, seed, **kwargs)
        self.aw_queue = deque()
        self.w_queue = deque()
        self.aw_cur = None
        self.w_cur = None
        self.valid_gap = 0.0
        self.ready_gap = 0.0
        self.w_gate = False

    def reset_state(self):
        super().reset_state()
        self.w_cycles = []
        self.requests = []
        self.pairs = 0
        self.pair_types = {FIXED: 0, INCR: 0, WRAP: 0}
        self.singles = 0
        self.plain = 0

    def set_layout(self, layout, compress=True):
        self.layout = layout
        self.compress = compress
        self.drive_cube(layout, compress)

    async def start(self):
        dut = self.dut
        self.drive_reset_config()
        self.set_layout(self.layout, self.compress)
        for name in ("rd_req_ready", "wr_req_ready", "rrsp_valid", "wrsp_valid", "rrsp_tag",
                     "rrsp_err", "rrsp_poison", "rrsp_data", "wrsp_tag", "wrsp_err", "wrsp_old",
                     "s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "s_axi_awid",
                     "s_axi_awaddr", "s_axi_awlen", "s_axi_awsize", "s_axi_awburst",
                     "s_axi_awcache", "s_axi_awuser", "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast",
                     "s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst",
                     "s_axi_arcache"):
            getattr(dut, name).value = 0
        dut.s_axi_bready.value = 1
        dut.s_axi_rready.value = 1
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        cocotb.start_soon(self.monitor())

    def drop_stimulus(self):
        # valids drop in the cycle that reset is asserted, never before it
        self.aw_queue.clear()
        self.w_queue.clear()
        self.aw_cur = None
        self.w_cur = None
        self.dut.s_axi_awvalid.value = 0
        self.dut.s_axi_wvalid.value = 0

    # location of a beat, from the address map and tile layout of the specification
    def locate(self, addr):
        lay = self.layout
        if addr < SCRATCH_BASE:
            target = AMAP.dram_linear(addr)
            return Loc(False, target.part, target.dsec) if target.ok else None
        if not DRAM_CUBE_BASE <= addr < DRAM_CUBE_BASE + 16 * 4 * CUBE_WINDOW:
            return None
        index = (addr - DRAM_CUBE_BASE) // CUBE_WINDOW
        part, order = index >> 2, index & 3
        if part >= NUM_PARTS or order == 3:
            return None
        coords = lay.decode(order, (addr - DRAM_CUBE_BASE) % CUBE_WINDOW)
        if coords is None:
            return None
        linear = lay.dram_linear(*coords)
        if not self.compress:
            target = AMAP.dram_linear(linear)
            return Loc(False, target.part, target.dsec) if target.ok else None
        tile = (linear - lay.dram_base) >> 11
        offset = ((linear - lay.dram_base) >> 5) & 63
        target = AMAP.dram_linear(lay.dram_base + tile * 1024 + (offset >> 1) * 32)
        if not target.ok:
            return None
        return Loc(True, target.part, target.dsec, offset & 1)

    def cube_addr(self, order, r, c, v, part=0):
        return (DRAM_CUBE_BASE + (part * 4 + order) * CUBE_WINDOW
                + self.layout.encode(order, r, c, v))

    # axi write manager
    def write(self, addr, beats, size=5, burst=INCR, awid=0, cache=0, user=0, data=None,
              strb=None):
        event = Event()
        lanes = [beat.lanes for beat in burst_beats(addr, beats - 1, size, burst)]
        if data is None:
            data = [self.random_block() for _ in range(beats)]
        if strb is None:
            strb = lanes
        self.aw_queue.append({"id": awid, "addr": addr, "len": beats - 1, "size": size,
                              "burst": burst, "cache": cache, "user": user, "event": event})
        for n in range(beats):
            self.w_queue.append((data[n], strb[n], n == beats - 1))
        return event

    def random_cube_addr(self, order, part=0):
        """A random sector of the cube in one order window, in a random partition if part is
        None."""
        lay = self.layout
        r, c, v = (self.rng.randrange(n) for n in (lay.range_sectors, lay.chirps, lay.chans))
        if part is None:
            part = self.rng.randrange(NUM_PARTS)
        return self.cube_addr(order, r, c, v, part=part)

    def random_block(self):
        """32 bytes whose components share a random width, so that every exponent occurs."""
        rng = self.rng
        elem8 = self.layout.elem == 8
        width = 32 if elem8 else 16
        bits = rng.randint(1, width)
        values = []
        for _ in range(256 // width):
            if rng.random() < 0.1:
                x = (1 << (bits - 1)) - 1 - rng.randrange(4)
            else:
                x = rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1))
            values.append(x & ((1 << width) - 1))
        return sum(x << (width * j) for j, x in enumerate(values))

    def drive(self):
        super().drive()
        dut = self.dut
        rng = self.rng
        if self.aw_cur is None and self.aw_queue and rng.random() >= self.valid_gap:
            self.aw_cur = self.aw_queue.popleft()
        aw = self.aw_cur
        dut.s_axi_awvalid.value = int(aw is not None)
        if aw is not None:
            dut.s_axi_awid.value = aw["id"]
            dut.s_axi_awaddr.value = aw["addr"]
            dut.s_axi_awlen.value = aw["len"]
            dut.s_axi_awsize.value = aw["size"]
            dut.s_axi_awburst.value = aw["burst"]
            dut.s_axi_awcache.value = aw["cache"]
            dut.s_axi_awuser.value = aw["user"]
        if self.w_cur is None and self.w_queue and not self.w_gate and \
                rng.random() >= self.valid_gap:
            self.w_cur = self.w_queue.popleft()
        w = self.w_cur
        dut.s_axi_wvalid.value = int(w is not None)
        if w is not None:
            dut.s_axi_wdata.value = w[0]
            dut.s_axi_wstrb.value = w[1]
            dut.s_axi_wlast.value = int(w[2])
        dut.s_axi_bready.value = int(rng.random() >= self.ready_gap)

    # monitors, sampled at each rising edge before anything is driven
    def sample(self):
        # a handshake in the cycle that the bench dropped its queues for a reset is not counted
        dut = self.dut
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value) and self.aw_cur:
            self.accept_write(WriteBurst(self.aw_cur, self))
            self.aw_cur = None
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value) and self.w_cur:
            data, strb, _ = self.w_cur
            self.w_cur = None
            self.w_cycles.append(self.cycle)
            if not self.aw_pending:
                self.fail("W beat taken with no write address")
            else:
                burst, i = self.aw_pending.popleft()
                burst.w_cycles.append(self.cycle)
                self.w_beat(burst, i, data, strb)
        if not int(dut.init_done.value) and (int(dut.s_axi_awready.value)
                                             or int(dut.s_axi_wready.value)):
            self.fail("ready before init_done")
        if int(dut.s_axi_rvalid.value) or int(dut.rd_req_valid.value):
            self.fail("read activity in a write test")
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            self.b_seen()
        if int(dut.wr_req_valid.value) and int(dut.wr_req_ready.value):
            self.request("wr")
        self.sample_events()
        self.wr_bytes_seen += int(dut.wr_bytes.value)
        self.max_wr_out = max(self.max_wr_out, len(self.wr_tags))

    # the pairing rule, applied in beat order from the first beat of each burst
    def w_beat(self, burst, i, data, strb):
        self.wr_bytes_expect += bin(strb).count("1")
        burst.data[i] = (data, strb)
        loc = burst.locs[i]
        beat = burst.beats[i]
        last = i == burst.len
        full = burst.size >= 5 and strb == FULL_STRB
        opened = burst.open
        burst.open = None
        if opened is not None:
            first = burst.locs[opened]
            if (loc is not None and loc.comp and full and burst.user == 0
                    and loc.part == first.part and loc.dsec == first.dsec
                    and loc.half != first.half):
                self.expect_pair(burst, opened, i)
                return
            self.expect_single(burst, opened)
        if loc is None:
            burst.decerr = True
            self.evt_expect.append((1, 0, beat.addr))
        elif loc.comp and (not full or burst.user != 0):
            burst.refused += 1
            self.evt_expect.append((0, 1, beat.addr))
        elif loc.comp:
            if last:
                self.expect_single(burst, i)
            else:
                burst.open = i
        elif burst.user != 0:
            self.fail("bench sends atomics only to compressed cubes")
        else:
            self.expect(Request(burst, [i], loc.part, loc.dsec, strb, data))
            self.plain += 1

    def block(self, burst, i):
        return burst.data[i][0].to_bytes(32, "little")

    def expect_single(self, burst, i):
        loc = burst.locs[i]
        elem8 = burst.elem8
        self.expect(Request(burst, [i], loc.part, loc.dsec, HALF_STRB << (16 * loc.half),
                            pack(loc.half, self.block(burst, i), elem8)))
        self.singles += 1

    def expect_pair(self, burst, i, j):
        first, second = burst.locs[i], burst.locs[j]
        elem8 = burst.elem8
        data = pack(first.half, self.block(burst, i), elem8) | \
            pack(second.half, self.block(burst, j), elem8)
        self.expect(Request(burst, [i, j], first.part, first.dsec, FULL_STRB, data))
        self.pairs += 1
        self.pair_types[burst.burst] += 1

    def expect(self, req):
        req.burst.requests.append(req)
        self.wr_expect.append(req)

    def request(self, stream):
        dut = self.dut

        def field(name):
            return int(getattr(dut, f"wr_req_{name}").value)

        tag = field("tag")
        self.req_count[REQ_WRITE] += 1
        self.req_cycles.append(self.cycle)
        if not self.wr_expect:
            self.fail("unexpected write sector")
            return
        req = self.wr_expect.popleft()
        req.cycle = self.cycle
        self.requests.append(req)
        where = f"write of 0x{req.addr:x} (beats {req.beats} of a {req.burst.len + 1}-beat burst)"
        if field("kind") != REQ_WRITE or field("amo") != 0:
            self.fail(f"{where}: kind {field('kind')} amo {field('amo')}")
        if field("port") != PORT or field("internal") or field("accel") != 0:
            self.fail(f"{where}: port fields wrong")
        channel = request_channel(field("part"), field("slice"))
        if not field("dram") or channel != req.part or field("dsec") != req.dsec:
            self.fail(f"{where}: sector {field('dram')} channel {channel} 0x{field('dsec'):x}, "
                      f"expected {req.part} 0x{req.dsec:x}")
        if field("strb") != req.strb:
            self.fail(f"{where}: strobes 0x{field('strb'):08x}, expected 0x{req.strb:08x}")
        if field("data") != req.data:
            self.fail(f"{where}: data 0x{field('data'):064x}, expected 0x{req.data:064x}")
        if field("alloc") != int((req.burst.cache >> 2) != 0):
            self.fail(f"{where}: alloc bit wrong")
        if tag in self.wr_tags:
            self.fail(f"write tag {tag} reused while in flight")
        self.wr_tags.add(tag)
        err = self.rng.random() < self.err_rate
        self.schedule(("w", tag, err, 0, req, req.addr))

    def b_seen(self):
        dut = self.dut
        burst = self.b_burst()
        if burst is None:
            return
        if burst.open is not None or any(req.acked != 1 for req in burst.requests):
            self.fail(f"B for 0x{burst.addr:x} before every sector was acknowledged")
        if burst.decerr:
            want = DECERR
        elif burst.refused or any(req.err for req in burst.requests):
            want = SLVERR
        else:
            want = OKAY
        self.check_bresp(burst, want)
        if int(dut.s_axi_buser.value) != 0:
            self.fail(f"BUSER 0x{int(dut.s_axi_buser.value):x} for 0x{burst.addr:x}")
        burst.event.set()

    def outstanding(self):
        return (any(self.b_by_id.values()) or self.wr_expect or self.pending_rsp
                or self.aw_pending or self.aw_queue or self.w_queue
                or self.aw_cur is not None or self.w_cur is not None)

    def finish(self, check_events=True):
        dut = self.dut
        if int(dut.inflight.value) != 0 or int(dut.dut.u_inflight.count.value) != 0:
            self.fail(f"in-flight count {int(dut.dut.u_inflight.count.value):#x} after the drain")
        if len(self.w_cycles) and self.b_count == 0:
            self.fail("no write response seen")
        super().finish(check_events)


setup = CompWriteBench.started


def layout_for(tile, elem8, dram_base=0x40_0000):
    tr, tc, tv = TILES[tile]
    return CubeLayout(bins=128, chirps=64, chans=8, elem=8 if elem8 else 4, dram_base=dram_base,
                      tile_r_log2=tr, tile_c_log2=tc, tile_v_log2=tv)


async def relayout(bench, layout, compress=True):
    """Change the cube layout while the port is idle, as a frame start would."""
    await bench.drain()
    bench.set_layout(layout, compress)
    await ClockCycles(bench.dut.clk, 2)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_comp_incr_every_length(dut):
    """Range-major INCR bursts of 1 to 16 beats at even and odd sectors, every tile shape and
    element size: one sector write per pair or single beat, with its encoded halves."""
    bench = await setup(dut, 21, layout_for("8x8x1", False), req_ready_rate=0.8)
    bench.valid_gap = 0.2
    bench.ready_gap = 0.2
    rng = bench.rng
    pairs = {}
    for elem8 in (False, True):
        for tile in TILES:
            await relayout(bench, layout_for(tile, elem8))
            lay = bench.layout
            before = bench.pairs
            events = []
            for beats in range(1, 17):
                for parity in (0, 1):
                    r = rng.randrange(lay.range_sectors // 2) * 2 + parity
                    c = rng.randrange(lay.chirps)
                    v = rng.randrange(lay.chans)
                    addr = bench.cube_addr(ORDER_RANGE, r, c, v, part=rng.randrange(NUM_PARTS))
                    events.append(bench.write(addr, beats, awid=rng.randrange(4),
                                              cache=rng.randrange(16)))
            await wait_all(events)
            pairs[(tile, elem8)] = bench.pairs - before
    await bench.drain()
    dut._log.info("pairs per tile and element size: %s; %d pairs, %d singles in all", pairs,
                  bench.pairs, bench.singles)
    for (tile, elem8), count in pairs.items():
        if TILES[tile][0] > 0:
            assert count > 0, f"no pair formed for {tile} tiles"
        else:
            assert count == 0, f"{count} pairs across the range axis of {tile} tiles"
    assert bench.req_count[REQ_WRITE] == bench.pairs + bench.singles
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_wrap_fixed(dut):
    """WRAP bursts pair along the wrap, FIXED bursts repeat one block and never pair."""
    bench = await setup(dut, 22, layout_for("8x8x1", False))
    bench.valid_gap = 0.1
    rng = bench.rng
    events = []
    for elem8 in (False, True):
        await relayout(bench, layout_for("4x4x4" if elem8 else "8x8x1", elem8))
        lay = bench.layout
        for beats in (2, 4, 8, 16):
            for start in (0, 1, beats // 2, beats - 1):
                base = rng.randrange(lay.range_sectors // beats) * beats
                c, v = rng.randrange(lay.chirps), rng.randrange(lay.chans)
                addr = bench.cube_addr(ORDER_RANGE, base + start, c, v)
                events.append(bench.write(addr, beats, burst=WRAP, awid=1))
        for beats in range(1, 17):
            addr = bench.random_cube_addr(ORDER_RANGE)
            events.append(bench.write(addr, beats, burst=FIXED, awid=2))
        await wait_all(events)
        await bench.drain()
    dut._log.info("%d pairs and %d singles", bench.pairs, bench.singles)
    assert bench.pair_types[WRAP] > 0, "no WRAP beats paired"
    assert bench.pair_types[FIXED] == 0, "FIXED beats paired"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_chirp_major_singles(dut):
    """Chirp-major bursts over 8x8x1 tiles never pair, and singles go one a cycle."""
    bench = await setup(dut, 23, layout_for("8x8x1", False), req_ready_rate=1.0, min_delay=6,
                        max_delay=6)
    events = []
    for n in range(16):
        addr = bench.cube_addr(ORDER_CHIRP, 0, n % 4 * 16, n // 4, part=n % NUM_PARTS)
        events.append(bench.write(addr, 16, awid=n % 3))
    await wait_all(events)
    await bench.drain()
    assert bench.pairs == 0 and bench.singles == 256, f"{bench.pairs} pairs, {bench.singles} singles"
    cycles = bench.req_cycles[32:-32]
    span = cycles[-1] - cycles[0] + 1
    dut._log.info("single compressed writes: %d in %d cycles", len(cycles), span)
    assert span == len(cycles), f"{len(cycles)} singles in {span} cycles"
    wcycles = bench.w_cycles[32:-32]
    assert wcycles[-1] - wcycles[0] + 1 == len(wcycles), "W channel has bubbles"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_refused_beats(dut):
    """Narrow and partial-strobe beats are refused with SLVERR and an event, and the rest of
    their burst is written, pairing around them."""
    bench = await setup(dut, 24, layout_for("8x8x1", False))
    bench.valid_gap = 0.2
    bench.ready_gap = 0.2
    rng = bench.rng
    lay = bench.layout
    events = []
    for n in range(24):
        addr = bench.random_cube_addr(ORDER_RANGE)
        beats = rng.randint(2, 12)
        strb = [FULL_STRB] * beats
        for k in rng.sample(range(beats), rng.randint(1, 2)):
            strb[k] = rng.choice((FULL_STRB >> 1, FULL_STRB & ~0xF0, HALF_STRB, HALF_STRB << 16, 0))
        events.append(bench.write(addr, beats, strb=strb, awid=n % 4))
    for size in (0, 2, 3, 4):
        for beats in (1, 3, 4):
            addr = bench.random_cube_addr(ORDER_RANGE)
            events.append(bench.write(addr, beats, size=size, awid=5))
    # a burst running off the end of the cube gets DECERR beats behind its compressed ones
    last = bench.cube_addr(ORDER_RANGE, lay.range_sectors - 3, lay.chirps - 1, lay.chans - 1)
    events.append(bench.write(last, 6, awid=6))
    await wait_all(events)
    await bench.drain()
    refused = sum(1 for e in bench.evt_expect if e[1])
    dut._log.info("%d refused beats, %d pairs, %d singles", refused, bench.pairs, bench.singles)
    assert refused >= 24 + 4 * 8 and bench.pairs > 0
    assert any(e[0] for e in bench.evt_expect), "no DECERR beat"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_atomics(dut):
    """An atomic to a compressed cube is answered by the port with SLVERR and BUSER zero."""
    bench = await setup(dut, 25, layout_for("8x8x1", False))
    rng = bench.rng
    events = []
    for n in range(24):
        size = rng.choice((2, 3))
        addr = bench.random_cube_addr(ORDER_RANGE)
        addr += rng.randrange(32 >> size) << size
        events.append(bench.write(addr, 1, size=size, user=rng.randrange(1, 16), awid=n % 2))
    # a full-sector write after them still goes through
    events.append(bench.write(bench.cube_addr(ORDER_RANGE, 0, 0, 0), 2, awid=0))
    await wait_all(events)
    await bench.drain()
    assert bench.req_count[REQ_WRITE] == 1 and bench.pairs == 1
    assert sum(1 for e in bench.evt_expect if e[1]) == 24
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_pairs_outstanding(dut):
    """64 pairs take the 64 write slots, and the 65th sector waits for an acknowledgement."""
    bench = await setup(dut, 26, layout_for("8x8x1", False), req_ready_rate=1.0)
    bench.hold = True
    events = []
    for n in range(9):
        addr = bench.cube_addr(ORDER_RANGE, 0, n, 0)
        events.append(bench.write(addr, 16, awid=n % 3))
    await ClockCycles(dut.clk, 400)
    dut._log.info("held: %d sector writes in flight, %d issued", len(bench.wr_tags),
                  bench.req_count[REQ_WRITE])
    assert len(bench.wr_tags) == OUTSTANDING, f"{len(bench.wr_tags)} writes in flight"
    assert bench.req_count[REQ_WRITE] == OUTSTANDING, "a sector left with every slot taken"
    assert all(len(req.beats) == 2 for req in bench.requests)
    bench.hold = False
    await wait_all(events)
    await bench.drain()
    assert bench.pairs == 72 and bench.max_wr_out == OUTSTANDING
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_paired_rate(dut):
    """A 256-beat paired burst moves one W beat a cycle and one pair every two cycles."""
    bench = await setup(dut, 27, layout_for("8x8x1", False), req_ready_rate=1.0, min_delay=6,
                        max_delay=6)
    event = bench.write(bench.cube_addr(ORDER_RANGE, 0, 0, 0), 256, awid=4)
    await event.wait()
    await bench.drain()
    assert bench.pairs == 128 and bench.singles == 0
    wspan = bench.w_cycles[-1] - bench.w_cycles[0] + 1
    gaps = {b - a for a, b in zip(bench.req_cycles[8:-8], bench.req_cycles[9:-8])}
    dut._log.info("256 W beats in %d cycles, pair spacing %s", wspan, gaps)
    assert wspan == 256, f"256 W beats took {wspan} cycles"
    assert gaps == {2}, f"pair spacing {gaps}"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_latency(dut):
    """The encoder adds at most three cycles from the W handshake to the sector request."""
    bench = await setup(dut, 28, layout_for("8x8x1", False), req_ready_rate=1.0, min_delay=6,
                        max_delay=6)
    cases = [("uncompressed", 0x1000, 1), ("single", bench.cube_addr(ORDER_CHIRP, 0, 0, 0), 1),
             ("pair", bench.cube_addr(ORDER_RANGE, 2, 0, 0), 2),
             ("single after a non-partner", bench.cube_addr(ORDER_CHIRP, 0, 8, 0), 2)]
    for late_w in (False, True):
        latency = {}
        for name, addr, beats in cases:
            start = len(bench.requests)
            bench.w_gate = late_w
            event = bench.write(addr, beats, awid=1)
            await ClockCycles(dut.clk, 20)
            bench.w_gate = False
            await event.wait()
            await bench.drain()
            reqs = bench.requests[start:]
            latency[name] = [req.cycle - req.burst.w_cycles[req.beats[-1]] for req in reqs]
        dut._log.info("W handshake to sector request, in cycles, W %s: %s",
                      "after the address decode" if late_w else "with its address", latency)
        base = latency["uncompressed"][0]
        for name, values in latency.items():
            assert max(values) - base <= 3, f"{name}: {values} against {base} uncompressed"
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_comp_random_mix(dut):
    """Compressed bursts of every order and type mixed with DRAM linear writes, under
    backpressure and acknowledgement errors."""
    bench = await setup(dut, 29, layout_for("2x4x8", True), err_rate=0.05, max_delay=40)
    bench.valid_gap = 0.15
    bench.ready_gap = 0.25
    rng = bench.rng
    events = []
    for n in range(160):
        kind = rng.random()
        beats = rng.choice((1, 2, 3, 4, 8, 16, 32))
        if kind < 0.2:
            addr = rng.randrange(0, 0x40_0000 - 0x2000) & ~31
            events.append(bench.write(addr, beats, awid=rng.randrange(8), cache=rng.randrange(16)))
            continue
        order = rng.choice((ORDER_RANGE, ORDER_CHIRP, ORDER_CHANNEL))
        addr = bench.random_cube_addr(order, part=None)
        burst = rng.choice((INCR, INCR, INCR, WRAP, FIXED))
        if burst == WRAP:
            beats = rng.choice((2, 4, 8, 16))
        elif burst == FIXED:
            beats = min(beats, 16)
        strb = None
        if rng.random() < 0.2:
            strb = [FULL_STRB] * beats
            strb[rng.randrange(beats)] = HALF_STRB
        events.append(bench.write(addr, beats, burst=burst, strb=strb, awid=rng.randrange(8),
                                  cache=rng.randrange(16)))
    await wait_all(events)
    await bench.drain()
    dut._log.info("%d pairs, %d singles, %d uncompressed sectors", bench.pairs, bench.singles,
                  bench.plain)
    assert bench.pairs > 50 and bench.singles > 50 and bench.plain > 50
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_comp_reset_mid_traffic(dut):
    """Reset with pairs, open beats and encoded halves in flight, then a compressed write in
    the first cycle allowed after reset."""
    bench = await setup(dut, 30, layout_for("2x4x8", False), max_delay=30)
    bench.valid_gap = 0.1
    rng = bench.rng
    for n in range(20):
        addr = bench.random_cube_addr(rng.choice((ORDER_RANGE, ORDER_CHANNEL)))
        bench.write(addr, rng.choice((3, 8, 16)), awid=n % 4)
    await ClockCycles(dut.clk, 120)
    assert bench.req_count[REQ_WRITE] > 0, "no traffic before the reset"
    await bench.reset(init_delay=1)
    bench.valid_gap = 0.0
    events = [bench.write(bench.cube_addr(ORDER_RANGE, 4, 1, 1), 3, awid=1)]
    await wait_all(events)
    await bench.drain()
    assert bench.pairs == 1 and bench.singles == 1 and bench.b_count == 1
    bench.finish()


def frame_start(bench, layout, compress):
    """Apply a new cube layout at a frame start, keeping the old one as the previous set."""
    old, old_compress = bench.layout, bench.compress
    # the bench can only vary the element size and COMPRESS of the previous set
    assert (old.bins, old.chirps, old.chans, old.dram_base, old.tile_r_log2, old.tile_c_log2,
            old.tile_v_log2) == (layout.bins, layout.chirps, layout.chans, layout.dram_base,
                                 layout.tile_r_log2, layout.tile_c_log2, layout.tile_v_log2)
    bench.set_layout(layout, compress)
    bench.toggle_frame(old.elem == 8, old_compress)


def where(loc):
    return None if loc is None else (loc.comp, loc.part, loc.dsec, loc.half)


def counts(bench):
    return bench.pairs, bench.singles, bench.plain


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_comp_write_mode_binding(dut):
    """A frame start that changes COMPRESS and the element size while a burst's W beats are
    still to come leaves that burst on the modes of its address handshake."""
    plain4 = layout_for("8x8x1", False)
    comp4 = layout_for("8x8x1", False)
    comp8 = layout_for("8x8x1", True)
    bench = await setup(dut, 31, plain4, compress=False, req_ready_rate=1.0)
    bench.ready_gap = 0.2
    rng = bench.rng

    # a 4 KiB burst whose W beats are held across the frame start, then one of the new frame
    steps = [((plain4, False), (comp4, True), ORDER_RANGE, (0, 0, 128)),
             ((comp4, True), (comp8, True), ORDER_RANGE, (64, 0, 0)),
             ((comp8, True), (plain4, False), ORDER_CHANNEL, (0, 128, 0))]
    for n, (old, new, order, want_old) in enumerate(steps):
        assert bench.layout is old[0] and bench.compress == old[1]
        parity = int(dut.cfg_frame_parity.value)
        before = counts(bench)
        bench.w_gate = True
        bench.req_ready_rate = 0.0
        old_addr = bench.cube_addr(order, 0, 2 * n, 0, part=n % NUM_PARTS)
        events = [bench.write(old_addr, 128, awid=0)]
        for _ in range(100):
            await RisingEdge(dut.clk)
            if bench.aw_pending:
                break
        assert len(bench.aw_pending) == 128, "held burst not accepted"
        held = bench.b_by_id[0][-1]
        await ClockCycles(dut.clk, 4)
        assert not held.w_cycles, "a W beat was taken while the bench held them"

        frame_start(bench, *new)
        alt = [bench.locate(beat.addr) for beat in held.beats]
        assert list(map(where, alt)) != list(map(where, held.locs)), \
            "the new modes would write the held burst alike"
        await ClockCycles(dut.clk, 2)
        lay = new[0]
        new_addr = bench.cube_addr(ORDER_RANGE, 0, rng.randrange(lay.chirps),
                                   rng.randrange(lay.chans), part=(n + 1) % NUM_PARTS)
        events.append(bench.write(new_addr, 16, awid=1))
        await ClockCycles(dut.clk, 4)
        bench.w_gate = False
        bench.req_ready_rate = 1.0
        await wait_all(events)
        await bench.drain()

        got = tuple(a - b for a, b in zip(counts(bench), before))
        want_new = (8, 0, 0) if new[1] else (0, 0, 16)
        want = tuple(a + b for a, b in zip(want_old, want_new))
        dut._log.info("handshake at parity %d, COMPRESS %d to %d, element %d to %d bytes: "
                      "%d pairs, %d singles, %d uncompressed", parity, old[1], new[1],
                      old[0].elem, new[0].elem, *got)
        assert got == want, f"pairs, singles, uncompressed {got}, expected {want}"
        assert all(loc.comp == old[1] for loc in held.locs)

    # parity 1 with COMPRESS set and clear in the previous set
    if int(dut.cfg_frame_parity.value):
        frame_start(bench, plain4, False)
        await ClockCycles(dut.clk, 2)
    frame_start(bench, comp4, True)
    await ClockCycles(dut.clk, 2)
    assert int(dut.cfg_frame_parity.value) == 1 and int(dut.cfg_cube_compress_prev.value) == 0
    bench.valid_gap = 0.1
    bench.req_ready_rate = 0.8
    before = counts(bench)
    events = []
    for n in range(24):
        order = (ORDER_RANGE, ORDER_CHIRP, ORDER_CHANNEL)[n % 3]
        addr = bench.random_cube_addr(order, part=n % NUM_PARTS)
        events.append(bench.write(addr, rng.choice((2, 3, 8, 16)), awid=n % 4))
    await wait_all(events)
    await bench.drain()
    got = tuple(a - b for a, b in zip(counts(bench), before))
    dut._log.info("parity 1, compressed over an uncompressed previous set: %d pairs, "
                  "%d singles, %d uncompressed", *got)
    assert got[0] > 0 and got[1] > 0 and got[2] == 0
    bench.finish()
