from collections import Counter
from dataclasses import dataclass

from .addrmap import DECERR, OKAY, SLVERR, AddressMap, PartitionMode, Target
from .atomics import amo_compute, amo_malformed
from .cache import ATOMIC, LINE_MISS, READ, SECTOR_MISS, WRITE, PartitionCache
from .cube import DEFAULT_SKEW
from .params import LINE_SECTORS, SECTOR_BYTES, SECTOR_LOG2, WAYS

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
    __slots__ = ("data", "poison", "known")

    def __init__(self):
        self.data = bytearray(SECTOR_BYTES)
        self.poison = 0
        self.known = True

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
    cache (fed in lookup order, so exact only while lookups are issued one at
    a time) and the contents the DRAM device should hold.
    """

    def __init__(self, build, skew=DEFAULT_SKEW):
        self.build = build
        self.amap = AddressMap(build, skew)
        self.modes = [PartitionMode() for _ in range(build.parts)]
        self.reserved = [False] * build.ports
        self.accel = [False] * build.ports
        self.mem = {}
        self.caches = [PartitionCache(build.sets) for _ in range(build.parts)]
        self.handover_ways = [0] * build.parts
        self.dram = {}
        self.lookups = []
        self.dram_fetches = Counter()
        self.dram_writes = Counter()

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
        self.reserved = [False] * self.build.ports
        self.accel = [False] * self.build.ports
        self.caches = [PartitionCache(self.build.sets) for _ in range(self.build.parts)]
        self.handover_ways = [0] * self.build.parts

    # hand-over of ways between cache and scratchpad
    def begin_handover(self, part, old, new):
        """A frame start moved a partition from mode old to mode new.

        Ways that stay in the cache only while the hand-over runs are refused to the
        scratchpad until end_handover. Every walked way (leaving the cache or changing
        class) has its dirty sectors written back and is invalidated, sets ascending and
        ways ascending. Returns the written-back (dsec) list in walk order.
        """
        full = (1 << WAYS) - 1
        old_cache = full & ~((1 << old.split) - 1)
        new_cache = full & ~((1 << new.split) - 1)
        moved = (old.cpu_mask ^ new.cpu_mask) | (old.acc_mask ^ new.acc_mask)
        walked = old_cache & (~new_cache | moved)
        self.handover_ways[part] |= old_cache & ~new_cache
        written = []
        for tags in self.caches[part].sets:
            for way in range(WAYS):
                if not walked >> way & 1 or not tags.valid[way]:
                    continue
                for sector in range(LINE_SECTORS):
                    if tags.sector_dirty[way] >> sector & 1:
                        dsec = tags.line[way] * LINE_SECTORS + sector
                        self._write_back(part, dsec)
                        written.append(dsec)
                tags.valid[way] = False
                tags.sector_valid[way] = 0
                tags.sector_dirty[way] = 0
        return written

    def end_handover(self, part):
        self.handover_ways[part] = 0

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
        cache = self.caches[target.part]
        result = cache.lookup(self.modes[target.part], target.part, target.dsec, kind, alloc,
                              self.accel[port], self._write_back)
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
    def read(self, port, addr, modes=None, alloc=False):
        target = self.decode(port, addr, modes)
        if not target.ok:
            return ReadResult(target.resp, None, False, target)
        s = None
        if target.dram:
            _, s = self._dram_access(port, target, READ, alloc)
        if s is None:
            s = self.sector(target.key)
        if s.poison:
            return ReadResult(SLVERR, None, True, target)
        return ReadResult(OKAY, s.value() if s.known else None, False, target)

    def write(self, port, addr, data, strb, modes=None, alloc=False):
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
                d.poison = d.error = False
                self.dram_writes[(target.part, target.dsec)] += 1
        s = self.sector(target.key)
        resp = OKAY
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
        return resp

    def atomic(self, port, addr, op, length, size, data, modes=None, alloc=False):
        """Returns (resp, old value or None)."""
        target = self.decode(port, addr, modes)
        if target.resp == DECERR:
            return DECERR, None
        if self.reserved[port] or not target.ok or amo_malformed(op, length, size, addr):
            return SLVERR, None
        result = None
        if target.dram:
            result, _ = self._dram_access(port, target, ATOMIC, alloc)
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
