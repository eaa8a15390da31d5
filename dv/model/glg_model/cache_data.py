from .atomics import amo_compute
from .cache import LINE_MISS, READ, SECTOR_MISS, UNCACHED, WRITE, Mode, PartitionCache
from .params import LINE_SECTORS, SECTOR_BYTES

GRANULES = SECTOR_BYTES // 4
HALVES = 2
HALF_BYTES = SECTOR_BYTES // HALVES
FULL_STRB = (1 << SECTOR_BYTES) - 1
HALF_STRB = (1 << HALF_BYTES) - 1
SECTOR_MASK = (1 << 8 * SECTOR_BYTES) - 1


def half_granules(half):
    return 0xF << (4 * half)


def halves(flag):
    """A per-half flag mask. A plain True, from a bench written for one flag per sector,
    stands for both halves."""
    return 0b11 if flag is True else int(flag) & 0b11


def poisoned_halves(gmask):
    """Halves holding any poisoned granule, bit h for half h."""
    return sum(1 << h for h in range(HALVES) if gmask & half_granules(h))


def granule_mask_bits(gmask):
    """Data bits of the granules set in gmask."""
    bits = 0
    for g in range(GRANULES):
        if gmask >> g & 1:
            bits |= 0xFFFFFFFF << (32 * g)
    return bits


def strb_bits(strb):
    bits = 0
    for b in range(SECTOR_BYTES):
        if strb >> b & 1:
            bits |= 0xFF << (8 * b)
    return bits


def granules_of(strb):
    """(fully written, touched) granule masks of a byte strobe."""
    full = touched = 0
    for g in range(GRANULES):
        nibble = strb >> (4 * g) & 0xF
        if nibble == 0xF:
            full |= 1 << g
        if nibble:
            touched |= 1 << g
    return full, touched


class Request:
    """One sector request of a DRAM-space lookup. For an atomic, strb holds the
    operand lanes and dword selects 8 bytes."""

    def __init__(self, kind, port, tag, dsec, strb=FULL_STRB, data=0, amo=0, dword=False,
                 alloc=False, accel=False):
        self.kind = kind
        self.port = port
        self.tag = tag
        self.dsec = dsec
        self.strb = strb
        self.data = data
        self.amo = amo
        self.dword = dword
        self.alloc = alloc
        self.accel = accel
        self.expected = None
        # poison flag of each half in the read response, set by apply()
        self.poison_halves = 0

    def key(self):
        return ("r" if self.kind == READ else "w", self.port, self.tag)

    def __repr__(self):
        name = "RWA"[self.kind]
        return f"{name}(p{self.port} t{self.tag} dsec {self.dsec:#x} strb {self.strb:#x})"


class SectorData:
    """Logical contents of one sector: data, and poison per 32-bit granule."""

    def __init__(self, data=0, poison=0):
        self.data = data
        self.poison = poison

    def copy(self):
        return SectorData(self.data, self.poison)


def apply(sector, req):
    """Performs req on sector in place and returns the expected response:
    ("r", data, poison) for a read, ("w", error, old value) otherwise. A read also
    sets req.poison_halves."""
    if req.kind == READ:
        req.poison_halves = poisoned_halves(sector.poison)
        if sector.poison:
            return ("r", sector.data & ~granule_mask_bits(sector.poison) & SECTOR_MASK, True)
        return ("r", sector.data, False)
    full, touched = granules_of(req.strb)
    if req.kind == WRITE:
        if touched & ~full & sector.poison:
            return ("w", True, 0)
        bits = strb_bits(req.strb)
        sector.data = (sector.data & ~bits) | (req.data & bits)
        sector.poison &= ~touched
        return ("w", False, 0)
    offset = (req.strb & -req.strb).bit_length() - 1
    nbytes = 8 if req.dword else 4
    want = ((1 << nbytes) - 1) << offset
    operand_granules = (0x3 << (offset // 8 * 2)) if req.dword else (1 << (offset // 4))
    if not 1 <= req.amo <= 7 or req.strb != want or offset % nbytes or \
            operand_granules & sector.poison:
        return ("w", True, 0)
    mask = (1 << (8 * nbytes)) - 1
    old = sector.data >> (8 * offset) & mask
    operand = req.data >> (8 * offset) & mask
    swap = req.data >> (8 * ((offset + 16) % SECTOR_BYTES)) & mask
    new = amo_compute(req.amo, nbytes, old, operand, swap)
    sector.data = (sector.data & ~(mask << (8 * offset))) | (new << (8 * offset))
    return ("w", False, old)


class DramImage:
    """Sector contents as the DRAM device of one channel holds them. Poison and read
    error are kept per 16-byte half, as masks with bit h for half h."""

    def __init__(self):
        self.data = {}
        self.poison = {}
        self.error = {}

    def rerr(self, dsec):
        """Read error flag of each half."""
        return halves(self.poison.get(dsec, 0)) | halves(self.error.get(dsec, 0))

    def bad(self, dsec):
        return self.rerr(dsec) != 0

    def contents(self, dsec):
        """(data, read error) as the device returns them; the data is kept under an error."""
        return self.data.get(dsec, 0), self.bad(dsec)

    def read(self, dsec):
        """The sector a fill gets: each half with a read error is poisoned and zero."""
        rerr = self.rerr(dsec)
        data, poison = self.data.get(dsec, 0), 0
        for h in range(HALVES):
            if rerr >> h & 1:
                data &= ~(strb_bits(HALF_STRB) << (8 * HALF_BYTES * h))
                poison |= half_granules(h)
        return SectorData(data, poison)

    def write(self, dsec, data, strb, poison):
        """A write whose mask covers a whole half sets that half's poison to bit h of
        poison and clears its read error. Part of a half keeps both and ORs the bit in."""
        bits = strb_bits(strb)
        self.data[dsec] = (self.data.get(dsec, 0) & ~bits) | (data & bits)
        kept, error = halves(self.poison.get(dsec, 0)), halves(self.error.get(dsec, 0))
        poison = halves(poison)
        for h in range(HALVES):
            mask = strb >> (HALF_BYTES * h) & HALF_STRB
            bit = 1 << h
            if mask == HALF_STRB:
                kept = (kept & ~bit) | (poison & bit)
                error &= ~bit
            elif mask:
                kept |= poison & bit
        self.poison[dsec] = kept
        self.error[dsec] = error


class CachedPartition:
    """Data view of one partition's DRAM space: the tag model of PartitionCache,
    the logical value of every cached sector and the DRAM image behind it.

    arrive() takes each request at its lookup (see PartitionCache for the
    order it needs) and returns the response the request must get.
    """

    def __init__(self, sets, split=16, cpu_mask=0, acc_mask=0, ratio=None, part=0):
        self.cache = PartitionCache(sets, part, Mode(split, cpu_mask, acc_mask), ratio)
        self.dram = DramImage()
        self.mem = {}

    # tag model views
    @property
    def sets(self):
        return self.cache.sets

    @property
    def ratio(self):
        return self.cache.ratio

    @property
    def problems(self):
        return self.cache.problems

    @property
    def events(self):
        return self.cache.events

    @property
    def writebacks(self):
        return self.cache.writebacks

    @property
    def walk(self):
        return self.cache.walk

    @property
    def mode(self):
        return self.cache.mode

    @property
    def handover_ways(self):
        return self.cache.handover_ways

    @property
    def done(self):
        return self.cache.done

    @property
    def deferred(self):
        return self.cache.deferred

    def frame_start(self, split, cpu_mask, acc_mask, busy=None):
        self.cache.frame_start(split, cpu_mask, acc_mask, busy)

    def handover_done(self):
        self.cache.handover_done()

    def walk_step(self, index, way):
        line = self.cache.sets[index].line[way] if self.cache.sets[index].valid[way] else None
        self._write_back(self.cache.walk_step(index, way), line)

    def _write_back(self, dsecs, line):
        for dsec in dsecs:
            sector = self.mem[dsec]
            self.dram.write(dsec, sector.data, FULL_STRB, poisoned_halves(sector.poison))
        if line is not None:
            for s in range(LINE_SECTORS):
                self.mem.pop(line * LINE_SECTORS + s, None)

    # requests
    def arrive(self, req, class_ways=None):
        result = self.cache.lookup(req.dsec, req.kind, req.alloc, req.accel, class_ways)
        self._write_back(result.writebacks, result.evicted_line)
        if result.outcome in (SECTOR_MISS, LINE_MISS):
            self.mem[req.dsec] = self.dram.read(req.dsec)
        if result.outcome != UNCACHED:
            return apply(self.mem.setdefault(req.dsec, self.dram.read(req.dsec)), req)
        return self.direct(req)

    def direct(self, req):
        dsec = req.dsec
        if req.kind == READ:
            return apply(self.dram.read(dsec), req)
        if req.kind == WRITE:
            self.dram.write(dsec, req.data, req.strb, 0)
            return ("w", False, 0)
        sector = self.dram.read(dsec)
        result = apply(sector, req)
        self.dram.write(dsec, sector.data, FULL_STRB, poisoned_halves(sector.poison))
        return result

    def cached_dirty(self, dsec):
        return self.cache.dirty(dsec)
