import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import FallingEdge

from pkg_layout import pack, pack_array, part_fields, width
from route_common import build, start

SCRATCH_BASE = 0x10_0000_0000
SRAM_CUBE_BASE = 0x20_0000_0000
DRAM_CUBE_BASE = 0x30_0000_0000
SCRATCH_WINDOW = 1 << 21
CUBE_WINDOW = 1 << 30
LATENCY = 3


def log2_ceil(x):
    return (x - 1).bit_length()


class Decoder:
    """Sector address decode written from the address map of the interface specification."""

    def __init__(self, b):
        self.b = b

    def linear(self, addr):
        b = self.b
        chunk = addr >> 11
        c = b.chan_log2
        channel = 0
        x = chunk
        while x:
            channel ^= x & ((1 << c) - 1)
            x >>= c
        dsec = ((chunk >> c) << 6) | ((addr >> 5) & 63)
        return ("dram", channel, dsec, 0, 0, 0)

    def coords(self, cube, order, offset):
        R = (1 << cube["bins_log2"]) * (8 if cube["elem8"] else 4) // 32
        C = 1 << cube["chirps_log2"]
        V = cube["chans"]
        wr, wc, wv = log2_ceil(R), log2_ceil(C), log2_ceil(V)
        widths = [(wr, wv, wc), (wc, wr, wv), (wv, wr, wc)][order]
        x = offset >> 5
        vals = []
        for w in widths:
            vals.append(x & ((1 << w) - 1))
            x >>= w
        if x:
            return None
        if order == 0:
            r, v, c = vals
        elif order == 1:
            c, r, v = vals
        else:
            v, r, c = vals
        if r >= R or c >= C or v >= V:
            return None
        return r, c, v, R

    def decode(self, addr, modes):
        b = self.b
        window = addr >> 36
        if window == 0:
            if addr >= 1 << b.dram_linear_log2:
                return ("decerr",)
            return self.linear(addr)
        if window == 1:
            k = (addr - SCRATCH_BASE) // SCRATCH_WINDOW
            if k >= b.parts:
                return ("decerr",)
            n = (addr % SCRATCH_WINDOW) >> 5
            if n >= 4 * modes[k]["split"] * b.sets:
                return ("decerr",)
            row = n >> 2
            return ("sram", k, (n ^ row) & 3, row)
        if window in (2, 3):
            index = (addr >> 30) & 0x3F
            k, order = index >> 2, index & 3
            if k >= b.parts or order == 3:
                return ("decerr",)
            mode = modes[k]
            cube = mode["cube"]
            found = self.coords(cube, order, addr % CUBE_WINDOW)
            if found is None:
                return ("decerr",)
            r, c, v, R = found
            if window == 2:
                rr, cc, vv = r - cube["blk_r0"], c - cube["blk_c0"], v - cube["blk_v0"]
                rn, cn, vn = 1 << cube["blk_rn_log2"], cube["blk_cn"], cube["blk_vn"]
                if not (0 <= rr < rn and 0 <= cc < cn and 0 <= vv < vn):
                    return ("decerr",)
                n = (cc * vn + vv) * rn + rr
                row = cube["base_row"] + (n >> 2)
                if row >= mode["split"] * b.sets:
                    return ("decerr",)
                return ("sram", k, (((n & 1) << 1 | (n >> 1) & 1) ^ cc ^ vv) & 3, row)
            tr, tc, tv = cube["tile_r_log2"], cube["tile_c_log2"], cube["tile_v_log2"]
            rt = R >> tr
            vt = -(-cube["chans"] // (1 << tv))
            tile = ((c >> tc) * vt + (v >> tv)) * rt + (r >> tr)
            u = (((c % (1 << tc)) * (1 << tv) + v % (1 << tv)) * (1 << tr)) + r % (1 << tr)
            if cube["compress"]:
                # a compressed block is one half of a sector, two tiles to a 2 KiB row
                dram_addr = (cube["dram_base"] << 11) + tile * 1024 + (u >> 1) * 32
            else:
                dram_addr = (cube["dram_base"] << 11) + tile * 2048 + u * 32
            if dram_addr >= 1 << b.dram_linear_log2:
                return ("decerr",)
            target = self.linear(dram_addr)
            if cube["compress"]:
                return target[:3] + (1, u & 1, cube["elem8"])
            return target
        return ("decerr",)


def random_cube(rng, b, split):
    bins_log2 = rng.randint(7, 10)
    chirps_log2 = rng.randint(6, 9)
    chans = rng.choice([1, 2, 3, 4, 5, 7, 12, 64, 192, 255, 256, rng.randint(1, 256)])
    elem8 = rng.randint(0, 1)
    R = (1 << bins_log2) * (8 if elem8 else 4) // 32
    C = 1 << chirps_log2
    # mostly legal blocks inside the cube, sometimes odd extents
    rn_log2 = rng.choice([2, 3, 4, 5, 6, 7, 8, rng.randint(0, 15)])
    r0 = rng.randint(0, max(0, R - 1)) if rng.random() < 0.3 else 0
    c0 = rng.randint(0, C - 1) if rng.random() < 0.3 else 0
    v0 = rng.randint(0, min(chans, 255) - 1) if rng.random() < 0.3 else 0
    cn = rng.choice([C, rng.randint(0, 1023), rng.randint(1, C)])
    vn = rng.choice([chans, rng.randint(0, 511), rng.randint(1, chans)])
    rows = split * b.sets
    base_row = rng.choice([0, rng.randint(0, (1 << b.row_w) - 1), rng.randint(0, max(0, rows - 1))])
    tr = rng.randint(0, 6)
    tc = rng.randint(0, 6 - tr)
    tv = 6 - tr - tc
    dram_top = 1 << (b.dram_linear_log2 - 11)
    dram_base = rng.choice([0, rng.randint(0, dram_top - 1), rng.randint(0, (1 << 29) - 1)])
    if rng.random() < 0.5:
        # a small block that fits the reduced scratchpad
        rn_log2 = rng.randint(2, 4)
        cn = rng.randint(1, 8)
        vn = rng.randint(1, min(chans, 4))
        base_row = rng.randint(0, 16)
    return {
        "bins_log2": bins_log2,
        "chirps_log2": chirps_log2,
        "chans": chans,
        "elem8": elem8,
        "compress": rng.randint(0, 1),
        "blk_r0": r0,
        "blk_rn_log2": rn_log2,
        "blk_c0": c0,
        "blk_cn": cn,
        "blk_v0": v0,
        "blk_vn": vn,
        "base_row": base_row,
        "dram_base": dram_base,
        "tile_r_log2": tr,
        "tile_c_log2": tc,
        "tile_v_log2": tv,
    }


def random_mode(rng, b):
    split = rng.choice([0, 2, 4, 8, 16, 2 * rng.randint(0, 8)])
    return {"split": split, "cube": random_cube(rng, b, split)}


def encode(cube, order, r, c, v):
    R = (1 << cube["bins_log2"]) * (8 if cube["elem8"] else 4) // 32
    wr, wc, wv = log2_ceil(R), log2_ceil(1 << cube["chirps_log2"]), log2_ceil(cube["chans"])
    fields = [((r, wr), (v, wv), (c, wc)), ((c, wc), (r, wr), (v, wv)), ((v, wv), (r, wr), (c, wc))]
    x, shift = 0, 0
    for val, w in fields[order]:
        x |= val << shift
        shift += w
    return x << 5


def random_addr(rng, b, modes):
    kind = rng.random()
    byte = rng.randint(0, 31)
    if kind < 0.15:
        top = 1 << b.dram_linear_log2
        return rng.choice([rng.randint(0, top - 1), rng.randint(0, 0x10_0000_0000 - 1), top - 32, top])
    if kind < 0.30:
        k = rng.randint(0, b.parts) if rng.random() < 0.2 else rng.randint(0, b.parts - 1)
        limit = 4 * modes[min(k, b.parts - 1)]["split"] * b.sets
        n = rng.choice([rng.randint(0, max(0, limit - 1)), limit, rng.randint(0, 65535)])
        return SCRATCH_BASE + k * SCRATCH_WINDOW + (n % 65536) * 32 + byte
    if kind < 0.9:
        window = SRAM_CUBE_BASE if rng.random() < 0.6 else DRAM_CUBE_BASE
        k = rng.randint(0, b.parts) if rng.random() < 0.05 else rng.randint(0, b.parts - 1)
        order = 3 if rng.random() < 0.03 else rng.randint(0, 2)
        cube = modes[min(k, b.parts - 1)]["cube"]
        R = (1 << cube["bins_log2"]) * (8 if cube["elem8"] else 4) // 32
        C = 1 << cube["chirps_log2"]
        V = cube["chans"]
        if rng.random() < 0.7:
            r0, rn = cube["blk_r0"], 1 << cube["blk_rn_log2"]
            c0, cn = cube["blk_c0"], cube["blk_cn"]
            v0, vn = cube["blk_v0"], cube["blk_vn"]
            r = min(R - 1, r0 + rng.randint(0, max(0, rn - 1)))
            c = min(C - 1, c0 + rng.randint(0, max(0, cn - 1)))
            v = min(V - 1, v0 + rng.randint(0, max(0, vn - 1)))
        else:
            r, c, v = rng.randint(0, R - 1), rng.randint(0, C - 1), rng.randint(0, V - 1)
        offset = encode(cube, order if order < 3 else 0, r, c, v)
        if rng.random() < 0.05:
            offset |= 1 << rng.randint(5, 29)
        if rng.random() < 0.05 and V < (1 << log2_ceil(V)):
            # channel just past the cube, still inside its field
            offset = encode(cube, order if order < 3 else 0, r, c, V)
        return window + (4 * k + order) * CUBE_WINDOW + (offset % CUBE_WINDOW) + byte
    return rng.randint(0, (1 << 40) - 1)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.b = build()
        self.rng = random.Random(seed)
        self.model = Decoder(self.b)
        self.pending = deque()
        self.checked = {"decerr": 0, "sram": 0, "dram": 0, "compressed": 0}
        self.channels = Counter()
        self.errors = 0
        assert int(dut.num_parts.value) == self.b.parts
        assert int(dut.row_w.value) == self.b.row_w

    def set_modes(self, active, prev, parity):
        fields = part_fields(self.b.row_w)
        w = width(fields)
        self.active, self.prev, self.parity = active, prev, parity
        self.dut.cfg_part.value = pack_array([pack(fields, m) for m in active], w)
        self.dut.cfg_part_prev.value = pack_array([pack(fields, m) for m in prev], w)
        self.dut.cfg_frame_parity.value = parity

    def check(self):
        dut = self.dut
        valid = int(dut.out_valid.value)
        expect = self.pending.popleft() if self.pending and self.pending[0][0] == 0 else None
        for item in self.pending:
            item[0] -= 1
        if expect is None:
            assert not valid, "output without a request"
            return
        assert valid, "request lost"
        _, addr, want = expect
        got_decerr = int(dut.out_decerr.value)
        kind = want[0]
        self.checked[kind] += 1
        ok = got_decerr == (kind == "decerr")
        # channel c is slice c % 2 of partition c // 2
        got_channel = 2 * int(dut.out_part.value) + int(dut.out_slice.value)
        if ok and kind == "sram":
            ok = (
                int(dut.out_dram.value) == 0
                and int(dut.out_comp.value) == 0
                and int(dut.out_slice.value) == 0
                and int(dut.out_part.value) == want[1]
                and int(dut.out_quad.value) == want[2]
                and int(dut.out_row.value) == want[3]
            )
        elif ok and kind == "dram":
            ok = (
                int(dut.out_dram.value) == 1
                and got_channel == want[1]
                and int(dut.out_dsec.value) == want[2]
                and int(dut.out_comp.value) == want[3]
            )
            # half and element size only mean something for a compressed block
            if ok and want[3]:
                ok = int(dut.out_half.value) == want[4] and int(dut.out_elem8.value) == want[5]
                self.checked["compressed"] += 1
            if ok:
                self.channels[want[1]] += 1
        if not ok:
            self.errors += 1
            got = (got_decerr, int(dut.out_dram.value), got_channel,
                   int(dut.out_quad.value), int(dut.out_row.value), int(dut.out_dsec.value),
                   int(dut.out_comp.value), int(dut.out_half.value), int(dut.out_elem8.value))
            dut._log.error(f"addr {addr:#012x}: expected {want}, got {got}")
            assert self.errors < 10, "too many mismatches"

    async def cycle(self, addr=None):
        """Check the output of this cycle, then drive one request (or none)."""
        self.check()
        dut = self.dut
        if addr is None:
            dut.in_valid.value = 0
        else:
            epoch = self.rng.randint(0, 1)
            modes = self.active if epoch == self.parity else self.prev
            dut.in_valid.value = 1
            dut.in_addr.value = addr
            dut.in_epoch.value = epoch
            self.pending.append([LATENCY - 1, addr, self.model.decode(addr, modes)])
        await FallingEdge(dut.clk)

    async def drain(self):
        for _ in range(LATENCY + 1):
            await self.cycle()
        assert not self.pending


async def setup(dut, seed):
    dut.in_valid.value = 0
    dut.in_addr.value = 0
    dut.in_epoch.value = 0
    bench = Bench(dut, seed)
    bench.set_modes([random_mode(bench.rng, bench.b) for _ in range(bench.b.parts)],
                    [random_mode(bench.rng, bench.b) for _ in range(bench.b.parts)], 0)
    await start(dut)
    return bench


@cocotb.test()
async def random_windows(dut):
    """Random addresses over every window, layout and order, with mode changes."""
    bench = await setup(dut, 11)
    rng, b = bench.rng, bench.b
    for step in range(60):
        active = [random_mode(rng, b) for _ in range(b.parts)]
        prev = [random_mode(rng, b) for _ in range(b.parts)]
        bench.set_modes(active, prev, step & 1)
        for _ in range(400):
            if rng.random() < 0.1:
                await bench.cycle()
            else:
                await bench.cycle(random_addr(rng, b, active if rng.random() < 0.5 else prev))
    await bench.drain()
    dut._log.info(f"checked {bench.checked}")
    assert bench.errors == 0
    for kind, count in bench.checked.items():
        assert count > 500, f"too few {kind} decodes"


@cocotb.test()
async def cube_sweeps(dut):
    """Every sector of small cubes in all three orders, in both windows."""
    bench = await setup(dut, 12)
    rng, b = bench.rng, bench.b
    layouts = [
        (7, 6, 1, 0, (3, 3, 0)),
        (7, 6, 3, 0, (2, 2, 2)),
        (7, 6, 5, 1, (6, 0, 0)),
        (7, 6, 7, 0, (0, 6, 0)),
        (7, 6, 12, 0, (3, 1, 2)),
        (7, 6, 2, 1, (5, 0, 1)),
    ]
    layouts += [
        (7, 6, 1, 0, (3, 3, 0), 1),
        (7, 6, 4, 1, (2, 2, 2), 1),
        (7, 6, 8, 0, (0, 3, 3), 1),
        (7, 6, 3, 0, (1, 2, 3), 1),
        (7, 6, 64, 0, (0, 0, 6), 1),
        (8, 6, 2, 1, (6, 0, 0), 1),
        (7, 6, 5, 1, (0, 6, 0), 1),
    ]
    for bins_log2, chirps_log2, chans, elem8, (tr, tc, tv), *compress in layouts:
        R = (1 << bins_log2) * (8 if elem8 else 4) // 32
        C = 1 << chirps_log2
        rn_log2 = min(log2_ceil(R), 8)
        cube = {
            "bins_log2": bins_log2,
            "chirps_log2": chirps_log2,
            "chans": chans,
            "elem8": elem8,
            "compress": compress[0] if compress else 0,
            "blk_r0": 0,
            "blk_v0": 0,
            "blk_rn_log2": rn_log2,
            "blk_cn": C // 2,
            "blk_c0": rng.randint(0, C // 2),
            "blk_vn": chans,
            "base_row": rng.randint(0, 8),
            "dram_base": rng.randint(0, 1 << 10),
            "tile_r_log2": tr,
            "tile_c_log2": tc,
            "tile_v_log2": tv,
        }
        modes = [{"split": 16, "cube": cube} for _ in range(b.parts)]
        bench.set_modes(modes, modes, 0)
        k = rng.randint(0, b.parts - 1)
        # a compressed layout changes only the DRAM window, swept over whole tiles
        windows = (DRAM_CUBE_BASE,) if cube["compress"] else (SRAM_CUBE_BASE, DRAM_CUBE_BASE)
        count = min(R * C * chans, 16384) if cube["compress"] else R * C * chans
        for window in windows:
            for order in range(3):
                base = window + (4 * k + order) * CUBE_WINDOW
                for n in range(count):
                    await bench.cycle(base + 32 * n)
    await bench.drain()
    dut._log.info(f"checked {bench.checked}")
    assert bench.errors == 0


@cocotb.test()
async def window_edges(dut):
    """Window bases, ends and the gaps between them, with empty and full scratchpads."""
    bench = await setup(dut, 13)
    rng, b = bench.rng, bench.b
    for split in (0, 2, 16):
        modes = [random_mode(rng, b) for _ in range(b.parts)]
        for m in modes:
            m["split"] = split
        bench.set_modes(modes, modes, 1)
        addrs = []
        for k in range(b.parts + 1):
            base = SCRATCH_BASE + k * SCRATCH_WINDOW
            limit = 32 * 4 * split * b.sets
            addrs += [base, base + limit - 32, base + limit, base + SCRATCH_WINDOW - 32]
            for o in range(4):
                for window in (SRAM_CUBE_BASE, DRAM_CUBE_BASE):
                    cbase = window + (4 * k + o) * CUBE_WINDOW
                    addrs += [cbase, cbase + CUBE_WINDOW - 32, cbase + 32 * rng.randint(0, 4095)]
        top = 1 << b.dram_linear_log2
        addrs += [0, top - 32, top, SCRATCH_BASE - 32, 0x40_0000_0000, (1 << 40) - 32]
        addrs += [0x10_0000_0000 + b.parts * SCRATCH_WINDOW, 0x1F_FFFF_FFE0]
        for addr in addrs:
            await bench.cycle(addr)
    await bench.drain()
    assert bench.errors == 0


@cocotb.test()
async def reset_mid_stream(dut):
    """Requests in flight at reset produce no output, and decode resumes at once."""
    bench = await setup(dut, 14)
    rng, b = bench.rng, bench.b
    for _ in range(50):
        await bench.cycle(random_addr(rng, b, bench.active))
    dut.rst_n.value = 0
    bench.pending.clear()
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.in_valid.value = 0
    for _ in range(200):
        await bench.cycle(random_addr(rng, b, bench.active))
    await bench.drain()
    assert bench.errors == 0


def channel_by_parity(chunk, c):
    """Channel bit j as the parity of chunk index bits j, j + c, j + 2c and so on."""
    channel = 0
    for j in range(c):
        bits, parity = chunk >> j, 0
        while bits:
            parity ^= bits & 1
            bits >>= c
        channel |= parity << j
    return channel


def chunk_in_channel(rng, b, channel):
    """A random chunk of the DRAM linear window whose fold is the given channel."""
    chunk = rng.randrange(1 << (b.dram_linear_log2 - 11))
    return chunk ^ (channel_by_parity(chunk, b.chan_log2) ^ channel)


@cocotb.test()
async def channel_fold_every_channel(dut):
    """DRAM linear and DRAM cube sectors land in every channel, both slices of every partition."""
    bench = await setup(dut, 15)
    rng, b = bench.rng, bench.b
    c = b.chan_log2
    top = b.dram_linear_log2 - 11

    # the two forms of the fold in this bench agree
    for _ in range(2000):
        chunk = rng.randrange(1 << top)
        assert bench.model.linear(chunk << 11)[1] == channel_by_parity(chunk, c)

    # linear: random chunks of each channel, the first and last chunks, and the
    # chunks whose top group is partial
    addrs = []
    for channel in range(b.chans):
        for _ in range(24):
            addrs.append((chunk_in_channel(rng, b, channel) << 11) | (rng.randrange(64) << 5))
    partial = top % c or c
    edges = list(range(4 * b.chans)) + [(1 << top) - 1 - i for i in range(4 * b.chans)]
    edges += [1 << (top - 1), ((1 << partial) - 1) << (top - partial)]
    addrs += [(x << 11) | (rng.randrange(64) << 5) for x in edges]
    rng.shuffle(addrs)
    for addr in addrs:
        await bench.cycle(addr)
    await bench.drain()
    linear = Counter(bench.channels)
    dut._log.info(f"linear sectors per channel {sorted(linear.items())}")
    assert sorted(linear) == list(range(b.chans)) and min(linear.values()) >= 24

    # cube: tiles of 8 x 8 x 1 and 2 x 4 x 8, plain and compressed, in every order
    for tile, compress in (((3, 3, 0), 0), ((1, 2, 3), 0), ((3, 3, 0), 1), ((1, 2, 3), 1)):
        cube = {
            "bins_log2": 7, "chirps_log2": 6, "chans": 8, "elem8": 0, "compress": compress,
            "blk_r0": 0, "blk_v0": 0, "blk_rn_log2": 4, "blk_cn": 64, "blk_c0": 0, "blk_vn": 8,
            "base_row": 0, "dram_base": rng.randrange(1 << (top - 4)),
            "tile_r_log2": tile[0], "tile_c_log2": tile[1], "tile_v_log2": tile[2],
        }
        modes = [{"split": 16, "cube": cube} for _ in range(b.parts)]
        bench.set_modes(modes, modes, 0)
        k = rng.randrange(b.parts)
        for order in range(3):
            bench.channels.clear()
            base = DRAM_CUBE_BASE + (4 * k + order) * CUBE_WINDOW
            # 16 range sectors, 64 chirps and 8 channels, so 128 tiles of 64 sectors
            for n in range(16 * 64 * 8):
                await bench.cycle(base + 32 * n)
            await bench.drain()
            seen = dict(bench.channels)
            assert sorted(seen) == list(range(b.chans)), f"tile {tile} order {order}: channels {seen}"
    dut._log.info(f"checked {bench.checked}")
    assert bench.errors == 0


@cocotb.test()
async def chunk_crossing(dut):
    """Sectors across two 2 KiB boundaries: one slice, the other slice, then another partition."""
    bench = await setup(dut, 16)
    rng, b = bench.rng, bench.b
    c = b.chan_log2
    for _ in range(40):
        # low group zero, so chunks x, x + 1 and x + 2 fold to f, f ^ 1 and f ^ 2
        x = rng.randrange(1 << (b.dram_linear_log2 - 11 - c)) << c
        start = (x << 11) + 2048 - 4 * 32
        addrs = [start + 32 * i for i in range(4 + 64 + 4)]
        channels = [bench.model.linear(a)[1] for a in addrs]
        first, second, third = channels[0], channels[4], channels[-1]
        assert first // 2 == second // 2 and first % 2 != second % 2
        assert third // 2 != first // 2
        for addr in addrs:
            await bench.cycle(addr)
    await bench.drain()
    dut._log.info(f"checked {bench.checked}")
    assert bench.errors == 0
