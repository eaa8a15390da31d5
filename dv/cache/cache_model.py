import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from glg_model.atomics import amo_compute  # noqa: E402

SECTOR_BYTES = 32
GRANULES = 8
FULL_STRB = (1 << SECTOR_BYTES) - 1
SECTOR_MASK = (1 << 256) - 1

READ, WRITE, ATOMIC = 0, 1, 2


def granule_mask_bits(gmask):
    """Bit mask of the data bits of the granules in gmask."""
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
    full = touched = 0
    for g in range(GRANULES):
        nib = strb >> (4 * g) & 0xF
        if nib == 0xF:
            full |= 1 << g
        if nib:
            touched |= 1 << g
    return full, touched


class Request:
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

    def key(self):
        return ("r" if self.kind == READ else "w", self.port, self.tag)

    def __repr__(self):
        name = "RWA"[self.kind]
        return f"{name}(p{self.port} t{self.tag} dsec {self.dsec:#x} strb {self.strb:#x})"


class Sector:
    """Logical contents of one sector: data, and poison per 32-bit granule."""

    def __init__(self, data=0, poison=0):
        self.data = data
        self.poison = poison

    def copy(self):
        return Sector(self.data, self.poison)


def apply(sector, req):
    """Perform req on sector in place; returns the expected response."""
    if req.kind == READ:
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
    operand_g = (0x3 << (offset // 8 * 2)) if req.dword else (1 << (offset // 4))
    if not 1 <= req.amo <= 7 or req.strb != want or offset % nbytes or operand_g & sector.poison:
        return ("w", True, 0)
    mask = (1 << (8 * nbytes)) - 1
    old = sector.data >> (8 * offset) & mask
    operand = req.data >> (8 * offset) & mask
    swap = req.data >> (8 * ((offset + 16) % SECTOR_BYTES)) & mask
    new = amo_compute(req.amo, nbytes, old, operand, swap)
    sector.data = (sector.data & ~(mask << (8 * offset))) | (new << (8 * offset))
    return ("w", False, old)


class Dram:
    """Sector contents as the dram device holds them."""

    def __init__(self):
        self.data = {}
        self.poison = {}
        self.error = {}

    def bad(self, dsec):
        return self.poison.get(dsec, False) or self.error.get(dsec, False)

    def read(self, dsec):
        if self.bad(dsec):
            return Sector(0, (1 << GRANULES) - 1)
        return Sector(self.data.get(dsec, 0), 0)

    def write(self, dsec, data, strb, poison):
        bits = strb_bits(strb)
        self.data[dsec] = (self.data.get(dsec, 0) & ~bits) | (data & bits)
        self.poison[dsec] = poison
        self.error[dsec] = False


class UncachedModel:
    """Reference of the partition with no cache ways.

    Reads and plain writes go straight to dram. An atomic fetches its sector,
    is performed on it, and the whole sector is written back, poisoned when
    any granule is.
    """

    def __init__(self):
        self.dram = Dram()
        self.problems = []

    def tick(self):
        pass

    def arrive(self, req, used_ways=0):
        if used_ways:
            self.problems.append(("class ways without cache ways", used_ways))
        dsec = req.dsec
        if req.kind == READ:
            return apply(self.dram.read(dsec), req)
        if req.kind == WRITE:
            self.dram.write(dsec, req.data, req.strb, False)
            return ("w", False, 0)
        sector = self.dram.read(dsec)
        result = apply(sector, req)
        self.dram.write(dsec, sector.data, FULL_STRB, sector.poison != 0)
        return result


SETS = 16
WAYS = 16
LINE_SECTORS = 4


class TagSet:
    def __init__(self):
        self.valid = [False] * WAYS
        self.line = [0] * WAYS
        self.sv = [0] * WAYS
        self.sd = [0] * WAYS
        self.rank = list(range(WAYS))
        self.plru = 0

    def find(self, line):
        for w in range(WAYS):
            if self.valid[w] and self.line[w] == line:
                return w
        return None

    def victim(self, candidates, accel):
        if not accel:
            best = None
            for w in range(WAYS):
                if candidates >> w & 1 and (best is None or self.rank[w] > self.rank[best]):
                    best = w
            return best
        node = index = 0
        for level in range(4):
            span = WAYS >> (level + 1)
            left = candidates >> (2 * index * span) & ((1 << span) - 1)
            right = candidates >> ((2 * index + 1) * span) & ((1 << span) - 1)
            if not left:
                go = 1
            elif not right:
                go = 0
            else:
                go = self.plru >> node & 1
            index = 2 * index + go
            node = 2 * node + 1 + go
        return index

    def touch(self, way, accel):
        if not accel:
            mine = self.rank[way]
            for w in range(WAYS):
                if self.rank[w] < mine:
                    self.rank[w] += 1
            self.rank[way] = 0
            return
        node = 0
        for level in range(4):
            right = way >> (3 - level) & 1
            if right:
                self.plru &= ~(1 << node)
            else:
                self.plru |= 1 << node
            node = 2 * node + 1 + right


def cache_of(split):
    return sum(1 << w for w in range(split, WAYS))


class Mode:
    def __init__(self, split, cpu_mask, acc_mask):
        self.split = split
        self.cpu = cpu_mask
        self.acc = acc_mask

    def key(self):
        return (self.split, self.cpu, self.acc)

    def ways(self, accel):
        return (self.acc if accel else self.cpu) & cache_of(self.split)


RATIO_SHIFT = {"1:1": 1, "1:3": 2, "1:7": 3}


def ratio_masks(split, shift):
    """The cpu share: cache ways >> shift, at least one, from the lowest cache way up."""
    count = (WAYS - split) >> shift
    if count == 0 and split < WAYS:
        count = 1
    cpu = ((1 << count) - 1) << split
    return cpu, cache_of(split) & ~cpu


class Ratio:
    """Interval miss-rate controller of the accelerator class."""

    def __init__(self, thr_low, thr_high, interval):
        self.thr_low = thr_low
        self.thr_high = thr_high
        self.interval = interval
        self.shift = RATIO_SHIFT["1:1"]
        self.lookups = 0
        self.misses = 0
        self.decisions = []

    def count(self, miss):
        """Count one lookup; returns True when it ends an interval."""
        self.lookups += 1
        self.misses += int(miss)
        if self.lookups != self.interval:
            return False
        scaled = self.misses * 256
        if scaled < self.thr_low * self.lookups:
            self.shift = RATIO_SHIFT["1:7"]
        elif scaled < self.thr_high * self.lookups:
            self.shift = RATIO_SHIFT["1:3"]
        else:
            self.shift = RATIO_SHIFT["1:1"]
        self.decisions.append(self.shift)
        self.lookups = self.misses = 0
        return True


class Transition:
    """One hand-over from the effective mode to a requested one.

    A cache way is walked when it leaves the cache or either class bit
    changes. While the walk runs, each class allocates in its old ways less
    the walked ones; scratchpad rows of the leaving ways are refused.
    """

    def __init__(self, old, new):
        self.old = old
        self.new = new
        old_cache, new_cache = cache_of(old.split), cache_of(new.split)
        self.walked = old_cache & (~new_cache | (old.cpu ^ new.cpu) | (old.acc ^ new.acc))
        self.leaving = old_cache & ~new_cache
        self.steps = {(s, w) for s in range(SETS) for w in range(WAYS) if self.walked >> w & 1}

    def during(self, accel):
        return self.old.ways(accel) & ~self.walked


class CachedModel:
    """Tag-exact reference of the partition cache, fed in lookup order."""

    def __init__(self, split, cpu_mask, acc_mask, ratio=None):
        self.ratio = ratio
        if ratio is not None:
            cpu_mask, acc_mask = ratio_masks(split, ratio.shift)
        self.mode = Mode(split, cpu_mask, acc_mask)
        self.requested = Mode(split, cpu_mask, acc_mask)
        self.transition = None
        self.last = None
        self.after_done = 0
        self.done = []
        self.deferred = 0
        self.problems = []
        self.dram = Dram()
        self.mem = {}
        self.sets = [TagSet() for _ in range(SETS)]
        self.writebacks = []
        self.events = []

    def logical(self, dsec):
        if dsec not in self.mem:
            self.mem[dsec] = self.dram.read(dsec)
        return self.mem[dsec]

    def evict(self, tags, way):
        line = tags.line[way]
        for s in range(LINE_SECTORS):
            dsec = line * 4 + s
            if tags.sd[way] >> s & 1:
                sector = self.mem[dsec]
                self.dram.write(dsec, sector.data, FULL_STRB, sector.poison != 0)
                self.writebacks.append(dsec)
            self.mem.pop(dsec, None)

    # modes and hand-over
    def allowed_ways(self, accel):
        if self.transition is not None:
            t = self.transition
            return {t.old.ways(accel), t.during(accel)}
        allowed = {self.mode.ways(accel)}
        if self.last is not None and self.after_done > 0:
            allowed.add(self.last.during(accel))
        return allowed

    def frame_start(self, split, cpu_mask, acc_mask, busy):
        """A frame start sampled while the hand-over is busy or not."""
        if busy:
            if split != self.requested.split:
                self.deferred += 1
            self.requested = Mode(self.requested.split, cpu_mask, acc_mask)
        else:
            self.requested = Mode(split, cpu_mask, acc_mask)
            self._maybe_start()

    def want(self):
        if self.ratio is None:
            return self.requested
        return Mode(self.requested.split, *ratio_masks(self.requested.split, self.ratio.shift))

    def _maybe_start(self):
        want = self.want()
        if self.transition is None and want.key() != self.mode.key():
            self.transition = Transition(self.mode, want)

    def walk_step(self, index, way):
        t = self.transition
        if t is None or (index, way) not in t.steps:
            self.problems.append(("bad walk step", index, way))
            return
        t.steps.discard((index, way))
        tags = self.sets[index]
        if tags.valid[way]:
            self.evict(tags, way)
            tags.valid[way] = False
            tags.sv[way] = 0
            tags.sd[way] = 0

    def handover_done(self):
        t = self.transition
        if t is None:
            self.problems.append(("unexpected hand-over end",))
            return
        if t.steps:
            self.problems.append(("walk steps missing", len(t.steps)))
        self.done.append(t)
        self.last = t
        self.after_done = 4
        self.mode = t.new
        self.transition = None
        self._maybe_start()

    def tick(self):
        if self.after_done:
            self.after_done -= 1

    def arrive(self, req, used_ways=None):
        dsec = req.dsec
        line, s = dsec >> 2, dsec & 3
        tags = self.sets[line % SETS]
        allowed = self.allowed_ways(req.accel)
        class_ways = used_ways if used_ways is not None else self.mode.ways(req.accel)
        if class_ways not in allowed:
            self.problems.append(("illegal class ways", req.accel, class_ways, sorted(allowed)))
        can_alloc = req.alloc and class_ways != 0
        wants = can_alloc or req.kind == ATOMIC
        way = tags.find(line)
        if self.ratio is not None and req.accel:
            hit = way is not None and tags.sv[way] >> s & 1
            if self.ratio.count(not hit):
                self._maybe_start()
        if way is not None:
            tags.touch(way, req.accel)
            if not tags.sv[way] >> s & 1:
                if not wants:
                    return self.direct(req)
                tags.sv[way] |= 1 << s
                self.mem[dsec] = self.dram.read(dsec)
            if req.kind != READ:
                tags.sd[way] |= 1 << s
            return apply(self.logical(dsec), req)
        if can_alloc:
            victim = tags.victim(class_ways, req.accel)
            evicted = tags.line[victim] if tags.valid[victim] else None
            if evicted is not None:
                self.evict(tags, victim)
            self.events.append((req.accel, line, victim, evicted))
            tags.valid[victim] = True
            tags.line[victim] = line
            tags.sv[victim] = 1 << s
            tags.sd[victim] = (1 << s) if req.kind != READ else 0
            tags.touch(victim, req.accel)
            self.mem[dsec] = self.dram.read(dsec)
            return apply(self.mem[dsec], req)
        return self.direct(req)

    def direct(self, req):
        dsec = req.dsec
        if req.kind == READ:
            return apply(self.dram.read(dsec), req)
        if req.kind == WRITE:
            self.dram.write(dsec, req.data, req.strb, False)
            return ("w", False, 0)
        sector = self.dram.read(dsec)
        result = apply(sector, req)
        self.dram.write(dsec, sector.data, FULL_STRB, sector.poison != 0)
        return result
