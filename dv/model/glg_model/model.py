from collections import Counter
from dataclasses import dataclass, replace

from .addrmap import DECERR, OKAY, SLVERR, AddressMap, PartitionMode, Target
from .atomics import amo_compute, amo_malformed
from .cache import ATOMIC, LINE_MISS, READ, SECTOR_MISS, WRITE, Mode, PartitionCache, cache_ways
from .cube import DEFAULT_SKEW
from .params import SECTOR_BYTES, SECTOR_LOG2
from .regs import beat_bytes, strobe_bytes

GRANULES = SECTOR_BYTES // 4
FIXED, INCR, WRAP = 0, 1, 2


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
    __slots__ = ("data", "poison", "error", "known")

    def __init__(self):
        self.data = bytearray(SECTOR_BYTES)
        self.poison = False
        self.error = False
        self.known = True


class GlgModel:
    """Transaction-level reference model of the block.

    SRAM is held per partition by row and quadrant, DRAM space per channel by
    sector, each sector with a poison bit per 32-bit granule. For DRAM space
    the model keeps the value a read returns, the tags of every partition's
    cache and the contents the DRAM device should hold.

    Each access is taken as one tag lookup at the moment it is called, so the
    cache prediction is exact while a test issues DRAM-space accesses to one
    partition one at a time. A test that overlaps them feeds the partition's
    PartitionCache (caches[k]) from a monitor of the lookup stream instead.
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
        return [PartitionCache(self.build.sets, part, self._cache_mode(part))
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
        that leave the cache or change class are walked at once, and modes[part]
        then holds the masks in effect. prev_modes[part] keeps the mode it
        replaces, for bursts whose address handshake came before the frame
        start (pass modes=prev_modes to read, write or atomic). Returns the
        sectors written back."""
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
        written = cache.walk_all()
        for dsec in written:
            self._write_back(part, dsec)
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
    def dram_sector(self, part, dsec):
        d = self.dram.get((part, dsec))
        if d is None:
            d = DramSector()
            self.dram[(part, dsec)] = d
        return d

    def _fetch(self, target):
        """The sector as the DRAM returns it; a read error or a poisoned write reads as poison."""
        d = self.dram_sector(target.part, target.dsec)
        self.dram_fetches[(target.part, target.dsec)] += 1
        return self._fetch_quiet(d)

    def _write_back(self, part, dsec):
        s = self.sector(("dram", part, dsec))
        d = self.dram_sector(part, dsec)
        d.data[:] = s.data
        d.poison = s.poison != 0
        d.error = False
        d.known = s.known
        self.dram_writes[(part, dsec)] += 1

    def dram_backdoor(self, part, dsec, op, data=0, poison=0):
        """DRAM model backdoor: 1 writes the sector, 2 sets a read error, 3 clears it."""
        d = self.dram_sector(part, dsec)
        if op == 1:
            d.data[:] = data.to_bytes(SECTOR_BYTES, "little")
            d.poison = bool(poison)
            d.error = False
            d.known = True
        elif op in (2, 3):
            d.error = op == 2
        if op == 1 and not self.caches[part].resident(dsec):
            self.mem[("dram", part, dsec)] = self._fetch_quiet(d)

    def _fetch_quiet(self, d):
        s = Sector()
        s.known = d.known
        if d.poison or d.error:
            s.poison = (1 << GRANULES) - 1
        else:
            s.data[:] = d.data
        return s

    def _lookup(self, port, target, kind, alloc):
        part = target.part
        # a test may set modes[part] directly, which counts as a frame start
        if self._mode_key(part) != self._effective[part]:
            mode = self.modes[part]
            split, cpu_mask, acc_mask = self._effective[part]
            self.modes[part] = replace(mode, split=split, cpu_mask=cpu_mask, acc_mask=acc_mask)
            self.apply_mode(part, mode)
        result = self.caches[part].lookup(target.dsec, kind, alloc, self.accel[port])
        for dsec in result.writebacks:
            self._write_back(part, dsec)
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
            return Target(SLVERR, dram=True, part=target.part, dsec=target.dsec, window=target.window)
        way = target.row // self.build.sets
        if target.ok and not target.dram and self.handover_ways[target.part] >> way & 1:
            return Target(SLVERR, part=target.part, row=target.row, quad=target.quad, window=target.window)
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
        s = None
        if target.dram:
            _, s = self._dram_access(port, target, READ, alloc)
        if s is None:
            s = self.sector(target.key)
            self._ecc_access(target, False)
        if s.poison:
            return ReadResult(SLVERR, None, True, target)
        return ReadResult(OKAY, s.value() if s.known else None, False, target)

    def _write(self, port, addr, data, strb, modes, alloc):
        target = self.decode(port, addr, modes)
        if not target.ok:
            return target.resp
        raw = data.to_bytes(SECTOR_BYTES, "little")
        if target.dram:
            result, _ = self._dram_access(port, target, WRITE, alloc)
            if result.dram_write:
                d = self.dram_sector(target.part, target.dsec)
                for j in strb_to_bytes(strb):
                    d.data[j] = raw[j]
                self.dram_writes[(target.part, target.dsec)] += 1
                if strb == (1 << SECTOR_BYTES) - 1:
                    d.poison = d.error = False
                elif d.poison or d.error:
                    # a masked write keeps the sector's poison and is acknowledged
                    # when the DRAM scheduler takes it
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
        if self.reserved[port] or not target.ok or amo_malformed(op, length, size, addr):
            return SLVERR, None
        result = None
        if target.dram:
            result, _ = self._dram_access(port, target, ATOMIC, alloc)
        self._ecc_access(target, True)
        resp, old = self._atomic_apply(target, op, size, addr, data)
        if result is not None and result.dram_write:
            self._write_back(target.part, target.dsec)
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

    # backdoor views for error injection
    def poison_granules(self, target, granules):
        self.sector(target.key).poison |= granules

    def fill_known(self, target, value):
        s = self.sector(target.key)
        s.data[:] = value.to_bytes(SECTOR_BYTES, "little")
        s.known = True
        s.poison = 0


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
