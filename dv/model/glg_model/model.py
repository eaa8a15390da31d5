from collections import Counter
from dataclasses import dataclass, replace
from typing import NamedTuple

from .addrmap import DECERR, OKAY, SLVERR, AddressMap, PartitionMode, Target
from . import bfp
from .atomics import amo_compute, amo_malformed
from .cache import ATOMIC, LINE_MISS, READ, SECTOR_MISS, WRITE, Mode, PartitionCache, cache_ways
from .cube import DEFAULT_SKEW
from .params import SECTOR_BYTES, SECTOR_LOG2, SLICES
from .regs import beat_bytes, strobe_bytes

GRANULES = SECTOR_BYTES // 4
HALVES = 2
HALF_BYTES = SECTOR_BYTES // HALVES
HALF_GRANULES = GRANULES // HALVES
FULL_STRB = (1 << SECTOR_BYTES) - 1
FIXED, INCR, WRAP = 0, 1, 2


def half_granules(half):
    return ((1 << HALF_GRANULES) - 1) << (HALF_GRANULES * half)


def half_strb(half):
    return ((1 << HALF_BYTES) - 1) << (HALF_BYTES * half)


def half_flags(flag):
    """A per-half flag mask. A plain True, from a bench written for one flag per sector,
    stands for both halves."""
    return 0b11 if flag is True else int(flag) & 0b11


def poisoned_halves(granules):
    """Halves holding any poisoned granule, bit h for half h."""
    return sum(1 << h for h in range(HALVES) if granules & half_granules(h))


@dataclass
class Beat:
    addr: int
    lanes: int

    @property
    def sector_addr(self):
        return self.addr & ~(SECTOR_BYTES - 1)


def burst_beats(addr, length, size, burst):
    """Beat addresses and byte lanes of an AXI4 burst on the 32-byte bus."""
    nbytes = 1 << size
    count = length + 1
    aligned = addr & ~(nbytes - 1)
    beats = []
    if burst == WRAP:
        span = nbytes * count
        boundary = addr - addr % span
    cur = addr
    for n in range(count):
        if n == 0 or burst == FIXED:
            lower = addr % SECTOR_BYTES
            upper = (aligned % SECTOR_BYTES) + nbytes - 1
            beat_addr = addr
        else:
            lower = cur % SECTOR_BYTES
            upper = lower + nbytes - 1
            beat_addr = cur
        lanes = ((1 << (upper + 1)) - 1) & ~((1 << lower) - 1)
        beats.append(Beat(beat_addr, lanes))
        if burst != FIXED:
            cur = (aligned if n == 0 else cur) + nbytes
            if burst == WRAP and cur >= boundary + span:
                cur = boundary
    return beats


def strb_to_bytes(strb):
    return [j for j in range(SECTOR_BYTES) if strb >> j & 1]


class Sector:
    __slots__ = ("data", "poison", "known", "flips")

    def __init__(self):
        self.data = bytearray(SECTOR_BYTES)
        self.poison = 0
        self.known = True
        # bits flipped in each stored granule since it was last written
        self.flips = [0] * GRANULES

    def value(self):
        return int.from_bytes(self.data, "little")


@dataclass
class ReadResult:
    resp: int
    data: int | None
    poison: bool
    target: Target

    @property
    def checkable(self):
        return self.resp == OKAY and self.data is not None


class DramSector:
    """A sector as the DRAM device holds it: poison and injected read error are
    two-bit masks, bit h for half h."""

    __slots__ = ("data", "poison", "error", "known")

    def __init__(self):
        self.data = bytearray(SECTOR_BYTES)
        self.poison = 0
        self.error = 0
        self.known = True

    @property
    def rerr(self):
        """Read error flag of each half."""
        return self.poison | self.error

    def write(self, raw, strb, poison=0):
        """A write through the pins. A half written whole takes the write's poison bit
        and loses its read error, a half written in part keeps both and ORs the bit in."""
        for j in range(SECTOR_BYTES):
            if strb >> j & 1:
                self.data[j] = raw[j]
        for h in range(HALVES):
            mask = strb >> (HALF_BYTES * h) & ((1 << HALF_BYTES) - 1)
            bit = 1 << h
            if mask == (1 << HALF_BYTES) - 1:
                self.poison = (self.poison & ~bit) | (poison & bit)
                self.error &= ~bit
            elif mask:
                self.poison |= poison & bit


class GlgModel:
    """Transaction-level reference model of the block.

    SRAM is held per partition by row and quadrant, DRAM space per channel by
    sector, each sector with a poison bit per 32-bit granule. For DRAM space
    the model keeps the value a read returns, the tags of every partition's
    two cache slices and the contents each channel's DRAM device should hold,
    with poison and read error per 16-byte half. Channel c is slice c % 2 of
    partition c // 2, and the DRAM image, fetches and writes are keyed by
    (channel, sector).

    read, write and atomic take one beat each and never pair. read_burst and
    write_burst take a whole burst and group its beats into the sector requests
    the port sends (sector_groups), so a compressed pair is one lookup. For
    bursts that do not reach a compressed cube both give exactly the results of
    the per-beat calls.

    Each access is taken as one tag lookup at the moment it is called, so the
    cache prediction is exact while a test issues DRAM-space accesses to one
    slice one at a time. A test that overlaps them feeds the partition's
    PartitionCache (caches[k]) from a monitor of the lookup streams instead.
    Mode changes go through frame_start(), which performs the hand-over walk
    at once, so no access may be in flight across it.
    """

    def __init__(self, build, skew=DEFAULT_SKEW):
        self.build = build
        self.amap = AddressMap(build, skew)
        self.modes = [PartitionMode() for _ in range(build.parts)]
        self.prev_modes = list(self.modes)
        self.reserved = [False] * build.ports
        self.accel = [False] * build.ports
        self.mem = {}
        self.caches = self._new_caches()
        self.handover_ways = [0] * build.parts
        self.dram = {}
        self.lookups = []
        self.dram_fetches = Counter()
        self.dram_writes = Counter()
        self.ecc_events = Counter()

    # storage
    def sector(self, key):
        s = self.mem.get(key)
        if s is None:
            s = Sector()
            self.mem[key] = s
        return s

    def reset(self):
        """SRAM is zero-filled, and dirty cache lines are lost, so DRAM space is unknown."""
        for key, s in list(self.mem.items()):
            if key[0] == "sram":
                del self.mem[key]
            else:
                s.known = False
        for d in self.dram.values():
            d.known = False
        self.modes = [PartitionMode() for _ in range(self.build.parts)]
        self.prev_modes = list(self.modes)
        self.reserved = [False] * self.build.ports
        self.accel = [False] * self.build.ports
        self.caches = self._new_caches()
        self.ecc_events = Counter()
        self.handover_ways = [0] * self.build.parts

    def _new_caches(self):
        self._effective = [self._mode_key(part) for part in range(self.build.parts)]
        return [PartitionCache(self.build.sets, part, self._cache_mode(part), slices=SLICES)
                for part in range(self.build.parts)]

    def _cache_mode(self, part):
        mode = self.modes[part]
        return Mode(mode.split, mode.cpu_mask, mode.acc_mask)

    def _mode_key(self, part):
        mode = self.modes[part]
        return (mode.split, mode.cpu_mask, mode.acc_mask)

    @property
    def ratios(self):
        """Ratio controller of each partition, None while disabled."""
        return [cache.ratio for cache in self.caches]

    def apply_mode(self, part, mode, ratio=None):
        """Frame start of a partition: the new mode, and (enable, thr_low,
        thr_high, interval) when the ratio registers are armed too. The ways
        that leave the cache or change class are walked at once in both slices,
        and modes[part] then holds the masks in effect. prev_modes[part] keeps
        the mode it replaces, for bursts whose address handshake came before the
        frame start (pass modes=prev_modes to read, write or atomic). Returns the
        sectors written back as (channel, sector)."""
        cache = self.caches[part]
        self.prev_modes[part] = self.modes[part]
        if ratio is not None:
            cache.set_ratio(*ratio)
        cache.frame_start(mode.split, mode.cpu_mask, mode.acc_mask)
        self.modes[part] = mode
        return self._finish_walk(part)

    def frame_start(self, part, split, cpu_mask, acc_mask):
        """apply_mode() with a new split and fixed way masks."""
        mode = replace(self.modes[part], split=split, cpu_mask=cpu_mask, acc_mask=acc_mask)
        return self.apply_mode(part, mode)

    def begin_handover(self, part, old, new):
        """A frame start moved a partition from mode old to mode new. The ways
        leaving the cache refuse scratchpad and SRAM cube sectors with SLVERR
        until end_handover(). The walk is performed at once if apply_mode() has
        not done it yet. Returns the sectors written back."""
        self.handover_ways[part] |= cache_ways(old.split) & ~cache_ways(new.split)
        if self._effective[part] == (new.split, new.cpu_mask, new.acc_mask):
            return []
        return self.apply_mode(part, new)

    def end_handover(self, part):
        self.handover_ways[part] = 0

    def _finish_walk(self, part):
        cache = self.caches[part]
        written = [(part * SLICES + slice, dsec) for slice, dsec in cache.walk_all_slices()]
        for chan, dsec in written:
            self._write_back(chan, dsec)
        effective = cache.mode
        self.modes[part] = replace(self.modes[part], cpu_mask=effective.cpu_mask,
                                   acc_mask=effective.acc_mask)
        self._effective[part] = self._mode_key(part)
        return written

    # ecc events of bank accesses to the SRAM windows
    def _ecc_access(self, target, rmw):
        """One bank access that reads the sector: one event per class found, however many
        granules are in error. An RMW rewrites every granule in error, corrected or as poison."""
        if target.dram:
            return
        s = self.sector(target.key)
        self.ecc_events["single"] += any(n == 1 for n in s.flips)
        self.ecc_events["double"] += any(n >= 2 for n in s.flips)
        if rmw:
            s.flips = [0] * GRANULES

    def inject_flips(self, target, granule, bits):
        """Bits flipped in one stored granule; two or more make it poisoned."""
        s = self.sector(target.key)
        s.flips[granule] += bits
        if s.flips[granule] >= 2:
            s.poison |= 1 << granule

    # dram device contents and cache lookups
    def dram_sector(self, chan, dsec):
        d = self.dram.get((chan, dsec))
        if d is None:
            d = DramSector()
            self.dram[(chan, dsec)] = d
        return d

    def _fetch(self, target):
        """The sector as the DRAM returns it; a read error or a poisoned write reads as poison."""
        d = self.dram_sector(target.chan, target.dsec)
        self.dram_fetches[(target.chan, target.dsec)] += 1
        return self._fetch_quiet(d)

    def _write_back(self, chan, dsec):
        s = self.sector(("dram", chan, dsec))
        d = self.dram_sector(chan, dsec)
        d.write(s.data, FULL_STRB, poisoned_halves(s.poison))
        d.known = s.known
        self.dram_writes[(chan, dsec)] += 1

    def slice_writes(self, part, slice):
        """DRAM writes of one slice so far, the writes of its own channel."""
        chan = part * SLICES + slice
        return sum(count for (c, _), count in self.dram_writes.items() if c == chan)

    def dram_backdoor(self, chan, dsec, op, data=0, poison=0, halves=0b11):
        """DRAM model backdoor: 1 writes the sector with a poison flag per half (bit h for
        half h) and clears its read errors, 2 sets a read error on each half selected by
        halves, 3 clears them."""
        d = self.dram_sector(chan, dsec)
        if op == 1:
            d.data[:] = data.to_bytes(SECTOR_BYTES, "little")
            d.poison = half_flags(poison)
            d.error = 0
            d.known = True
        elif op == 2:
            d.error |= half_flags(halves)
        elif op == 3:
            d.error &= ~half_flags(halves)
        if op in (1, 2, 3) and not self.caches[chan // SLICES].resident(dsec, chan % SLICES):
            self.mem[("dram", chan, dsec)] = self._fetch_quiet(d)

    def _fetch_quiet(self, d):
        """The sector a fill or an uncached read gets: the granules of each half with a read
        error are poisoned and zero, the other half keeps its data."""
        s = Sector()
        s.known = d.known
        for h in range(HALVES):
            if d.rerr >> h & 1:
                s.poison |= half_granules(h)
            else:
                s.data[HALF_BYTES * h:HALF_BYTES * (h + 1)] = d.data[HALF_BYTES * h:HALF_BYTES * (h + 1)]
        return s

    def _lookup(self, port, target, kind, alloc):
        part = target.part
        # a test may set modes[part] directly, which counts as a frame start
        if self._mode_key(part) != self._effective[part]:
            mode = self.modes[part]
            split, cpu_mask, acc_mask = self._effective[part]
            self.modes[part] = replace(mode, split=split, cpu_mask=cpu_mask, acc_mask=acc_mask)
            self.apply_mode(part, mode)
        result = self.caches[part].lookup(target.dsec, kind, alloc, self.accel[port], slice=target.slice)
        for dsec in result.writebacks:
            self._write_back(target.chan, dsec)
        self.lookups.append(result)
        return result

    def _dram_access(self, port, target, kind, alloc):
        """Tag lookup of one DRAM-space sector; returns the lookup and, for a read that
        bypasses the cache, the sector the DRAM returns."""
        result = self._lookup(port, target, kind, alloc)
        if result.outcome in (SECTOR_MISS, LINE_MISS):
            self.mem[target.key] = self._fetch(target)
            return result, None
        if result.fetch and kind == READ:
            return result, self._fetch(target)
        if result.fetch:
            self.mem[target.key] = self._fetch(target)
        return result, None

    def decode(self, port, addr, modes=None):
        target = self.amap.decode(addr, modes or self.modes)
        if target.ok and self.reserved[port] and target.dram:
            return replace(target, resp=SLVERR)
        way = target.row // self.build.sets
        if target.ok and not target.dram and self.handover_ways[target.part] >> way & 1:
            return replace(target, resp=SLVERR)
        return target

    # best-effort and reserved accesses, one beat each
    def _settle(self):
        # a ratio decision walks only after the access that ended its interval
        for part, cache in enumerate(self.caches):
            if cache.busy:
                self._finish_walk(part)

    def read(self, port, addr, modes=None, alloc=False):
        result = self._read(port, addr, modes, alloc)
        self._settle()
        return result

    def write(self, port, addr, data, strb, modes=None, alloc=False):
        resp = self._write(port, addr, data, strb, modes, alloc)
        self._settle()
        return resp

    def atomic(self, port, addr, op, length, size, data, modes=None, alloc=False):
        """Returns (resp, old value or None)."""
        result = self._atomic(port, addr, op, length, size, data, modes, alloc)
        self._settle()
        return result

    def _read(self, port, addr, modes, alloc):
        target = self.decode(port, addr, modes)
        if not target.ok:
            return ReadResult(target.resp, None, False, target)
        s, uncached = self._read_sector(port, target, alloc)
        return self._read_result(target, s, uncached)

    def _read_sector(self, port, target, alloc):
        """One sector read: (sector as read, whether it came from DRAM past the cache)."""
        s = None
        if target.dram:
            _, s = self._dram_access(port, target, READ, alloc)
        if s is not None:
            return s, True
        s = self.sector(target.key)
        self._ecc_access(target, False)
        return s, False

    def _read_result(self, target, s, uncached=False):
        if target.comp:
            h = target.half
            if s.poison & half_granules(h):
                return ReadResult(SLVERR, 0, True, target)
            if not s.known:
                return ReadResult(OKAY, None, False, target)
            block = bfp.decode(bytes(s.data[HALF_BYTES * h:HALF_BYTES * (h + 1)]), target.elem8)
            return ReadResult(OKAY, int.from_bytes(block, "little"), False, target)
        if s.poison:
            # an uncached read returns the data of a half without read error
            data = s.value() if uncached and s.known else None
            return ReadResult(SLVERR, data, True, target)
        return ReadResult(OKAY, s.value() if s.known else None, False, target)

    def _write(self, port, addr, data, strb, modes, alloc):
        target = self.decode(port, addr, modes)
        if not target.ok:
            return target.resp
        if target.comp:
            if strb != FULL_STRB:
                return SLVERR
            return self._write_sector(port, target, encode_half(data, target), half_strb(target.half), alloc)
        return self._write_sector(port, target, data, strb, alloc)

    def _write_sector(self, port, target, data, strb, alloc):
        raw = data.to_bytes(SECTOR_BYTES, "little")
        if target.dram:
            result, _ = self._dram_access(port, target, WRITE, alloc)
            if result.dram_write:
                # acknowledged when the DRAM scheduler takes it, so a masked write over
                # poison gets OKAY and leaves the half it covers in part poisoned
                d = self.dram_sector(target.chan, target.dsec)
                d.write(raw, strb)
                self.dram_writes[(target.chan, target.dsec)] += 1
                self.mem[target.key] = self._fetch_quiet(d)
                return OKAY
        s = self.sector(target.key)
        resp = OKAY
        # a best-effort write covering part of a granule reads the row first
        if not self.reserved[port] and any(strb >> (4 * g) & 0xF not in (0, 0xF) for g in range(GRANULES)):
            self._ecc_access(target, True)
        # a partial write over a poisoned granule changes nothing at all
        for g in range(GRANULES):
            mask = strb >> (4 * g) & 0xF
            if mask not in (0, 0xF) and not self.reserved[port] and s.poison >> g & 1:
                return SLVERR
        for g in range(GRANULES):
            mask = strb >> (4 * g) & 0xF
            if mask == 0:
                continue
            if mask != 0xF:
                if self.reserved[port] or s.poison >> g & 1:
                    resp = SLVERR
                    continue
            for j in range(4 * g, 4 * g + 4):
                if mask >> (j - 4 * g) & 1:
                    s.data[j] = raw[j]
            if mask == 0xF:
                s.poison &= ~(1 << g)
                s.flips[g] = 0
        return resp

    def _atomic(self, port, addr, op, length, size, data, modes, alloc):
        target = self.decode(port, addr, modes)
        if target.resp == DECERR:
            return DECERR, None
        if self.reserved[port] or not target.ok or target.comp or amo_malformed(op, length, size, addr):
            return SLVERR, None
        result = None
        if target.dram:
            result, _ = self._dram_access(port, target, ATOMIC, alloc)
        self._ecc_access(target, True)
        resp, old = self._atomic_apply(target, op, size, addr, data)
        if result is not None and result.dram_write:
            self._write_back(target.chan, target.dsec)
        return resp, old

    def _atomic_apply(self, target, op, size, addr, data):
        s = self.sector(target.key)
        nbytes = 1 << size
        offset = addr % SECTOR_BYTES
        granules = range(offset // 4, (offset + nbytes) // 4)
        if any(s.poison >> g & 1 for g in granules):
            return SLVERR, None
        raw = data.to_bytes(SECTOR_BYTES, "little")
        operand = int.from_bytes(raw[offset : offset + nbytes], "little")
        swap_at = (offset + 16) % SECTOR_BYTES
        swap_value = int.from_bytes(raw[swap_at : swap_at + nbytes], "little")
        if not s.known:
            return OKAY, None
        old = int.from_bytes(s.data[offset : offset + nbytes], "little")
        new = amo_compute(op, nbytes, old, operand, swap_value)
        s.data[offset : offset + nbytes] = new.to_bytes(nbytes, "little")
        return OKAY, old

    # bursts
    def sector_groups(self, addr, length, size, burst, write, modes=None, strbs=None, port=None):
        """The sector requests a burst becomes at the port, in request order. Beats of a
        compressed cube pair as the port pairs them. A group with resp set is answered by
        the port itself and sends nothing."""
        beats = burst_beats(addr, length, size, burst)
        if strbs is None:
            strbs = [beat.lanes for beat in beats]
        targets = []
        for beat in beats:
            target = self.amap.decode(beat.addr, modes or self.modes)
            if target.ok and target.dram and port is not None and self.reserved[port]:
                target = replace(target, resp=SLVERR)
            targets.append(target)

        def full(k):
            return min(size, SECTOR_LOG2) == SECTOR_LOG2 and strbs[k] == FULL_STRB

        def local(k):
            if not targets[k].ok:
                return targets[k].resp
            if write and targets[k].comp and not full(k):
                return SLVERR
            return None

        groups = []
        k = 0
        while k < len(beats):
            first = targets[k]
            if k + 1 < len(beats):
                second = targets[k + 1]
                pair = (first.ok and second.ok and first.comp and second.comp
                        and first.key == second.key and first.half != second.half
                        and (not write or (full(k) and full(k + 1))))
                if pair:
                    groups.append(SectorGroup((k, k + 1), first, (first, second), None))
                    k += 2
                    continue
            groups.append(SectorGroup((k,), first, (first,), local(k)))
            k += 1
        return groups

    def read_burst(self, port, addr, length, size, burst, modes=None, alloc=False):
        """One ReadResult per beat. A compressed pair is one sector read that serves both."""
        beats = burst_beats(addr, length, size, burst)
        results = [None] * len(beats)
        for group in self.sector_groups(addr, length, size, burst, False, modes, port=port):
            if group.resp is not None:
                results[group.beats[0]] = ReadResult(group.resp, None, False, group.target)
            elif len(group.beats) == 2:
                s, uncached = self._read_sector(port, group.target, alloc)
                for k, target in zip(group.beats, group.targets):
                    results[k] = self._read_result(target, s, uncached)
            else:
                k = group.beats[0]
                results[k] = self._read(port, beats[k].addr, modes, alloc)
            self._settle()
        return results

    def write_burst(self, port, addr, length, size, burst, beats_data, strbs, modes=None, alloc=False):
        """Response of each beat (merge_bresp gives BRESP). A compressed pair is one
        full-sector write of both encoded blocks."""
        beats = burst_beats(addr, length, size, burst)
        if strbs is None:
            strbs = [beat.lanes for beat in beats]
        resps = [None] * len(beats)
        for group in self.sector_groups(addr, length, size, burst, True, modes, strbs, port=port):
            if group.resp is not None:
                resps[group.beats[0]] = group.resp
            elif len(group.beats) == 2:
                data = 0
                for k, target in zip(group.beats, group.targets):
                    data |= encode_half(beats_data[k], target)
                resp = self._write_sector(port, group.target, data, FULL_STRB, alloc)
                for k in group.beats:
                    resps[k] = resp
            else:
                k = group.beats[0]
                resps[k] = self._write(port, beats[k].addr, beats_data[k], strbs[k], modes, alloc)
            self._settle()
        return resps

    # backdoor views for error injection
    def poison_granules(self, target, granules):
        self.sector(target.key).poison |= granules

    def fill_known(self, target, value):
        s = self.sector(target.key)
        s.data[:] = value.to_bytes(SECTOR_BYTES, "little")
        s.known = True
        s.poison = 0


class SectorGroup(NamedTuple):
    """One sector request of a burst: its beat indices (one, or two for a compressed
    pair), the target of its first beat and of each beat, and the response of a beat
    that the port answers itself (None when the request is sent)."""

    beats: tuple
    target: Target
    targets: tuple
    resp: int | None

    @property
    def sent(self):
        return self.resp is None

    @property
    def pair(self):
        return len(self.beats) == 2


def encode_half(data, target):
    """A 256-bit beat compressed into the half of its DRAM sector."""
    half = bfp.encode(data.to_bytes(SECTOR_BYTES, "little"), target.elem8)
    return int.from_bytes(half, "little") << (8 * HALF_BYTES * target.half)


def merge_bresp(resps):
    """BRESP of a write burst from its beats' responses."""
    if DECERR in resps:
        return DECERR
    if SLVERR in resps:
        return SLVERR
    return OKAY


def sector_index(addr):
    return addr >> SECTOR_LOG2


def read_bytes(addr, length, size, burst):
    """Bytes a read burst adds to its stream counter."""
    return sum(beat_bytes(beat.addr, size) for beat in burst_beats(addr, length, size, burst))


def write_bytes(strbs):
    """Bytes a write burst adds to its stream counter."""
    return sum(strobe_bytes(strb) for strb in strbs)
