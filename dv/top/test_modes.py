import os
from dataclasses import replace

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from glg_env import TestFailure, part_line, part_line_addr
from glg_model import CubeLayout, Mode, PartitionMode, RatioController, ratio_masks
from glg_model.cache import RATIO_1_3, RATIO_1_7
from glg_model.addrmap import OKAY
from glg_model.params import SRAM_CUBE_BASE
from mode_steps import (
    ARM,
    CLASS_ACTIVE,
    SPLIT,
    HANDOVER_STATUS,
    SEEDS,
    STATUS,
    HANDOVER_BUSY_BIT,
    WAY_INTERVAL,
    WAY_MASK,
    WAY_RATIO,
    Modes,
    access,
    cache_mode,
    cache_modes,
    check_quiet,
    dram_load,
    handover_done,
    part_reg,
    restart,
    zero_data,
)
from test_top import ALLOC, NO_ALLOC, dram_addr, finish_dram, lane_image, scratch, serializations_exist, started

WAYS = 16


def row_sector(row, quad=0):
    """Scratchpad sector number of a row and quadrant."""
    return 4 * row + (quad ^ (row & 3))


def lines_in_ways(model, part, ways):
    """Partition lines held in the ways given, over both slices."""
    cache, build = model.caches[part], model.build
    return {part_line(build, cache.slice_of_set(index), tags.line[w])
            for index, tags in enumerate(cache.sets) for w in ways if tags.valid[w]}


def resident_in_ways(model, part, set_index, ways):
    """(partition line, sector valid bits) in the ways given of a partition set."""
    cache, build = model.caches[part], model.build
    tags = cache.sets[set_index]
    slice = cache.slice_of_set(set_index)
    return [(part_line(build, slice, tags.line[w]), tags.sector_valid[w]) for w in ways if tags.valid[w]]


def peek(model, addr):
    """The value the model holds for a DRAM-space sector, without a lookup."""
    target = model.decode(0, addr)
    s = model.mem.get(target.key)
    if s is not None:
        return s.value()
    d = model.dram.get((target.chan, target.dsec))
    return 0 if d is None else int.from_bytes(d.data, "little")


async def each_seed(dut, body, lookups=False):
    """Run body once per seed; GLG_WATCH_SECTOR names a DRAM sector whose history is logged on a failure.
    With lookups, the lookup monitor also predicts the DRAM commands from the lookups and walk steps
    the tag pipelines perform."""
    env = None
    for index, seed in enumerate(SEEDS):
        if env is None:
            env = await started(dut, seed)
            if lookups:
                env.monitor_lookups()
        else:
            await restart(env, seed)
        watch = int(os.environ.get("GLG_WATCH_SECTOR", "-1"), 0)
        if watch >= 0 and index == 0:
            write_back = env.model._write_back

            def logged(part, dsec, write_back=write_back):
                if dsec == watch:
                    env.dut._log.info("model writes back 0x%x at cycle %d", dsec, env.cycle)
                write_back(part, dsec)

            env.model._write_back = logged
        await body(env, index)
        try:
            await finish_dram(env)
        except TestFailure:
            watch = int(os.environ.get("GLG_WATCH_SECTOR", "-1"), 0)
            for cycle, chan, cmd, dsec in env.dram_monitor.log:
                if dsec == watch:
                    env.dut._log.info("dram cycle %d channel %d %s sector 0x%x", cycle, chan, cmd, dsec)
            for n, lk in enumerate(env.model.lookups):
                if lk.dsec >> 2 == watch >> 2 or watch in lk.writebacks:
                    env.dut._log.info("lookup %d 0x%x %s alloc %d: %s way %s writes back %s", n, lk.dsec, lk.kind, lk.alloc,
                                      lk.outcome, lk.way, [hex(d) for d in lk.writebacks])
            raise


async def cpu_fill(env, port, part, base, sets, lines_per_set):
    """Allocating accesses, one at a time, so the model sees them in lookup order."""
    for s in sets:
        for j in range(lines_per_set):
            addr = part_line_addr(env.build, part, base + 16 * j + s, env.rng.randrange(4))
            await env.wait_txn(access(env, port, addr, write=env.rng.random() < 0.7))


@cocotb.test()
async def split_grow_in_flight(dut):
    """cache to scratchpad: split 8 to 10 with dirty lines in the leaving ways and misses in flight"""

    async def body(env, index):
        b, rng, model = env.build, env.rng, env.model
        modes = await cache_modes(env)
        base = 4096 * (index + 1)
        sets = rng.sample(range(16), 8)
        filled, z_read, z_write = sets[:5], sets[5], sets[6]
        await cpu_fill(env, 0, 0, base, filled, 4)

        # misses in flight behind a busy read queue, some of them in the leaving ways
        load_lines = [base + 16 * (300 + j) + sets[7] for j in range(64)]
        await dram_load(env, (3, 0), 0, load_lines, 16, rng)
        misses = [env.ports[1].read(part_line_addr(b, 0, base + 16 * (50 + j) + z_read, j), cache=ALLOC, txid=j) for j in range(4)]
        misses += [env.ports[1].write(part_line_addr(b, 0, base + 16 * (60 + j) + z_write, j), [lane_image(rng)], cache=ALLOC)
                   for j in range(3)]
        for s in filled[:2]:
            for line, valid in resident_in_ways(model, 0, s, range(8, 12)):
                sector = (valid & -valid).bit_length() - 1
                env.ports[2].read(part_line_addr(b, 0, line, sector), cache=ALLOC, txid=s % 4)
        await env.requests_accepted(env.ports[1:])
        await env.clocks(30)
        if all(t.done.is_set() for t in misses):
            raise TestFailure("no miss left in flight at the frame start")

        walked = lines_in_ways(model, 0, (8, 9))
        written = sum(model.dram_writes.values())
        await modes.part(0, cache_mode(10, 0x0F00, 0xF000))
        await modes.frame()
        if sum(model.dram_writes.values()) == written:
            raise TestFailure("the model walked no dirty sector")

        # leaving rows refused while the hand-over runs
        probes = [env.ports[3].read(scratch(0, row_sector(16 * w + rng.randrange(16)))) for w in (8, 9)]
        status = await env.apb.read_ok(STATUS)
        if not status >> HANDOVER_BUSY_BIT & 1:
            raise TestFailure("HANDOVER_BUSY clear right after a split change with dirty lines")

        # cpu traffic during the walk, away from the walked lines
        for k in range(16):
            s = rng.randrange(16)
            if k % 2:
                line = base + 16 * (100 + k) + s
            else:
                resident = [line for line, _ in resident_in_ways(model, 0, s, (10, 11)) if line not in walked]
                line = rng.choice(resident) if resident else base + 16 * (100 + k) + s
            await env.wait_txn(access(env, 0, part_line_addr(b, 0, line, rng.randrange(4))))
        for probe in probes:
            await env.wait_txn(probe)
            if not zero_data(probe):
                raise TestFailure("refused scratchpad read returned data")
        await handover_done(env, 0)

        # the rows now belong to the scratchpad, and walked lines reload what was written back
        for w in (8, 9):
            n = row_sector(16 * w + rng.randrange(16), rng.randrange(4))
            await env.wait_txn(env.ports[2].write(scratch(0, n), [lane_image(rng)]))
            await env.wait_txn(env.ports[2].read(scratch(0, n)))
        for line in sorted(walked)[:8]:
            for sector in range(4):
                env.ports[0].read(part_line_addr(b, 0, line, sector), cache=ALLOC)
            await env.drain()

    await each_seed(dut, body, lookups=True)


@cocotb.test()
async def split_shrink_in_flight(dut):
    """scratchpad to cache: split 12 to 8 with scratchpad bursts in flight to the joining rows"""

    async def body(env, index):
        b, rng, model = env.build, env.rng, env.model
        modes = await cache_modes(env, 12, 0x3F00, 0xC000, parts=[0])
        base = 4096 * (index + 1)
        sets = rng.sample(range(16), 4)
        await cpu_fill(env, 0, 0, base, sets, 2)

        # rows 128 to 159 written first, then read back while rows 160 to 191 are written
        for k in range(8):
            env.ports[2].write(scratch(0, 512 + 16 * k), [lane_image(rng) for _ in range(16)], length=15, txid=k % 4)
        await env.drain()
        for k in range(8):
            env.ports[1].read(scratch(0, 512 + 16 * k), length=15, txid=k % 4)
            env.ports[2 + k % 2].write(scratch(0, 640 + 16 * k), [lane_image(rng) for _ in range(16)], length=15, txid=k % 4)
        await env.requests_accepted(env.ports[1:])
        await modes.part(0, cache_mode(8, 0x3F00, 0xC000))
        await modes.frame()

        # new bursts decode with split 8
        gone = env.ports[1].read(scratch(0, 520), length=1)
        for k in range(8):
            s = rng.choice(sets)
            resident = resident_in_ways(model, 0, s, (12, 13))
            line, valid = rng.choice(resident)
            sector = (valid & -valid).bit_length() - 1
            await env.wait_txn(access(env, 0, part_line_addr(b, 0, line, sector)))
            await env.wait_txn(access(env, 0, part_line_addr(b, 0, base + 16 * (40 + k) + s, 1), cache=NO_ALLOC))
        await env.wait_txn(gone)
        await handover_done(env, 0)

        # fills into the joining ways must not be overwritten by the scratchpad bursts
        fresh = []
        for s in sets:
            for j in range(4):
                line = base + 16 * (70 + j) + s
                for sector in range(4):
                    await env.wait_txn(env.ports[0].write(part_line_addr(b, 0, line, sector), [lane_image(rng)], cache=ALLOC))
                fresh.append(line)
        joined = lines_in_ways(model, 0, range(8, 12))
        if not joined & set(fresh):
            raise TestFailure("model placed no fill in the joining ways")
        for line in fresh:
            env.ports[0].read(part_line_addr(b, 0, line, 0), length=3, cache=ALLOC)
        await env.drain()

    await each_seed(dut, body, lookups=True)


class LatencyMonitor:
    """Address handshakes, last W beats and first response cycles of one port, matched per ID."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.reads = []
        self.writes = []
        self.pending_ar = []
        self.pending_aw = []
        self.w_last = []
        cocotb.start_soon(self._run())

    def sig(self, name):
        return int(getattr(self.env.dut, "s%d_axi_%s" % (self.port, name)).value)

    async def _run(self):
        in_burst = False
        b_shown = False
        writes_seen = 0
        while True:
            await RisingEdge(self.env.dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            if self.sig("arvalid") and self.sig("arready"):
                self.pending_ar.append([cycle, self.sig("arid")])
            if self.sig("awvalid") and self.sig("awready"):
                self.pending_aw.append([cycle, self.sig("awid"), None])
            if self.sig("wvalid") and self.sig("wready") and self.sig("wlast"):
                if writes_seen < len(self.pending_aw):
                    self.pending_aw[writes_seen][2] = cycle
                writes_seen += 1
            if self.sig("rvalid") and not in_burst:
                in_burst = True
                rid = self.sig("rid")
                for k, (hs, txid) in enumerate(self.pending_ar):
                    if txid == rid:
                        self.reads.append((hs, cycle))
                        del self.pending_ar[k]
                        break
            if self.sig("rvalid") and self.sig("rready") and self.sig("rlast"):
                in_burst = False
            if self.sig("bvalid") and not b_shown:
                b_shown = True
                bid = self.sig("bid")
                for k, (hs, txid, last) in enumerate(self.pending_aw):
                    if txid == bid:
                        self.writes.append((hs, last, cycle))
                        del self.pending_aw[k]
                        writes_seen -= 1
                        break
            if self.sig("bvalid") and self.sig("bready"):
                b_shown = False

    def check(self, start, end):
        """Reserved latencies of bursts whose address handshake lies in (start, end)."""
        wrong = []
        count = 0
        for hs, first in self.reads:
            if start < hs < end:
                count += 1
                if first - hs != 16:
                    wrong.append("read accepted in cycle %d: first beat after %d cycles" % (hs, first - hs))
        for hs, last, b in self.writes:
            if start < hs < end:
                count += 1
                if last is None or b - last != 12:
                    wrong.append("write accepted in cycle %d: B %s cycles after its last beat" % (hs, None if last is None else b - last))
        if wrong:
            raise TestFailure("port %d reserved latencies:\n%s" % (self.port, "\n".join(wrong[:10])))
        return count


@cocotb.test()
async def class_change_in_flight(dut):
    """port 1 changes from best-effort to reserved and back with bursts of the old class in flight"""

    async def body(env, index):
        b, rng = env.build, env.rng
        port = env.ports[1]
        port.set_backpressure(0.2, 0.0)
        monitor = LatencyMonitor(env, 1)
        modes = Modes(env)
        area = 512

        # reads only touch sectors written here, and writes go elsewhere, so no read races a write
        for p in range(b.ports):
            env.ports[p].write(scratch(p % b.parts, 64 * p + 32), [lane_image(rng) for _ in range(32)], length=31)
        port.write(scratch(0, area + 128), [lane_image(rng) for _ in range(128)], length=127, txid=3)
        await env.drain()

        def background():
            for p in (0, 2, 3):
                env.ports[p].write(scratch(p % b.parts, 64 * p + rng.randrange(28)), [lane_image(rng) for _ in range(4)],
                                   length=3, txid=1)
                env.ports[p].read(scratch(p % b.parts, 64 * p + 32 + rng.randrange(24)), length=3, txid=2)

        def mixed():
            for k in range(6):
                port.write(scratch(0, area + rng.randrange(116)), [lane_image(rng) for _ in range(4)], length=3, txid=k % 2)
                port.read(scratch(0, area + 128 + rng.randrange(120)), length=rng.randrange(8), txid=2 + k % 2)
            port.write(scratch(0, area + 121, 4), [lane_image(rng)], size=1, txid=0)
            port.read(part_line_addr(b, 0, 900 + index), length=1, txid=2, cache=NO_ALLOC)
            port.write(part_line_addr(b, 1, 901 + index), [lane_image(rng)], cache=NO_ALLOC, txid=1)
            port.write(scratch(0, area + 122, 8), [5 << 64], size=3, user=1, txid=0)

        # best-effort bursts in flight when the port becomes reserved
        background()
        mixed()
        await env.requests_accepted([port])
        await modes.part(0, PartitionMode(), table=(1, 1, [0x80 | 1]))
        await modes.port_classes(reserved=1 << 1)
        on = await modes.frame()
        if await env.apb.read_ok(CLASS_ACTIVE) != 1 << 1:
            raise TestFailure("CLASS_ACTIVE does not show port 1 reserved")
        background()
        mixed()
        await env.requests_accepted([port])
        await env.drain()

        # reserved bursts in flight when it becomes best-effort again
        for k in range(4):
            port.read(scratch(0, area + 128 + 32 * k), length=31, txid=k % 2)
            port.write(scratch(0, area + 8 * k), [lane_image(rng) for _ in range(8)], length=7, txid=k % 2)
        await env.requests_accepted([port])
        await modes.part(0, PartitionMode(), table=(1, 1, [0]))
        await modes.port_classes(reserved=0)
        off = await modes.frame()
        background()
        mixed()
        await env.drain()
        checked = monitor.check(on + 1, off)
        if checked < 10:
            raise TestFailure("only %d reserved bursts were timed" % checked)
        env.ports[1].set_backpressure(0.25, 0.25)

    await each_seed(dut, body, lookups=True)


def small_cube(base_row):
    return CubeLayout(bins=128, chirps=64, chans=1, elem=4, r0=0, rn=16, c0=0, cn=8, v0=0, vn=1, base_row=base_row)


@cocotb.test()
async def frame_start_mid_burst(dut):
    """a frame start inside a burst changing the split, then the SRAM cube base row: one burst, one layout"""

    async def body(env, index):
        b, rng = env.build, env.rng
        port = env.ports[0]
        port.set_backpressure(0.5, 0.6)
        modes = Modes(env)

        async def read_straddles(txn):
            while not txn.beats:
                await RisingEdge(env.dut.clk)
            await modes.frame()
            if txn.done.is_set():
                raise TestFailure("the read burst ended before the frame start")

        async def write_straddles(txn):
            while port.w.count() > 100:
                await RisingEdge(env.dut.clk)
            await modes.frame()
            if port.w.idle():
                raise TestFailure("the write burst ended before the frame start")

        async def split(value):
            await modes.part(0, cache_mode(value, 0x0F00, 0xF000))
            await modes.frame()
            await handover_done(env, 0)

        # split 16 to 8 under a read burst over rows 112 to 143, then a write burst
        for k in range(16):
            env.ports[1].write(scratch(0, 448 + 8 * k), [lane_image(rng) for _ in range(8)], length=7, txid=k % 4)
        await env.drain()
        await env.apb.write_ok(HANDOVER_STATUS, 0xFF)
        await modes.part(0, cache_mode(8, 0x0F00, 0xF000))
        await read_straddles(port.read(scratch(0, 448), length=127, txid=1))
        await handover_done(env, 0)
        await env.drain()
        await split(16)
        await modes.part(0, cache_mode(8, 0x0F00, 0xF000))
        await write_straddles(port.write(scratch(0, 448), [lane_image(rng) for _ in range(128)], length=127, txid=2))
        await handover_done(env, 0)
        await env.drain()
        port.read(scratch(0, 448), length=127, txid=1)
        await env.drain()
        await split(16)
        port.read(scratch(0, 448), length=127, txid=1)
        await env.drain()

        # cube base row 0 to 64 under a range-major sweep of the block
        for k in range(32):
            env.ports[1].write(scratch(0, 32 * k), [lane_image(rng) for _ in range(32)], length=31, txid=k % 4)
        await env.drain()
        for base_row, nxt in ((0, 64), (64, 0)):
            await modes.part(0, replace(PartitionMode(), cube=small_cube(base_row)))
            await modes.frame()
            await modes.part(0, replace(PartitionMode(), cube=small_cube(nxt)))
            await read_straddles(port.read(SRAM_CUBE_BASE, length=127, txid=3))
            await env.drain()
            port.read(SRAM_CUBE_BASE, length=127, txid=3)
            await env.drain()
            await modes.part(0, replace(PartitionMode(), cube=small_cube(base_row)))
            await write_straddles(port.write(SRAM_CUBE_BASE, [lane_image(rng) for _ in range(128)], length=127, txid=0))
            await env.drain()
            for k in range(4):
                port.read(scratch(0, 4 * base_row + 32 * k), length=31, txid=1)
                port.read(scratch(0, 4 * nxt + 32 * k), length=31, txid=1)
            await env.drain()
        port.set_backpressure(0.25, 0.25)

    await each_seed(dut, body)


@cocotb.test()
async def atomic_joins_miss(dut):
    """atomics to a sector, and to its neighbour, while a line miss to it is outstanding"""

    async def body(env, index):
        b, rng = env.build, env.rng
        await cache_modes(env)
        base = 4096 * (index + 1)
        for k, first in enumerate(("rd", "wr", "rd", "wr")):
            line = base + 16 * k + rng.randrange(16)
            sector = rng.randrange(4)
            await dram_load(env, 3, 0, [base + 16 * (400 + j) + k for j in range(64)], 16, rng)
            if first == "rd":
                miss = env.ports[0].read(part_line_addr(b, 0, line, sector), cache=ALLOC, txid=k)
            else:
                miss = env.ports[0].write(part_line_addr(b, 0, line, sector, 4), [lane_image(rng)], size=2, cache=ALLOC, txid=k)
            await env.requests_accepted(env.ports[:1])
            await env.clocks(20)
            if miss.done.is_set():
                raise TestFailure("the line miss finished before the atomics were sent")
            size = 2 + k % 2
            for j in range(3):
                op = rng.randrange(1, 8)
                image = rng.getrandbits(256)
                env.ports[1].write(part_line_addr(b, 0, line, sector, 8 * j), [image], size=size, user=op, cache=ALLOC, txid=j)
                env.ports[2].write(part_line_addr(b, 0, line, sector ^ 1, 8 * j), [image], size=size, user=op, cache=ALLOC, txid=j)
            await env.drain()
            await env.wait_txn(env.ports[1].read(part_line_addr(b, 0, line, sector), cache=ALLOC))
            await env.wait_txn(env.ports[1].read(part_line_addr(b, 0, line, sector ^ 1), cache=NO_ALLOC))

    await each_seed(dut, body, lookups=True)


@cocotb.test()
async def atomics_one_dram_word(dut):
    """atomics from every port to one DRAM word, allocating on a line miss and non-allocating"""

    async def body(env, index):
        b, rng, model = env.build, env.rng, env.model
        await cache_modes(env)
        base = 4096 * (index + 1)
        for k, cache in enumerate((ALLOC, NO_ALLOC, ALLOC, NO_ALLOC)):
            size = 3 - k // 2
            nbytes = 1 << size
            chan = k % b.chans
            addr = dram_addr(b, chan, base + 16 * k + rng.randrange(16), rng.randrange(4), nbytes * rng.randrange(32 // nbytes))
            offset = addr % 32
            initial = peek(model, addr) >> (8 * offset) & ((1 << 8 * nbytes) - 1)
            sent = []
            for port in env.ports:
                mine = []
                for j in range(3):
                    op = rng.choice((1, 1, 4, 5, 6, 7))
                    operand = rng.getrandbits(8 * nbytes) if op != 7 or rng.random() < 0.3 else initial
                    swap_value = rng.getrandbits(8 * nbytes)
                    image = operand << (8 * offset) | swap_value << (8 * ((offset + 16) % 32))
                    txn = port.write(addr, [image], size=size, user=op, cache=cache, txid=j)
                    txn.expected_old = None
                    mine.append((op, operand, swap_value, txn))
                sent.append(mine)
            await env.drain()
            if any(t.resp != OKAY for mine in sent for _, _, _, t in mine):
                raise TestFailure("an atomic was not answered OKAY")
            ops = [[(o, a, s, t.old) for o, a, s, t in mine] for mine in sent]
            final = env.ports[0].read(addr, size=size, cache=cache)
            final.expected = [(beat, None) for beat, _ in final.expected]
            await env.wait_txn(final)
            value = final.beats[0][0] >> (8 * offset) & ((1 << 8 * nbytes) - 1)
            if not serializations_exist(initial, value, ops, nbytes):
                raise TestFailure("old values and final 0x%x fit no serialization: %s" % (value, ops))
            # the model serialized in issue order; take the block's order from here on
            target = model.decode(0, addr)
            model.write(0, addr, value << (8 * offset), ((1 << nbytes) - 1) << offset, alloc=cache == ALLOC)
            if cache != ALLOC:
                model.dram_writes[(target.chan, target.dsec)] -= 1

    await each_seed(dut, body, lookups=True)


@cocotb.test()
async def ratio_walks_three_ratios(dut):
    """the ratio controller moves 1:1 to 1:7 to 1:3 to 1:1 with CPU and accelerator traffic, walking the ways that change class"""

    async def body(env, index):
        b, rng, model = env.build, env.rng, env.model
        interval = 32
        await cache_modes(env, ratio=(True, 32, 96, interval), parts=[0], accel=1 << 2)
        base = 4096 * (index + 1)
        cpu_sets = rng.sample(range(16), 6)
        acc_sets = rng.sample(range(16), 6)
        ratios = []

        async def cpu_phase(tag):
            await cpu_fill(env, 0, 0, base + 16 * 8 * tag, cpu_sets, 4)

        async def acc_phase(tag, misses):
            lines = [base + 16 * (200 + 8 * tag + j) + acc_sets[j % 6] for j in range(misses)]
            hot = []
            for k in range(interval):
                if k < misses:
                    addr = part_line_addr(b, 0, lines[k], 0)
                    hot.append(addr)
                else:
                    addr = rng.choice(hot) if hot else None
                    if addr is None:
                        raise TestFailure("no line to hit")
                    target = model.decode(2, addr)
                    if not model.caches[0].resident(target.dsec, target.slice):
                        addr = hot[-1]
                await env.wait_txn(access(env, 2, addr))
            ratios.append(model.ratios[0].ratio)
            env.dut._log.info("interval ends at lookup %d, cycle %d, ratio 1:%d", len(model.lookups), env.cycle, ratios[-1])
            await env.clocks(600)
            while (await env.apb.read_ok(STATUS)) >> HANDOVER_BUSY_BIT & 1:
                await env.clocks(32)

        await cpu_phase(0)
        await acc_phase(0, 2)
        await cpu_phase(1)
        await acc_phase(1, 8)
        await cpu_phase(2)
        await acc_phase(2, 16)
        await cpu_phase(3)
        if ratios != [7, 3, 1]:
            raise TestFailure("stimulus gave the model ratios %s, not 1:7, 1:3, 1:1" % ratios)
        for line in sorted(lines_in_ways(model, 0, range(8, 16)))[:12]:
            env.ports[0 if rng.random() < 0.5 else 2].read(part_line_addr(b, 0, line, 0), length=3, cache=NO_ALLOC)
            await env.drain()

    await each_seed(dut, body, lookups=True)


async def handover_idle(env):
    await env.clocks(8)
    while (await env.apb.read_ok(STATUS)) >> HANDOVER_BUSY_BIT & 1:
        await env.clocks(16)


async def check_way_registers(env, split, cpu, acc, ratio_word, interval):
    """Active way policy registers of partition 0 against the armed values."""
    want = {SPLIT: split, WAY_MASK: cpu | acc << 16, WAY_RATIO: ratio_word, WAY_INTERVAL: interval}
    for offset, value in want.items():
        active = await env.apb.read_ok(part_reg(0, offset) + 0x400)
        if active != value:
            raise TestFailure("active register 0x%03x holds 0x%x, 0x%x was armed" % (offset, active, value))


def check_class_ways(env, what):
    """Class ways of partition 0 at the walk unit of each slice against the lookup monitor's model."""
    env.check()
    expected = env.lookup_monitor.caches[0].mode
    for slice in range(2):
        walk = env.dut.u_mss.g_part[0].u_partition.g_slice[slice].u_cache.u_walk
        seen = int(walk.cpu_ways.value), int(walk.acc_ways.value)
        if seen != (expected.ways(False), expected.ways(True)):
            raise TestFailure("%s: class ways 0x%04x and 0x%04x in slice %d, the model has 0x%04x and 0x%04x"
                              % ((what,) + seen + (slice, expected.ways(False), expected.ways(True))))


@cocotb.test()
async def ratio_decision_at_disable(dut):
    """a frame start that disables the ratio controller one cycle before to four cycles after the interval's last lookup leaves the compare stage"""
    env = await started(dut, 53, backpressure=False)
    monitor = env.monitor_lookups()
    b, model = env.build, env.model
    modes = Modes(env)
    cpu, acc = 0x0F00, 0xF000
    interval = 8
    slices = [dut.u_mss.g_part[0].u_partition.g_slice[slice].u_cache for slice in range(2)]
    compares = []
    handshakes = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for cache in slices:
                tag = cache.u_tag
                if int(tag.c_valid.value) and int(tag.c_advance.value) and not int(tag.c_walk.value):
                    if monitor.unpack(int(tag.c_req.value))["accel"]:
                        compares.append(env.cycle)
            if int(dut.s2_axi_arvalid.value) and int(dut.s2_axi_arready.value):
                handshakes.append(env.cycle)

    def thresholds(target, lookups, misses):
        for low, high in ((80, 96), (32, 96), (16, 32)):
            if RatioController(low, high, lookups).decide(lookups, misses) == target:
                return low, high
        raise TestFailure("no thresholds decide ratio %d" % target)

    cocotb.start_soon(watch())
    await modes.part(0, cache_mode(8, cpu, acc), ratio=(False, 32, 96, interval))
    await modes.port_classes(accel=1 << 2)
    await modes.frame()
    await handover_idle(env)

    latency = None
    for case, offset in enumerate(range(-1, 5)):
        base = 1024 * (case + 1)
        timed = monitor.caches[0]
        before = timed.share_log2
        target = RATIO_1_7 if before != RATIO_1_7 else RATIO_1_3
        low, high = thresholds(target, interval, 2)

        # dirty cpu lines, then the controller enabled with a fresh interval
        for j in range(4):
            await env.wait_txn(access(env, 0, part_line_addr(b, 0, base + 16 * j + j, j % 4), write=True))
        await modes.part(0, cache_mode(8, cpu, acc), ratio=(True, low, high, interval))
        await modes.frame()
        await handover_idle(env)

        # two line misses and hits up to the interval's last lookup
        lines = [part_line_addr(b, 0, base + 100 + 17 * j, 0) for j in range(2)]
        for k in range(interval - 1):
            write = k < 2 or k % 2 == 1
            mark = len(handshakes)
            await env.wait_txn(access(env, 2, lines[k % 2], write=write))
            if not write:
                measured = compares[-1] - handshakes[mark]
                if latency is not None and measured != latency:
                    raise TestFailure("accelerator read reached the compare stage %d cycles after its AR, %d before"
                                      % (measured, latency))
                latency = measured
        await modes.part(0, cache_mode(8, cpu, acc), ratio=(False, low, high, interval))
        await env.clocks(4)

        # the last lookup, with the frame start placed from its AR handshake
        mark = len(handshakes)
        txn = access(env, 2, lines[1], write=False)
        while len(handshakes) == mark:
            await RisingEdge(dut.clk)
        pin_wanted = handshakes[mark] + latency + offset
        if env.cycle >= pin_wanted - 1:
            raise TestFailure("AR handshake in cycle %d leaves no time for a frame start in cycle %d"
                              % (handshakes[mark], pin_wanted))
        while env.cycle < pin_wanted - 1:
            await RisingEdge(dut.clk)
        pin, _ = await env.pulse("frame_start")
        modes.applied()
        await env.wait_txn(txn)
        last = compares[-1]
        if pin != pin_wanted or pin - last != offset:
            raise TestFailure("frame start in cycle %d and last lookup in cycle %d, %d cycles apart wanted"
                              % (pin, last, offset))
        await handover_idle(env)
        counted = offset >= 0
        kept = timed.share_log2
        env.dut._log.info("frame start %d cycles after the interval's last lookup (cycle %d): decision %s, ratio "
                          "1:%d kept, 1:%d before", offset, last, "counted" if counted else "not counted",
                          (1 << kept) - 1, (1 << before) - 1)
        if kept != (target if counted else before):
            raise TestFailure("the model keeps ratio 1:%d, the specification gives 1:%d"
                              % ((1 << kept) - 1, (1 << (target if counted else before)) - 1))
        await check_way_registers(env, 8, cpu, acc, low << 8 | high << 16, interval)
        check_class_ways(env, "controller disabled")

        # enabled again, the kept ratio gives the class ways, and both classes allocate in them
        await modes.part(0, cache_mode(8, cpu, acc), ratio=(True, low, high, 1024))
        await modes.frame()
        await handover_idle(env)
        await check_way_registers(env, 8, cpu, acc, 1 | low << 8 | high << 16, 1024)
        check_class_ways(env, "controller enabled again")
        if monitor.caches[0].mode != Mode(8, *ratio_masks(8, kept)):
            raise TestFailure("the model's modes %s are not those of ratio 1:%d" % (monitor.caches[0].mode, (1 << kept) - 1))
        for j in range(6):
            port = 2 if j % 2 else 0
            await env.wait_txn(access(env, port, part_line_addr(b, 0, base + 200 + 16 * j + 3 * j, 1), write=j < 4))
        await modes.part(0, cache_mode(8, cpu, acc), ratio=(False, low, high, interval))
        await modes.frame()
        await handover_idle(env)
        await env.check_lookups()

    # Every way leaves the cache, so the model's DRAM image is complete. Its untimed cache counts
    # the interval's last lookup at issue, so DRAM traffic is checked by the lookup monitor alone.
    await modes.part(0, cache_mode(16, cpu, acc), ratio=(False, 32, 96, interval))
    await modes.frame()
    await handover_idle(env)
    await check_quiet(env)


class RatioIntervals:
    """Accelerator lookups of port 2 counted by the ratio controller of partition 0 at split 8, with
    thresholds 32 and 96."""

    CPU, ACC = 0x0F00, 0xF000
    LOW, HIGH = 32, 96

    def __init__(self, env):
        self.env = env
        self.monitor = env.monitor_lookups()
        self.timed = self.monitor.caches[0]
        self.modes = Modes(env)
        self.used = [0] * env.build.sets
        self.busy = []
        cocotb.start_soon(self._watch())

    @classmethod
    async def started(cls, dut, seed):
        run = cls(await started(dut, seed))
        await run.modes.part(0, cache_mode(8, cls.CPU, cls.ACC), ratio=(False, cls.LOW, cls.HIGH, 200))
        await run.modes.port_classes(accel=1 << 2)
        await run.modes.frame()
        await handover_idle(run.env)
        return run

    async def _watch(self):
        env = self.env
        while True:
            await RisingEdge(env.dut.clk)
            await ReadOnly()
            if int(self.monitor.handover[0].value):
                self.busy.append(env.cycle)

    def fresh(self, set_index):
        self.used[set_index] += 1
        return 16 * (64 + self.used[set_index]) + set_index

    def dirty_in(self, ways):
        return sum(bin(tags.sector_dirty[w]).count("1") for tags in self.timed.sets for w in range(WAYS)
                   if ways >> w & 1 and tags.valid[w])

    def sets(self, count):
        return self.env.rng.sample(range(self.env.build.sets), count)

    async def interval(self, length):
        """A frame start that keeps the controller enabled and sets the interval, with nothing counted."""
        await self.modes.part(0, cache_mode(8, self.CPU, self.ACC), ratio=(True, self.LOW, self.HIGH, length))
        await self.modes.frame()
        await handover_idle(self.env)
        await check_way_registers(self.env, 8, self.CPU, self.ACC, 1 | self.LOW << 8 | self.HIGH << 16, length)
        if self.timed.ratio.lookups:
            raise TestFailure("the model holds %d lookups at the start of an interval" % self.timed.ratio.lookups)

    async def cpu_dirty(self, per_set):
        env, rng = self.env, self.env.rng
        for s in self.sets(6):
            for j in range(per_set):
                addr = part_line_addr(env.build, 0, self.fresh(s), rng.randrange(4))
                await env.wait_txn(env.ports[0].write(addr, [lane_image(rng)], cache=ALLOC))

    async def count(self, lookups, misses, sets):
        """Accelerator writes to fresh lines, then FIXED read bursts that hit the last of them."""
        env = self.env
        mark = len(self.busy)
        hot = None
        for k in range(misses):
            hot = part_line_addr(env.build, 0, self.fresh(sets[k % len(sets)]), 0)
            await env.wait_txn(env.ports[2].write(hot, [lane_image(env.rng)], cache=ALLOC))
        done = misses
        while done < lookups:
            beats = min(16, lookups - done)
            await env.wait_txn(env.ports[2].read(hot, length=beats - 1, burst=0, cache=ALLOC))
            done += beats
        if self.busy[mark:]:
            raise TestFailure("HANDOVER_BUSY in cycle %d while %d lookups were counted" % (self.busy[mark], lookups))
        return hot

    async def last(self, hot, counted, misses, target, lowered=None):
        """The counted lookups must have made no decision. A frame start may set a new interval,
        and the next accelerator lookup must then end the interval with the decision target."""
        env, timed = self.env, self.timed
        before = timed.share_log2
        decisions = len(timed.ratio.decisions)
        if (timed.ratio.lookups, timed.ratio.misses) != (counted, misses):
            raise TestFailure("the model counted %d lookups and %d misses, the stimulus made %d and %d"
                              % (timed.ratio.lookups, timed.ratio.misses, counted, misses))
        if RatioController(self.LOW, self.HIGH).decide(counted + 1, misses) != target or target == before:
            raise TestFailure("%d misses in %d lookups do not move the ratio from 1:%d to 1:%d"
                              % (misses, counted + 1, (1 << before) - 1, (1 << target) - 1))
        walked = timed.mode.cpu_mask ^ Mode(8, *ratio_masks(8, target)).cpu_mask
        written = self.dirty_in(walked)
        if not written:
            raise TestFailure("no dirty sector in the ways 0x%04x that change class" % walked)
        if lowered is not None:
            await self.modes.part(0, cache_mode(8, self.CPU, self.ACC), ratio=(True, self.LOW, self.HIGH, lowered))
            await self.modes.frame()
            await check_way_registers(env, 8, self.CPU, self.ACC, 1 | self.LOW << 8 | self.HIGH << 16, lowered)
        mark = len(self.busy)
        await env.wait_txn(env.ports[2].read(hot, cache=ALLOC))
        await handover_idle(env)
        if len(timed.ratio.decisions) != decisions + 1 or timed.share_log2 != target:
            raise TestFailure("the model made decisions %s after lookup %d, 1:%d expected"
                              % (timed.ratio.decisions[decisions:], counted + 1, (1 << target) - 1))

        # the walk begins four cycles after the lookup leaves the compare stage
        cycle = [c for c, chan, _, _ in self.monitor.trace if chan // 2 == 0][-1]
        busy = self.busy[mark:]
        if not busy or busy[0] != cycle + 5:
            raise TestFailure("lookup %d left the compare stage in cycle %d, HANDOVER_BUSY from cycle %s, %d expected"
                              % (counted + 1, cycle, busy[0] if busy else "none", cycle + 5))
        env.dut._log.info("interval of %d ends at lookup %d (cycle %d): ratio 1:%d to 1:%d, %d dirty sectors walked",
                          timed.ratio.interval, counted + 1, cycle, (1 << before) - 1, (1 << target) - 1, written)
        check_class_ways(env, "after lookup %d" % (counted + 1))
        await env.check_lookups()

    async def finish(self):
        """Every way leaves the cache, so the DRAM image of the model is complete."""
        await self.modes.part(0, cache_mode(16, self.CPU, self.ACC), ratio=(False, self.LOW, self.HIGH, 200))
        await self.modes.frame()
        await handover_idle(self.env)
        await finish_dram(self.env)


@cocotb.test()
async def ratio_interval_lowered(dut):
    """frame starts that lower the ratio interval below the accelerator lookups already counted, or to one past them, and an interval of zero that never ends"""
    run = await RatioIntervals.started(dut, 59)

    # 200 lowered to 40 after 120 lookups, then a full interval of 40
    await run.interval(200)
    await run.cpu_dirty(4)
    hot = await run.count(120, 4, run.sets(4))
    await run.last(hot, 120, 4, RATIO_1_7, lowered=40)
    hot = await run.count(39, 8, run.sets(1))
    await run.last(hot, 39, 8, RATIO_1_3)

    # lowered to one past the count, and to the count itself
    for lowered, misses, target, cpu_lines in ((121, 4, RATIO_1_7, 2), (120, 20, RATIO_1_3, 0)):
        await run.interval(200)
        await run.cpu_dirty(cpu_lines)
        hot = await run.count(120, misses, run.sets(2))
        await run.last(hot, 120, misses, target, lowered=lowered)

    # no decision and no walk in 300 lookups
    await run.interval(0)
    await run.count(300, 6, run.sets(2))
    await run.finish()


@cocotb.test()
async def ratio_interval_zero(dut):
    """300 accelerator lookups in an interval of zero, which counts nothing, then a frame start that sets an interval of 40, which its 40th lookup must end"""
    run = await RatioIntervals.started(dut, 67)
    await run.interval(0)
    await run.cpu_dirty(4)
    await run.count(300, 6, run.sets(2))
    await run.interval(40)
    hot = await run.count(39, 4, run.sets(2))
    await run.last(hot, 39, 4, RATIO_1_7)
    await run.finish()


@cocotb.test()
async def frame_start_at_handover_end(dut):
    """a second frame start whose next cycle falls two cycles before to two cycles after the end of a hand-over"""
    env = await started(dut, 41)
    model = env.model
    modes = Modes(env)
    cpu, acc = 0x0F00, 0xF000
    probe = scratch(0, 4 * 10 * env.build.sets)
    busy = {}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            busy[env.cycle] = int(dut.u_mss.handover_busy.value) & 1

    def end_after(start):
        for cycle in range(start + 1, env.cycle):
            if busy.get(cycle - 1) and not busy.get(cycle, 1):
                return cycle
        raise TestFailure("no hand-over ended between cycles %d and %d" % (start, env.cycle))

    async def idle():
        await env.clocks(4)
        while await env.apb.read_ok(STATUS) >> HANDOVER_BUSY_BIT & 1:
            await env.clocks(8)
        model.end_handover(0)
        status = await env.apb.read_ok(HANDOVER_STATUS)
        await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
        return status

    async def expect(split, deferred, what):
        status = await idle()
        if status >> 8 & 1 != deferred:
            raise TestFailure("%s: SPLIT_DEFERRED %d, expected %d" % (what, status >> 8 & 1, deferred))
        active = await env.apb.read_ok(part_reg(0, SPLIT) + 0x400)
        if active != split:
            raise TestFailure("%s: active split %d, expected %d" % (what, active, split))
        await env.wait_txn(env.ports[1].read(probe))

    async def settle(split):
        await modes.part(0, cache_mode(split, cpu, acc))
        await modes.frame()
        await idle()

    cocotb.start_soon(watch())
    await settle(8)

    # length of the walk from split 8 to 10, from the frame start to the first cycle without HANDOVER_BUSY
    await modes.part(0, cache_mode(10, cpu, acc))
    start = await modes.frame()
    await idle()
    length = end_after(start) - start
    env.dut._log.info("walk of split 8 to 10 ends %d cycles after its frame start", length)
    await settle(8)

    # the walk alone ends in the same cycle after the same frame start, so the second pulse is
    # placed by that length, and the rule gives the outcome from HANDOVER_BUSY in its next cycle
    for offset in range(-2, 3):
        await modes.part(0, cache_mode(10, cpu, acc))
        start = await modes.frame()
        await env.apb.write_ok(part_reg(0, SPLIT), 12)
        await env.apb.write_ok(ARM, 1)
        target = start + length - 1 + offset
        if env.cycle >= target - 1:
            raise TestFailure("walk of %d cycles too short to arm the second frame start" % length)
        while env.cycle < target - 1:
            await RisingEdge(dut.clk)
        pulse, _ = await env.pulse("frame_start")
        await env.clocks(2)
        if pulse != target:
            raise TestFailure("second frame start in cycle %d, %d wanted" % (pulse, target))
        met = busy[pulse + 1] == 1
        if met != (offset < 0):
            raise TestFailure("HANDOVER_BUSY %d in the cycle after a frame start %d cycles from the end of the walk"
                              % (busy[pulse + 1], offset))
        what = "frame start with its next cycle %d cycles from the end of the walk" % offset
        if not met:
            model.apply_mode(0, cache_mode(12, cpu, acc))
        await expect(10 if met else 12, int(met), what)

        # a kept split goes in at the next frame start, armed or not
        if met:
            await env.pulse("frame_start")
            model.apply_mode(0, cache_mode(12, cpu, acc))
            await expect(12, 0, what + ", next frame start")
        await settle(8)

    await env.drain()
