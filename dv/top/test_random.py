from collections import deque
from dataclasses import replace

import cocotb
from cocotb.triggers import RisingEdge

from compress_stim import pack, random_values
from glg_env import ReadTxn, TestFailure, WriteTxn
from glg_model import FIXED, INCR, WRAP, CubeLayout, PartitionMode, amo_compute, amo_malformed, burst_beats, merge_bresp
from glg_model.bfp import decode as bfp_decode
from glg_model.bfp import encode as bfp_encode
from glg_model.addrmap import DECERR, OKAY, SLVERR
from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE, SCRATCH_BASE, SCRATCH_WINDOW, SRAM_CUBE_BASE, WAYS
from mode_steps import (ARM, ARM_PORT, BASE_ROW, CLASS, CUBE0, CUBE1, CUBE2, CUBE3, HANDOVER_BUSY_BIT,
                        HANDOVER_STATUS, SCRUB_INTERVAL, SPLIT, STATUS, WAY_INTERVAL, WAY_MASK, WAY_RATIO, cube_words, part_reg)
from test_top import dram_addr, serializations_exist, started

DRAM_BASE_LO, DRAM_BASE_HI = 0x018, 0x01C
SECTOR = 32
HALF = 16
HALF_BYTES = (1 << HALF) - 1
CACHE_ATTRS = (0b0000, 0b0011, 0b0100, 0b1000, 0b1111)

# atomic words: bytes 8 to 15 of every atomic sector, never touched by plain writes
AMO_OFFSET = 8
AMO_BYTES = 0xFF << AMO_OFFSET


def key_number(key):
    value = int(key[0] == "dram")
    for x in key[1:]:
        value = value * 1009 + x
    return value


def amo_sector(key):
    return key_number(key) % 3 == 0


def amo_size(key):
    return 3 if key_number(key) // 3 % 2 else 2


def strb_set(mask):
    return [j for j in range(SECTOR) if mask >> j & 1]


class WriteRecord:
    __slots__ = ("port", "seq", "issue", "data", "mask", "txn")

    def __init__(self, port, seq, issue, data, mask, txn):
        self.port = port
        self.seq = seq
        self.issue = issue
        self.data = data
        self.mask = mask
        self.txn = txn


class SectorRecord:
    """Bytes of one sector as known at the last settling point, and the writes and atomics since."""

    def __init__(self):
        self.value = bytearray(SECTOR)
        self.known = (1 << SECTOR) - 1
        self.writes = []
        self.atomics = []
        self.amo_reads = []

    def forget(self):
        self.known = 0
        self.writes = []
        self.atomics = []
        self.amo_reads = []


class Scoreboard:
    """Race-aware contents of every sector touched, keyed as the reference model decodes them.

    A read byte may hold the value of any write not ordered before another write that is
    certainly ahead of the read, or the settled value when no write is certainly ahead. A write
    is certainly ahead of a read when its B handshake came before the read was issued, and one
    write is ordered before another by its stream's issue order or by its B handshake coming
    before the other was issued.

    DRAM sectors that hold compressed blocks are kept as the DRAM holds them, and every write to
    them covers each half whole or not at all. A half is then one of the candidate halves, never a
    mix, so a compressed read must return the model's decode of one candidate, and a raw read the
    bytes of one.
    """

    def __init__(self, env, is_block=lambda key: False):
        self.env = env
        self.is_block = is_block
        self.sectors = {}
        self.seq = [0] * env.build.ports
        self.lowest_split = [WAYS] * env.build.parts
        self.bytes_checked = 0
        self.bytes_raced = 0
        self.words_checked = 0
        self.amo_reads_checked = 0
        self.blocks_checked = 0
        self.blocks_raced = 0
        self.raw_halves_checked = 0

    def amo(self, key):
        return amo_sector(key) and not self.is_block(key)

    def record(self, key):
        rec = self.sectors.get(key)
        if rec is None:
            rec = SectorRecord()
            # rows that were ever cache ways hold stale lines
            if key[0] == "sram" and key[2] >= self.lowest_split[key[1]] * self.env.build.sets:
                rec.known = 0
            self.sectors[key] = rec
        return rec

    def add_write(self, port, key, data, mask, txn):
        self.seq[port] += 1
        raw = data.to_bytes(SECTOR, "little")
        self.record(key).writes.append(WriteRecord(port, self.seq[port], self.env.cycle, raw, mask, txn))

    def latest(self, writes, issue):
        """The writes a read issued in cycle issue may find last, and whether one is certainly ahead."""
        ahead = [w for w in writes if w.txn.b_cycle is not None and w.txn.b_cycle < issue]
        last_issue = max((w.issue for w in ahead), default=-1)
        last_seq = {}
        for w in ahead:
            last_seq[w.port] = max(last_seq.get(w.port, 0), w.seq)
        latest = [w for w in writes if w.seq >= last_seq.get(w.port, 0)
                  and not (w.txn.b_cycle is not None and w.txn.b_cycle < last_issue)]
        return latest, bool(ahead)

    def candidates(self, rec, j, issue, done):
        writes = [w for w in rec.writes if w.mask >> j & 1 and w.issue <= done]
        latest, ahead = self.latest(writes, issue)
        values = {w.data[j] for w in latest}
        if not ahead:
            if not rec.known >> j & 1:
                return None
            values.add(rec.value[j])
        return values

    def half_candidates(self, rec, half, issue, done):
        """Whole-half values a read may find, or None when a write covers part of the half or the
        half is not known."""
        mask = HALF_BYTES << (HALF * half)
        writes = [w for w in rec.writes if w.mask & mask and w.issue <= done]
        if any(w.mask & mask != mask for w in writes):
            return None
        latest, ahead = self.latest(writes, issue)
        values = {bytes(w.data[HALF * half:HALF * (half + 1)]) for w in latest}
        if not ahead:
            if rec.known & mask != mask:
                return None
            values.add(bytes(rec.value[HALF * half:HALF * (half + 1)]))
        return values

    def check_block(self, key, half, elem8, lanes, data, issue, done):
        """A compressed read beat against the decode of each candidate half; returns the mismatches."""
        values = self.half_candidates(self.record(key), half, issue, done)
        if values is None:
            return []
        raw = data.to_bytes(SECTOR, "little")
        shown = strb_set(lanes)
        blocks = {bfp_decode(value, elem8) for value in values}
        self.blocks_checked += 1
        self.blocks_raced += len(values) > 1
        if any(all(raw[j] == block[j] for j in shown) for block in blocks):
            return []
        return ["half %d lanes 0x%08x hold 0x%s, the decode of no candidate block (%s)"
                % (half, lanes, bytes(raw[j] for j in shown).hex(),
                   ", ".join(bytes(block[j] for j in shown).hex() for block in sorted(blocks)))]

    def check_beat(self, key, lanes, data, issue, done):
        """Returns (mismatches, checked byte mask)."""
        rec = self.sectors.get(key)
        if rec is None:
            rec = self.record(key)
        raw = data.to_bytes(SECTOR, "little")
        amo_busy = any(a[0].issue <= done for a in rec.atomics)
        if amo_busy and lanes & AMO_BYTES:
            rec.amo_reads.append((raw, lanes))
        wrong = []
        checked = 0
        if self.is_block(key):
            for half in range(2):
                mask = lanes & HALF_BYTES << (HALF * half)
                values = self.half_candidates(rec, half, issue, done) if mask else None
                if values is None:
                    continue
                shown = strb_set(mask)
                lanes &= ~mask
                checked |= mask
                self.raw_halves_checked += 1
                self.bytes_checked += len(shown)
                self.bytes_raced += len(shown) * (len(values) > 1)
                if not any(all(raw[j] == value[j - HALF * half] for j in shown) for value in values):
                    wrong.append("half %d is %s, no candidate (%s)" % (half, bytes(raw[j] for j in shown).hex(),
                                 ", ".join(sorted(bytes(v[j - HALF * half] for j in shown).hex() for v in values))))
        for j in strb_set(lanes):
            if self.amo(key) and AMO_BYTES >> j & 1:
                if amo_busy or not rec.known >> j & 1:
                    continue
                values = {rec.value[j]}
            else:
                values = self.candidates(rec, j, issue, done)
                if values is None:
                    continue
            checked |= 1 << j
            self.bytes_checked += 1
            self.bytes_raced += len(values) > 1
            if raw[j] not in values:
                wrong.append("byte %d is 0x%02x, allowed %s" % (j, raw[j], sorted("0x%02x" % v for v in values)))
        return wrong, checked


class Traffic:
    """Constrained-random best-effort traffic of every port on a small set of hot sectors."""

    def __init__(self, env, rng, compress=None, raw=False):
        self.env = env
        self.rng = rng
        self.raw = raw
        # every port draws its own stream, so a port's traffic does not depend on when the others issue
        self.port_rngs = [env.stream_rng("traffic", port) for port in range(env.build.ports)]
        b = env.build
        self.build = b
        self.modes = [PartitionMode() for _ in range(b.parts)]
        self.other_modes = None
        self.focus_rows = self.focus_lines = None
        self.limit = 6
        self.issued = 0
        self.blocks_written = 0
        self.pairs_written = 0
        self.blocks_refused = 0

        # hot rows: one row of every way in one of two sets, so splits move some of them
        hot_sets = rng.sample(range(b.sets), 2)
        self.hot_rows = [[b.sets * w + rng.choice(hot_sets) for w in range(WAYS)] for _ in range(b.parts)]

        # hot dram lines of every channel: ten lines in each of three sets of its slice, more than
        # any class holds
        line_sets = rng.sample(range(b.slice_sets), 3)
        self.hot_lines = [b.slice_sets * (16 + j) + s for j in range(10) for s in line_sets]

        # compress maps a partition to the element size of its compressed cube
        compress = compress or {}
        self.cubes = []
        self.block_regions = []
        for part in range(b.parts):
            cube = CubeLayout(bins=128, chirps=64, chans=3, elem=compress.get(part, 4), r0=0, rn=16, c0=2, cn=4,
                              v0=0, vn=3, base_row=8 + 24 * part, dram_base=0x40000 + 0x20000 * part,
                              tile_r_log2=3, tile_c_log2=2, tile_v_log2=1, compress=part in compress)
            self.cubes.append(cube)
            self.modes[part] = replace(self.modes[part], cube=cube)
            if cube.compress:
                tiles = cube.tile_offset(cube.range_sectors - 1, cube.chirps - 1, cube.chans - 1)[0] + 1
                self.block_regions.append((cube.dram_base, cube.dram_base + 1024 * tiles))
        self.board = Scoreboard(env, self.is_block)
        self.cube_coords = [[(rng.randrange(16), rng.randrange(2, 6), rng.randrange(3)) for _ in range(10)]
                            for _ in range(b.parts)]
        self.dram_coords = [[(rng.randrange(16), rng.randrange(64), rng.randrange(3)) for _ in range(8)]
                            for _ in range(b.parts)]
        # a few atomic sectors that most atomics go to, so that ports contend on their words
        self.amo_hot = []
        for part in range(b.parts):
            rows = [(row, n) for row in self.hot_rows[part][:4] for n in range(4 * row, 4 * row + 4)]
            scratch = [SCRATCH_BASE + part * SCRATCH_WINDOW + 32 * n for row, n in rows
                       if amo_sector(("sram", part, row, (n ^ row) & 3))]
            dram = [[dram_addr(b, chan, line, s) for line in self.hot_lines[:6] for s in range(4)
                     if self.board.amo(("dram", chan, 4 * line + s))] for chan in (2 * part, 2 * part + 1)]
            self.amo_hot += scratch[:2] + dram[0][:1] + dram[1][:1]
        self.bad = [
            1 << b.dram_linear_log2,
            SCRATCH_BASE - 32,
            SCRATCH_BASE + b.parts * SCRATCH_WINDOW,
            SRAM_CUBE_BASE + 3 * CUBE_WINDOW,
            SRAM_CUBE_BASE + 4 * b.parts * CUBE_WINDOW,
            DRAM_CUBE_BASE + 3 * CUBE_WINDOW,
            0x40_0000_0000,
            0xFF_FFFF_FFE0,
        ]

    def is_block(self, key):
        if key[0] != "dram" or not self.block_regions:
            return False
        addr = self.canonical(key)
        return any(low <= addr < high for low, high in self.block_regions)

    # decode
    def decode(self, port, addr):
        target = self.env.model.amap.decode(addr, self.modes)
        for modes in self.other_modes or ():
            if self.env.model.amap.decode(addr, modes) != target:
                return None
        return target

    def compressed(self, addr):
        target = self.decode(0, addr)
        return target is not None and target.comp

    def stable(self, port, addr, length, size, burst):
        """Targets of every beat, or None when a beat decodes differently in the coming modes."""
        targets = []
        for beat in burst_beats(addr, length, size, burst):
            target = self.decode(port, beat.addr)
            if target is None:
                return None
            targets.append((beat, target))
        return targets

    # addresses
    def hot_address(self, rng, window=None):
        b = self.build
        chan = rng.randrange(b.chans)
        part = chan // 2
        window = window or rng.choices(("scratch", "sram_cube", "dram", "dram_cube", "bad"), (25, 20, 30, 15, 10))[0]
        if window == "scratch":
            rows = self.focus_rows[part] if rng.random() < 0.7 else self.hot_rows[part]
            if rng.random() < 0.9:
                rows = [r for r in rows if r < self.modes[part].split * b.sets]
            if not rows or rng.random() < 0.05:
                n = 4 * self.modes[part].split * b.sets - rng.randrange(1, 4)
            else:
                n = 4 * rng.choice(rows) + rng.randrange(4)
            return SCRATCH_BASE + part * SCRATCH_WINDOW + 32 * n
        if window in ("sram_cube", "dram_cube"):
            order = rng.randrange(3)
            cube = self.modes[part].cube
            coords = (self.cube_coords if window == "sram_cube" else self.dram_coords)[part]
            r, c, v = rng.choice(coords)
            if rng.random() < 0.05:
                r, c, v = rng.randrange(16), rng.randrange(64), rng.randrange(4)
            base = SRAM_CUBE_BASE if window == "sram_cube" else DRAM_CUBE_BASE
            return base + (4 * part + order) * CUBE_WINDOW + cube.encode(order, r, c, v)
        if window == "dram":
            compressed = [k for k, cube in enumerate(self.cubes) if cube.compress]
            if self.raw and compressed and rng.random() < 0.3:
                k = rng.choice(compressed)
                return self.cubes[k].dram_linear(*rng.choice(self.dram_coords[k]))
            line = rng.choice(self.focus_lines if rng.random() < 0.7 else self.hot_lines)
            return dram_addr(b, chan, line, rng.randrange(4))
        return rng.choice(self.bad)

    def burst(self, rng, addr):
        burst = rng.choices((FIXED, INCR, WRAP), (15, 60, 25))[0]
        size = rng.choice((0, 1, 2, 3, 4, 5, 5, 5))
        nbytes = 1 << size
        if burst == WRAP:
            length = rng.choice((1, 3, 7, 15))
            addr -= addr % nbytes
            addr += nbytes * rng.randrange(length + 1) % SECTOR if nbytes < SECTOR else 0
        elif burst == FIXED:
            length = rng.randrange(6)
            addr += rng.randrange(SECTOR)
            if rng.random() < 0.5:
                addr -= addr % nbytes
        else:
            length = rng.choice((0, 0, 1, 2, 3, 7, rng.randrange(16), rng.choice((31, 63))))
            addr += rng.randrange(SECTOR)
            if rng.random() < 0.5:
                addr -= addr % nbytes
        return addr, length, size, burst

    def half_strobe(self, rng, lanes):
        """Strobes of whole halves within the lanes, so that a half holding a compressed block is
        replaced whole."""
        wanted = rng.choice((3, 3, 1, 2, 0))
        strb = 0
        for half in range(2):
            mask = HALF_BYTES << (HALF * half)
            if wanted >> half & 1 and lanes & mask == mask:
                strb |= mask
        return strb

    def strobe(self, rng, lanes):
        pick = rng.random()
        if pick < 0.6:
            return lanes
        if pick < 0.85:
            return lanes & rng.getrandbits(SECTOR)
        granules = 0
        for g in range(8):
            if rng.random() < 0.5:
                granules |= 0xF << (4 * g)
        return lanes & granules

    # issue
    def new_read(self, port, addr, length, size, burst, cache, txid, targets):
        p = self.env.ports[port]
        txn = ReadTxn(port, txid, addr, length, size, burst, cache, [(beat, None) for beat, _ in targets])
        txn.targets = targets
        txn.issue_cycle = self.env.cycle
        p.reads.setdefault(txid, deque()).append(txn)
        p.outstanding += 1
        ar = p.ar._transaction_obj()
        ar.arid, ar.araddr, ar.arlen, ar.arsize, ar.arburst, ar.arcache = txid, addr, length, size, burst, cache
        p.ar.send_nowait(ar)
        self.issued += 1
        cocotb.start_soon(self._check_read(txn))
        return txn

    def new_write(self, port, addr, length, size, burst, cache, txid, user, beats_data, strbs, resp):
        p = self.env.ports[port]
        txn = WriteTxn(port, txid, addr, length, size, burst, cache, user, resp, None)
        p.writes.setdefault(txid, deque()).append(txn)
        p.outstanding += 1
        aw = p.aw._transaction_obj()
        aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = txid, addr, length, size, burst
        aw.awcache, aw.awuser = cache, user
        p.aw.send_nowait(aw)
        for k in range(length + 1):
            w = p.w._transaction_obj()
            w.wdata, w.wstrb, w.wlast = beats_data[k], strbs[k], int(k == length)
            p.w.send_nowait(w)
        self.issued += 1
        cocotb.start_soon(self._mark_b(txn))
        return txn

    async def _mark_b(self, txn):
        await txn.done.wait()
        txn.b_cycle = self.env.cycle

    async def _check_read(self, txn):
        await txn.done.wait()
        if len(txn.beats) != len(txn.targets):
            return
        txn.done_cycle = self.env.cycle
        self.check_read(txn)

    def check_read(self, txn):
        env = self.env
        txn.checked = []
        for k, ((beat, target), (data, resp, poison)) in enumerate(zip(txn.targets, txn.beats)):
            where = "port %d read 0x%x len %d size %d burst %d beat %d (0x%x)" % (
                txn.port, txn.addr, txn.length, txn.size, txn.burst, k, beat.addr)
            if poison:
                env.errors.append("%s: poison flag set" % where)
            if resp != target.resp:
                env.errors.append("%s: RRESP %d, expected %d" % (where, resp, target.resp))
                txn.checked.append(0)
                continue
            if not target.ok:
                txn.checked.append(0)
                continue
            if target.comp:
                wrong = self.board.check_block(target.key, target.half, target.elem8, beat.lanes, data,
                                               txn.issue_cycle, txn.done_cycle)
                txn.checked.append(0)
            else:
                wrong, checked = self.board.check_beat(target.key, beat.lanes, data, txn.issue_cycle, txn.done_cycle)
                txn.checked.append(checked)
            if wrong:
                env.errors.append("%s, cycles %d to %d, %s: %s" % (where, txn.issue_cycle, txn.done_cycle,
                                                                  target.key, "; ".join(wrong[:4])))

    def random_access(self, port):
        rng = self.port_rngs[port]
        kind = rng.choices(("read", "write", "atomic", "malformed"), (40, 40, 15, 5))[0]
        cache = rng.choice(CACHE_ATTRS)
        txid = rng.randrange(8)
        for _ in range(20):
            if kind == "atomic":
                if self.atomic(rng, port, cache, txid):
                    return True
                continue
            addr, length, size, burst = self.burst(rng, self.hot_address(rng))
            if addr >> 12 == (1 << 40) - 1 >> 12:
                # a burst running past the top of the address space is not legal AXI
                length = 0
            if kind == "malformed":
                return self.malformed(rng, port, addr, cache, txid)
            if kind == "write" and self.compressed(addr):
                if self.block_write(rng, port, addr, cache, txid):
                    return True
                continue
            targets = self.stable(port, addr, length, size, burst)
            if targets is None:
                continue
            # a burst whose first beat is outside a compressed cube may run into it, and its beats
            # there would need the strobes and records of block_write
            if kind == "write" and any(target.ok and target.comp for _, target in targets):
                continue
            if kind == "read":
                self.new_read(port, addr, length, size, burst, cache, txid, targets)
                return True
            self.plain_write(rng, port, addr, length, size, burst, cache, txid, targets)
            return True
        return False

    def read_row(self, part, row):
        addr = SCRATCH_BASE + part * SCRATCH_WINDOW + 128 * row
        targets = self.stable(0, addr, 3, 5, INCR)
        if targets is not None:
            self.new_read(self.rng.randrange(self.build.ports), addr, 3, 5, INCR, 0, self.rng.randrange(8), targets)

    def plain_write(self, rng, port, addr, length, size, burst, cache, txid, targets):
        beats_data, strbs, resp = [], [], OKAY
        for beat, target in targets:
            strb = self.strobe(rng, beat.lanes)
            if target.ok and self.board.is_block(target.key):
                strb = self.half_strobe(rng, beat.lanes)
            elif target.ok and self.board.amo(target.key):
                strb &= ~AMO_BYTES
            beats_data.append(rng.getrandbits(256))
            strbs.append(strb)
            if target.resp == DECERR:
                resp = DECERR
        txn = self.new_write(port, addr, length, size, burst, cache, txid, 0, beats_data, strbs, resp)
        for (beat, target), data, strb in zip(targets, beats_data, strbs):
            if target.ok:
                self.board.add_write(port, target.key, data, strb, txn)

    def block_write(self, rng, port, addr, cache, txid):
        """A burst into a compressed cube: full-sector beats of random blocks, with now and then a
        narrow burst or a partial beat, which the model refuses with SLVERR."""
        burst = rng.choices((INCR, WRAP, FIXED), (70, 15, 15))[0]
        size = 5 if rng.random() < 0.9 else rng.randrange(5)
        addr -= addr % (1 << size)
        length = rng.choice((1, 3)) if burst == WRAP else rng.choice((0, 1, 1, 2, 3, 5, 7))
        targets = self.stable(port, addr, length, size, burst)
        if targets is None:
            return False
        elems = {target.elem8 for _, target in targets if target.comp}
        elem8 = elems.pop() if elems else False
        beats_data, strbs = [], []
        for beat, _ in targets:
            beats_data.append(pack(random_values(rng, 8 if elem8 else 4), 8 if elem8 else 4))
            full = beat.lanes == (1 << SECTOR) - 1
            strbs.append(beat.lanes if full and rng.random() < 0.92 else beat.lanes & rng.getrandbits(SECTOR))
        groups = self.env.model.sector_groups(addr, length, size, burst, True, self.modes, strbs)
        resp = merge_bresp([OKAY if group.sent else group.resp for group in groups])
        txn = self.new_write(port, addr, length, size, burst, cache, txid, 0, beats_data, strbs, resp)
        for group in groups:
            if not group.sent:
                self.blocks_refused += group.resp == SLVERR
                continue
            for k, target in zip(group.beats, group.targets):
                half = bfp_encode(beats_data[k].to_bytes(SECTOR, "little"), target.elem8)
                self.board.add_write(port, target.key, int.from_bytes(half, "little") << (8 * HALF * target.half),
                                     HALF_BYTES << (HALF * target.half), txn)
                self.blocks_written += 1
            self.pairs_written += group.pair
        return True

    def block_atomic(self, rng, port, sector, cache, txid):
        size = rng.choice((2, 3))
        addr = sector + rng.randrange(0, SECTOR, 1 << size)
        op = rng.randrange(1, 8)
        image = rng.getrandbits(256)
        resp, _ = self.env.model.atomic(port, addr, op, 0, size, image, modes=self.modes)
        self.blocks_refused += resp == SLVERR
        self.new_write(port, addr, 0, size, INCR, cache, txid, op, [image], [(1 << SECTOR) - 1], resp)
        return True

    def atomic(self, rng, port, cache, txid):
        window = rng.choices(("scratch", "sram_cube", "dram", "dram_cube"), (30, 15, 40, 15))[0]
        if rng.random() < 0.6:
            sector = rng.choice(self.amo_hot)
        else:
            sector = self.hot_address(rng, window) & ~(SECTOR - 1)
        target = self.decode(port, sector)
        if target is not None and target.comp:
            return self.block_atomic(rng, port, sector, cache, txid)
        if target is None or not target.ok or not self.board.amo(target.key):
            return False
        size = amo_size(target.key)
        nbytes = 1 << size
        offset = AMO_OFFSET if size == 3 else rng.choice((8, 12))
        op = rng.randrange(1, 8)
        rec = self.board.record(target.key)
        current = int.from_bytes(rec.value[offset:offset + nbytes], "little")
        operand = current if op == 7 and rng.random() < 0.5 else rng.getrandbits(8 * nbytes)
        swap_value = rng.getrandbits(8 * nbytes)
        image = rng.getrandbits(256) & ~(((1 << 8 * nbytes) - 1) << 8 * offset | ((1 << 8 * nbytes) - 1) << 8 * (offset + 16))
        image |= operand << 8 * offset | swap_value << 8 * (offset + 16)
        txn = self.new_write(port, sector + offset, 0, size, rng.choice((INCR, FIXED)), cache, txid, op,
                             [image], [rng.getrandbits(SECTOR)], OKAY)
        txn.amo = (op, operand, swap_value, size, offset)
        rec.atomics.append((WriteRecord(port, 0, self.env.cycle, None, 0, txn), txn))
        return True

    def malformed(self, rng, port, addr, cache, txid):
        op = rng.randrange(1, 16)
        size = rng.choice((2, 3)) if op >= 8 else rng.choice((0, 1, 4, 5, 2, 3))
        length = 0 if rng.random() < 0.7 else rng.randrange(1, 4)
        addr = addr - addr % 32 + rng.choice((0, 1, 2, 4, 8, 12, 16))
        target = self.decode(port, addr)
        if target is None:
            return False
        targets = self.stable(port, addr, length, size, INCR)
        if targets is None or len({t.resp for _, t in targets}) > 1:
            # the specification gives no single answer for a malformed burst whose beats decode differently
            length = 0
        if not amo_malformed(op, length, size, addr):
            addr |= 1
        resp = DECERR if target.resp == DECERR else SLVERR
        data = [rng.getrandbits(256) for _ in range(length + 1)]
        self.new_write(port, addr, length, size, INCR, cache, txid, op, data, [(1 << SECTOR) - 1] * (length + 1), resp)
        return True

    async def run_port(self, port, count):
        rng = self.port_rngs[port]
        p = self.env.ports[port]
        for _ in range(count):
            while p.outstanding >= self.limit:
                await RisingEdge(self.env.dut.clk)
            for _ in range(rng.choice((0, 0, 0, 1, 2, 5))):
                await RisingEdge(self.env.dut.clk)
            self.random_access(port)

    def refocus(self):
        """A smaller hot set and a new outstanding limit for the coming traffic."""
        rng = self.rng
        self.focus_rows = [rng.sample(rows, 4) for rows in self.hot_rows]
        self.focus_lines = rng.sample(self.hot_lines, 8)
        self.limit = rng.choice((2, 6, 12, 16))

    async def run(self, count):
        self.refocus()
        tasks = [cocotb.start_soon(self.run_port(p, count)) for p in range(self.build.ports)]
        for task in tasks:
            await task

    # settling
    def canonical(self, key):
        b = self.build
        if key[0] == "dram":
            _, chan, dsec = key
            return dram_addr(b, chan, dsec >> 2, dsec & 3)
        _, part, row, quad = key
        if row >= self.modes[part].split * b.sets:
            return None
        return SCRATCH_BASE + part * SCRATCH_WINDOW + 32 * (4 * row + (quad ^ (row & 3)))

    async def settle(self, keys=None):
        """Drain, read back every sector touched since the last settling point, check the atomics
        against the serializations they allow, and take the read values as known."""
        env, rng = self.env, self.rng
        await env.drain(stall_limit=8000)
        if keys is None:
            keys = [k for k, rec in self.board.sectors.items() if rec.writes or rec.atomics]
        checks = []
        for key in keys:
            addr = self.canonical(key)
            if addr is None:
                continue
            target = self.decode(0, addr)
            if target is None or target.key != key:
                raise TestFailure("canonical address 0x%x of %s decodes to %s" % (addr, key, target))
            port = rng.randrange(self.build.ports)
            txn = self.new_read(port, addr, 0, 5, INCR, rng.choice(CACHE_ATTRS), rng.randrange(4), [
                (burst_beats(addr, 0, 5, INCR)[0], target)])
            checks.append((key, txn))
        await env.drain(stall_limit=8000)
        for key, txn in checks:
            rec = self.board.sectors[key]
            data = txn.beats[0][0]
            raw = data.to_bytes(SECTOR, "little")
            if self.board.amo(key):
                self.check_atomics(key, rec, raw)
            checked = txn.checked[0] if txn.checked else 0
            for j in range(SECTOR):
                if checked >> j & 1 or (self.board.amo(key) and AMO_BYTES >> j & 1):
                    rec.value[j] = raw[j]
                    rec.known |= 1 << j
            rec.writes = []
            rec.atomics = []
            rec.amo_reads = []
        for key, rec in self.board.sectors.items():
            if rec.writes or rec.atomics:
                rec.forget()
        if env.lookup_monitor is not None:
            await env.lookup_monitor.check()
        env.check()

    def check_atomics(self, key, rec, raw):
        env = self.env
        size = amo_size(key)
        nbytes = 1 << size
        offsets = (AMO_OFFSET,) if size == 3 else (8, 12)
        for offset in offsets:
            ops = [[] for _ in range(self.build.ports)]
            for record, txn in rec.atomics:
                op, operand, swap_value, _, off = txn.amo
                if off != offset:
                    continue
                old = (txn.old or 0) & ((1 << 8 * nbytes) - 1)
                ops[record.port].append((op, operand, swap_value, old))
            if not any(ops):
                continue
            word = (1 << nbytes) - 1 << offset
            final = int.from_bytes(raw[offset:offset + nbytes], "little")
            if rec.known & word != word:
                continue
            initial = int.from_bytes(rec.value[offset:offset + nbytes], "little")
            self.board.words_checked += 1
            if not serializations_exist(initial, final, ops, nbytes):
                env.errors.append("%s word at %d: initial 0x%x, final 0x%x and old values fit no serialization: %s"
                                  % (key, offset, initial, final, ops))

            # a read racing the atomics returns a value the word held at some point
            held = {initial} | {amo_compute(op, nbytes, old, operand, swap_value)
                                for mine in ops for op, operand, swap_value, old in mine}
            for data, lanes in rec.amo_reads:
                shown = [j for j in range(offset, offset + nbytes) if lanes >> j & 1]
                if not shown:
                    continue
                self.board.amo_reads_checked += 1
                if not any(all(data[j] == value.to_bytes(nbytes, "little")[j - offset] for j in shown) for value in held):
                    env.errors.append("%s word at %d: a racing read returned bytes %s, never held (values %s)"
                                      % (key, offset, [hex(data[j]) for j in shown], sorted(hex(v) for v in held)))

    async def check_dram(self):
        """Every DRAM sector the scoreboard knows, as the DRAM device holds it (all caches flushed)."""
        wrong = []
        for key, rec in sorted(self.board.sectors.items()):
            if key[0] != "dram" or not rec.known:
                continue
            data, poison, error = await self.env.dram_peek(key[1], key[2])
            raw = data.to_bytes(SECTOR, "little")
            bad = [j for j in range(SECTOR) if rec.known >> j & 1 and raw[j] != rec.value[j]]
            if bad or poison or error:
                wrong.append("channel %d sector 0x%x: bytes %s differ (device 0x%064x, expected 0x%064x), poison %d error %d"
                             % (key[1], key[2], bad[:8], data, int.from_bytes(rec.value, "little"), poison, error))
        if wrong:
            raise TestFailure("%d DRAM sectors differ from the scoreboard:\n%s" % (len(wrong), "\n".join(wrong[:10])))
        return sum(1 for key in self.board.sectors if key[0] == "dram")


class ModeControl:
    """Run-time modes over APB, applied at frame starts while transition-safe traffic runs."""

    def __init__(self, env, traffic):
        self.env = env
        self.traffic = traffic
        self.ratio = [False] * env.build.parts
        self.pacing = env.stream_rng("mode pacing")

    async def write_cube(self, part, cube):
        apb = self.env.apb
        for offset, word in zip((CUBE0, CUBE1, CUBE2, CUBE3), cube_words(cube)):
            await apb.write_ok(part_reg(part, offset), word)
        await apb.write_ok(part_reg(part, BASE_ROW), cube.base_row)
        await apb.write_ok(part_reg(part, DRAM_BASE_LO), cube.dram_base & 0xFFFF_F800)
        await apb.write_ok(part_reg(part, DRAM_BASE_HI), cube.dram_base >> 32)

    async def handover_idle(self, limit=30000):
        start = self.env.cycle
        busy_mask = ((1 << self.env.build.parts) - 1) << HANDOVER_BUSY_BIT
        while await self.env.apb.read_ok(STATUS) & busy_mask:
            if self.env.cycle - start > limit:
                raise TestFailure("hand-over still busy after %d cycles" % limit)
            await self.env.clocks(8)

    async def program(self, settings, classes=None, cubes=False):
        env = self.env
        for part, (split, cpu, acc, ratio) in settings.items():
            await env.apb.write_ok(part_reg(part, SPLIT), split)
            await env.apb.write_ok(part_reg(part, WAY_MASK), cpu | acc << 16)
            if ratio is None:
                await env.apb.write_ok(part_reg(part, WAY_RATIO), 0x0060_2000)
            else:
                low, high, interval = ratio
                await env.apb.write_ok(part_reg(part, WAY_RATIO), 1 | low << 8 | high << 16)
                await env.apb.write_ok(part_reg(part, WAY_INTERVAL), interval)
            if cubes:
                await self.write_cube(part, self.traffic.cubes[part])
        if env.lookup_monitor is not None:
            for part, (split, cpu, acc, ratio) in settings.items():
                env.lookup_monitor.arm(part, split, cpu, acc, ratio)
        arm = sum(1 << part for part in settings)
        if classes is not None:
            await env.apb.write_ok(CLASS, classes << 16)
            arm |= ARM_PORT
        await env.apb.write_ok(ARM, arm)

    def forget_rows(self, part, splits):
        """Scratchpad rows that change owner are unknown from the frame start on."""
        board = self.traffic.board
        board.lowest_split[part] = min([board.lowest_split[part]] + list(splits))
        for key, rec in board.sectors.items():
            if key[0] == "sram" and key[1] == part and min(splits) * self.env.build.sets <= key[2]:
                rec.forget()

    async def change(self, settings, classes=None, cubes=False, traffic_count=0, during=None, kept_traffic=False):
        """settings: part -> (split, cpu_mask, acc_mask, ratio or None), applied at one frame start.
        during: settings of a second frame start sent while the first hand-over may still run,
        which applies its masks at once and keeps a differing split for a third frame start.
        With kept_traffic, traffic runs in the kept split before the third frame start, with reads
        of the rows between the kept and the deferred split.
        Traffic keeps running on sectors that decode alike in every mode it may meet."""
        env, traffic = self.env, self.traffic
        old_modes = traffic.modes

        def applied(base, changes, keep_split=False):
            modes = list(base)
            for part, (split, cpu, acc, _) in changes.items():
                split = base[part].split if keep_split else split
                modes[part] = replace(modes[part], split=split, cpu_mask=cpu, acc_mask=acc)
            return modes

        first = applied(old_modes, settings)
        alternatives = [first]
        if during:
            alternatives += [applied(first, during), applied(first, during, keep_split=True)]
        traffic.other_modes = alternatives
        runner = cocotb.start_soon(traffic.run(traffic_count)) if traffic_count else None

        await self.program(settings, classes, cubes)
        await self.handover_idle()
        cycle, _ = await env.pulse("frame_start")
        for part in settings:
            self.forget_rows(part, (old_modes[part].split, first[part].split))
            self.ratio[part] = settings[part][3] is not None
        final = first
        if during:
            await env.clocks(self.pacing.randrange(2, 40))
            await self.program(during)
            await env.pulse("frame_start")
            for part in during:
                self.forget_rows(part, (first[part].split, during[part][0]))
                self.ratio[part] = during[part][3] is not None
        await env.clocks(8)
        await self.handover_idle()
        status = await env.apb.read_ok(HANDOVER_STATUS)
        await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
        deferred = status >> 8 & 0xFF
        if during:
            kept = {part for part in during if deferred >> part & 1}
            wrong = [part for part in kept if during[part][0] == first[part].split]
            if wrong:
                raise TestFailure("split of partitions %s flagged deferred though it did not change" % wrong)
            final = applied(first, during)
            for part in kept:
                final[part] = replace(final[part], split=first[part].split)
            env.dut._log.info("frame start during the hand-over: splits of partitions %s deferred", sorted(kept))
        elif deferred:
            raise TestFailure("split deferred (HANDOVER_STATUS 0x%x) by a frame start outside any hand-over" % status)
        for part in range(env.build.parts):
            active = await env.apb.read_ok(part_reg(part, SPLIT) + 0x400)
            if active != final[part].split:
                raise TestFailure("partition %d active split %d after frame start, %d expected" % (part, active, final[part].split))

        # traffic in the kept split, then the deferred splits armed again and applied by a third frame start
        if during and kept:
            if runner is not None:
                await runner
            traffic.modes = final
            traffic.other_modes = None
            if kept_traffic:
                await traffic.run(max(traffic_count, 8))
                for part in kept:
                    low, high = sorted((first[part].split, during[part][0]))
                    for row in traffic.hot_rows[part][low:high]:
                        traffic.read_row(part, row)
                await traffic.settle()
            traffic.other_modes = [applied(first, during)]
            runner = cocotb.start_soon(traffic.run(traffic_count)) if traffic_count else None
            again = {part: during[part] for part in kept}
            await self.program(again)
            await self.handover_idle()
            await env.pulse("frame_start")
            for part in kept:
                self.forget_rows(part, (first[part].split, during[part][0]))
            await env.clocks(8)
            await self.handover_idle()
            status = await env.apb.read_ok(HANDOVER_STATUS)
            await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
            if status >> 8 & 0xFF:
                raise TestFailure("split deferred again (HANDOVER_STATUS 0x%x) outside any hand-over" % status)
            final = applied(first, during)
            for part in kept:
                active = await env.apb.read_ok(part_reg(part, SPLIT) + 0x400)
                if active != final[part].split:
                    raise TestFailure("partition %d active split %d after the deferred split was armed again, %d expected"
                                      % (part, active, final[part].split))
        if runner is not None:
            await runner
        traffic.modes = final
        traffic.other_modes = None
        return cycle


async def chirps(env, rng, stop):
    while not stop[0]:
        await env.clocks(rng.randrange(100, 700))
        await env.pulse("chirp_start")


async def setup(dut, seed, compress=None, raw=False):
    env = await started(dut, seed, backpressure=False)
    rng = env.rng
    for port in env.ports:
        port.set_backpressure(rng.choice((0.0, 0.1, 0.3)), rng.choice((0.0, 0.2, 0.5)))
    env.monitor_lookups()
    traffic = Traffic(env, rng, compress, raw)
    traffic.refocus()
    control = ModeControl(env, traffic)
    # frequent scrub, so that scrub read-modify-writes meet partial writes and atomics
    await env.apb.write_ok(SCRUB_INTERVAL, rng.choice((8, 24, 64)))
    settings = {part: (8, 0x0F00, 0xF000, None) for part in range(env.build.parts)}
    await control.change(settings, classes=0b1100, cubes=True)
    return env, traffic, control


async def finish(env, traffic, control):
    """Flush every cache way to DRAM, then check scratchpad, DRAM contents and DRAM timing."""
    parts = range(env.build.parts)
    if any(control.ratio):
        await control.change({part: (traffic.modes[part].split, traffic.modes[part].cpu_mask,
                                     traffic.modes[part].acc_mask, None) for part in parts})
    await control.change({part: (16, 0, 0, None) for part in parts})
    await env.clocks(1500)
    await traffic.settle(keys=[k for k, rec in traffic.board.sectors.items() if rec.known and k[0] == "sram"])
    lookups = env.lookup_monitor
    share = lookups.report(env.dut._log)
    count = await traffic.check_dram()
    await env.check_dram_model()
    board = traffic.board
    env.dut._log.info("%d transactions, %d sectors tracked, %d of them in DRAM, %d read bytes checked, %d of them "
                      "racing writes, %d atomic words and %d reads racing atomics checked", traffic.issued,
                      len(board.sectors), count, board.bytes_checked, board.bytes_raced, board.words_checked,
                      board.amo_reads_checked)
    if traffic.block_regions:
        env.dut._log.info("%d compressed blocks written, %d of them in pairs, %d beats and atomics refused, %d "
                          "compressed read beats checked, %d of them racing writes, %d raw halves of compressed "
                          "sectors checked whole", traffic.blocks_written, 2 * traffic.pairs_written,
                          traffic.blocks_refused, board.blocks_checked, board.blocks_raced, board.raw_halves_checked)
        if not (board.blocks_checked and board.blocks_raced and traffic.pairs_written and board.raw_halves_checked):
            raise TestFailure("the stimulus made no compressed read, racing compressed read, pair or raw half to check")
    if not (count and board.bytes_raced and board.words_checked and lookups.compared):
        raise TestFailure("the stimulus made no DRAM sector, racing read, contended atomic word or DRAM command to check")
    if share < 100.0:
        raise TestFailure("the lookup monitor compared only %.1f%% of the DRAM-space sector counts" % share)


async def mixed_body(dut, seed, phases=8, per_phase=100, compress=None, raw=False):
    env, traffic, control = await setup(dut, seed, compress, raw)
    stop = [False]
    cocotb.start_soon(chirps(env, env.stream_rng("chirps"), stop))
    for _ in range(phases):
        await traffic.run(per_phase)
        await traffic.settle()
    stop[0] = True
    await finish(env, traffic, control)


def part_settings(rng, control, traffic, part):
    split = traffic.modes[part].split
    ratio = None
    if not control.ratio[part] and rng.random() < 0.6:
        split = rng.choice((2, 4, 6, 8, 10, 12, 14, 16))
    cache = ((1 << WAYS) - 1) & ~((1 << split) - 1)
    cpu = rng.getrandbits(WAYS) & cache
    acc = rng.getrandbits(WAYS) & cache if rng.random() < 0.3 else cache & ~cpu
    if not control.ratio[part] and split == traffic.modes[part].split and split < WAYS and rng.random() < 0.4:
        ratio = (rng.choice((8, 32)), rng.choice((64, 96)), rng.choice((16, 32)))
    return split, cpu, acc, ratio


def random_settings(rng, build, control, traffic):
    settings = {part: part_settings(rng, control, traffic, part) for part in range(build.parts) if rng.random() < 0.7}
    return settings or {0: part_settings(rng, control, traffic, 0)}


async def modes_body(dut, seed, changes=7, per_phase=60, deferred=False, compress=None, raw=False):
    env, traffic, control = await setup(dut, seed, compress, raw)
    rng = env.rng
    stop = [False]
    cocotb.start_soon(chirps(env, env.stream_rng("chirps"), stop))
    for _ in range(changes):
        await traffic.run(per_phase)
        await traffic.settle()
        settings = random_settings(rng, env.build, control, traffic)
        env.dut._log.info("frame start at cycle %d: %s", env.cycle, settings)
        during = None
        if deferred or rng.random() < 0.5:
            during = {}
            for part in settings:
                if settings[part][3] is None and not control.ratio[part]:
                    split, cpu, acc, _ = part_settings(rng, control, traffic, part)
                    if deferred:
                        split = rng.choice([n for n in range(2, WAYS + 1, 2) if n != settings[part][0]])
                        cache = ((1 << WAYS) - 1) & ~((1 << split) - 1)
                        cpu, acc = cpu & cache, acc & cache
                    during[part] = (split, cpu, acc, None)
        await control.change(settings, classes=rng.getrandbits(env.build.ports), traffic_count=per_phase // 2,
                             during=during, kept_traffic=deferred)
        await traffic.settle()
    stop[0] = True
    await finish(env, traffic, control)


@cocotb.test()
async def random_mixed_1(dut):
    """random traffic of every port over every window, with atomics and races on hot sectors (seed 1)"""
    await mixed_body(dut, 1)


@cocotb.test()
async def random_mixed_2(dut):
    """random traffic of every port over every window, with atomics and races on hot sectors, the cube
    of partition 1 compressed and read and written through DRAM linear too (seed 2)"""
    await mixed_body(dut, 2, compress={1: 4}, raw=True)


@cocotb.test()
async def random_mixed_3(dut):
    """random traffic of every port over every window, with atomics and races on hot sectors, the cube
    of partition 0 compressed with 8-byte elements (seed 3)"""
    await mixed_body(dut, 3, compress={0: 8})


@cocotb.test()
async def random_modes_1(dut):
    """random traffic across frame starts that change splits, masks, ratio enable and classes, the cube
    of partition 0 compressed and read and written through DRAM linear too (seed 1)"""
    await modes_body(dut, 1, compress={0: 4}, raw=True)


@cocotb.test()
async def random_modes_2(dut):
    """random traffic across frame starts that change splits, masks, ratio enable and classes, both
    cubes compressed, with 4- and 8-byte elements (seed 2)"""
    await modes_body(dut, 2, compress={0: 4, 1: 8})


@cocotb.test()
async def random_modes_3(dut):
    """random traffic across frame starts that change splits, masks, ratio enable and classes (seed 3)"""
    await modes_body(dut, 3)


@cocotb.test()
async def random_deferred_split_1(dut):
    """frame starts during hand-overs with differing splits, then traffic in the kept split (seed 1)"""
    await modes_body(dut, 1, deferred=True)


@cocotb.test()
async def random_deferred_split_2(dut):
    """frame starts during hand-overs with differing splits, then traffic in the kept split, the cube of
    partition 1 compressed with 8-byte elements and read and written through DRAM linear too (seed 2)"""
    await modes_body(dut, 2, deferred=True, compress={1: 8}, raw=True)


@cocotb.test()
async def random_deferred_split_3(dut):
    """frame starts during hand-overs with differing splits, then traffic in the kept split, both cubes
    compressed and read and written through DRAM linear too (seed 3)"""
    await modes_body(dut, 3, deferred=True, compress={0: 8, 1: 4}, raw=True)
