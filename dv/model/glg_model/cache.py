from dataclasses import dataclass, field

from .params import LINE_SECTORS, WAYS

READ, WRITE, ATOMIC = 0, 1, 2

# lookup outcomes
HIT = "hit"
SECTOR_MISS = "sector_miss"
LINE_MISS = "line_miss"
UNCACHED = "uncached"

TREE_LEVELS = 4
ALL_WAYS = (1 << WAYS) - 1

RATIO_1_1, RATIO_1_3, RATIO_1_7 = 1, 2, 3


def cache_ways(split):
    """Way mask of the cache ways at or above the split."""
    return ALL_WAYS & ~((1 << split) - 1)


def ratio_masks(split, share_log2):
    """CPU and accelerator masks of a ratio: the CPU class gets the lowest
    cache ways >> share_log2 of them, at least one while any exists."""
    count = (WAYS - split) >> share_log2
    if count == 0 and split < WAYS:
        count = 1
    cpu = ((1 << count) - 1) << split
    return cpu, cache_ways(split) & ~cpu


class TagSet:
    """Tags, sector state and replacement state of one set.

    rank[w] is the true LRU rank of way w (0 most recent, reset rank w), and
    tree is the 15-bit PLRU tree in heap order, a bit of 1 pointing to the
    upper child.
    """

    def __init__(self):
        self.valid = [False] * WAYS
        self.line = [0] * WAYS
        self.sector_valid = [0] * WAYS
        self.sector_dirty = [0] * WAYS
        self.rank = list(range(WAYS))
        self.tree = 0

    def find(self, line):
        for way in range(WAYS):
            if self.valid[way] and self.line[way] == line:
                return way
        return None

    def lru_victim(self, candidates):
        ways = [w for w in range(WAYS) if candidates >> w & 1]
        return max(ways, key=lambda w: self.rank[w])

    def plru_victim(self, candidates):
        node = 0
        low = 0
        for level in range(TREE_LEVELS):
            span = WAYS >> (level + 1)
            lower = candidates >> low & ((1 << span) - 1)
            upper = candidates >> (low + span) & ((1 << span) - 1)
            if not upper:
                go = 0
            elif not lower:
                go = 1
            else:
                go = self.tree >> node & 1
            low += go * span
            node = 2 * node + 1 + go
        return low

    def victim(self, candidates, accel):
        return self.plru_victim(candidates) if accel else self.lru_victim(candidates)

    def touch(self, way, accel):
        if accel:
            node = 0
            for level in range(TREE_LEVELS):
                upper = way >> (TREE_LEVELS - 1 - level) & 1
                if upper:
                    self.tree &= ~(1 << node)
                else:
                    self.tree |= 1 << node
                node = 2 * node + 1 + upper
            return
        mine = self.rank[way]
        for w in range(WAYS):
            if self.rank[w] < mine:
                self.rank[w] += 1
        self.rank[way] = 0

    def dirty_sectors(self, way):
        return [self.line[way] * LINE_SECTORS + s for s in range(LINE_SECTORS)
                if self.sector_dirty[way] >> s & 1]

    def invalidate(self, way):
        self.valid[way] = False
        self.sector_valid[way] = 0
        self.sector_dirty[way] = 0


@dataclass(frozen=True)
class Mode:
    split: int = 16
    cpu_mask: int = 0x00FF
    acc_mask: int = 0xFF00

    def ways(self, accel):
        return (self.acc_mask if accel else self.cpu_mask) & cache_ways(self.split)


class RatioController:
    """Interval miss-rate controller of the accelerator class.

    count() takes every accelerator-class lookup and returns True when it ends
    an interval. share_log2 is the CPU share (1 for 1:1, 2 for 1:3, 3 for 1:7).
    """

    def __init__(self, thr_low=32, thr_high=96, interval=1024):
        self.thr_low = thr_low
        self.thr_high = thr_high
        self.interval = interval
        self.share_log2 = RATIO_1_1
        self.lookups = 0
        self.misses = 0
        self.decisions = []

    @property
    def ratio(self):
        """Accelerator ways per CPU way: 1, 3 or 7."""
        return (1 << self.share_log2) - 1

    def masks(self, split):
        return ratio_masks(split, self.share_log2)

    def decide(self, lookups, misses):
        scaled = misses * 256
        if scaled < self.thr_low * lookups:
            return RATIO_1_7
        if scaled < self.thr_high * lookups:
            return RATIO_1_3
        return RATIO_1_1

    def count(self, miss):
        self.lookups += 1
        self.misses += int(miss)
        if self.lookups != self.interval:
            return False
        self.share_log2 = self.decide(self.lookups, self.misses)
        self.decisions.append(self.share_log2)
        self.lookups = self.misses = 0
        return True


class Walk:
    """One hand-over from the effective mode to a new one.

    A cache way is walked when it leaves the cache or either class bit
    changes. While the walk runs, each class allocates in its old ways less
    the walked ones.
    """

    def __init__(self, old, new, sets):
        self.old = old
        self.new = new
        old_cache, new_cache = cache_ways(old.split), cache_ways(new.split)
        self.walked = old_cache & (~new_cache | (old.cpu_mask ^ new.cpu_mask)
                                   | (old.acc_mask ^ new.acc_mask))
        self.leaving = old_cache & ~new_cache
        self.steps = [(s, w) for s in range(sets) for w in range(WAYS) if self.walked >> w & 1]
        self.remaining = set(self.steps)

    def during(self, accel):
        return self.old.ways(accel) & ~self.walked


@dataclass
class Lookup:
    """Outcome of one tag lookup.

    way is the way hit, joined or allocated (the victim on a line miss).
    writebacks are the dirty sectors of the evicted line, in sector order.
    fetch is set when the sector is read from DRAM (a fill, or an uncached
    read or atomic), dram_write when the request itself writes DRAM (an
    uncached write keeps its byte mask, an uncached atomic writes the whole
    sector).
    """

    part: int
    dsec: int
    kind: int
    alloc: bool
    accel: bool
    outcome: str = UNCACHED
    way: int | None = None
    evicted_line: int | None = None
    writebacks: list = field(default_factory=list)
    fetch: bool = False
    dram_write: bool = False

    @property
    def hit(self):
        return self.outcome == HIT

    @property
    def fill(self):
        return self.fetch and self.outcome in (SECTOR_MISS, LINE_MISS)


class PartitionCache:
    """Tag-exact model of the cache of one partition.

    The model needs the order of lookups at the partition's tag pipeline: a
    bench calls lookup() once per DRAM-space request in the order the requests
    leave the compare stage (a monitor of the lookup stream, or requests
    issued one at a time so that issue order is lookup order), and
    walk_step() for every walk step in that same stream. Lookups that wait
    (victim way still owned, allocation behind a non-allocating miss or a
    queued write-back) are counted when they finally pass, so merging,
    joining and the write-back buffer need no state here: a sector's valid
    bit is set at the lookup that allocates or joins, and an evicted dirty
    sector is written back at the lookup that evicts it.

    Modes change through frame_start(). Without a hand-over monitor, call
    walk_all() to perform the walk in its step order at the frame start.
    """

    def __init__(self, sets, part=0, mode=None, ratio=None):
        self.nsets = sets
        self.part = part
        self.sets = [TagSet() for _ in range(sets)]
        self.ratio = ratio
        self.kept_share = RATIO_1_1
        self.requested = mode or Mode()
        self.mode = self.wanted()
        self.walk = None
        self.last_walk = None
        self.after_done = 0
        self.done = []
        self.deferred = 0
        self.problems = []
        self.events = []
        self.writebacks = []

    # modes and hand-over
    def wanted(self):
        if self.ratio is None:
            return self.requested
        split = self.requested.split
        return Mode(split, *ratio_masks(split, self.ratio.share_log2))

    def class_ways(self, accel):
        if self.walk is not None:
            return self.walk.during(accel)
        return self.mode.ways(accel)

    def allowed_ways(self, accel):
        """Class ways a lookup may use; the switch to the walk's masks is seen a few
        cycles after the model starts the walk, and the end of a walk a few cycles after
        the hand-over ends, so the masks before each switch are allowed too."""
        if self.walk is not None:
            allowed = {self.walk.old.ways(accel), self.walk.during(accel)}
        else:
            allowed = {self.mode.ways(accel)}
        if self.last_walk is not None and self.after_done > 0:
            allowed.add(self.last_walk.during(accel))
        return allowed

    def set_ratio(self, enable, thr_low=32, thr_high=96, interval=1024):
        """Ratio registers applied by a frame start. Only a reset returns the ratio to 1:1, so
        a disabled controller keeps its last decision and starts from it when enabled again,
        with a new interval."""
        if not enable:
            if self.ratio is not None:
                self.kept_share = self.ratio.share_log2
            self.ratio = None
        elif self.ratio is None:
            self.ratio = RatioController(thr_low, thr_high, interval)
            self.ratio.share_log2 = self.kept_share
        else:
            self.ratio.thr_low, self.ratio.thr_high, self.ratio.interval = thr_low, thr_high, interval

    @property
    def busy(self):
        return self.walk is not None

    @property
    def handover_ways(self):
        """Ways the active split gives to the scratchpad while the cache still holds them."""
        return self.walk.leaving if self.walk is not None else 0

    def frame_start(self, split, cpu_mask, acc_mask, busy=None, ratio_enable=None):
        """Modes applied by a frame start. busy is the hand-over state the frame
        start met (the model's own when not given): during a hand-over the new
        masks apply at once and a differing split waits for the next frame start."""
        busy = self.busy if busy is None else busy
        if ratio_enable is not None and ratio_enable != (self.ratio is not None):
            self.set_ratio(ratio_enable)
        if busy:
            if split != self.requested.split:
                self.deferred += 1
            self.requested = Mode(self.requested.split, cpu_mask, acc_mask)
        else:
            self.requested = Mode(split, cpu_mask, acc_mask)
            self._maybe_start()

    def _maybe_start(self):
        want = self.wanted()
        if self.walk is None and want != self.mode:
            self.walk = Walk(self.mode, want, self.nsets)

    def replan(self):
        """A walk that has taken no step yet starts again toward the modes wanted now; the
        hardware starts no walk in the cycles a frame start takes to apply its modes."""
        walk = self.walk
        if walk is not None and len(walk.remaining) == len(walk.steps):
            self.walk = None
            self._maybe_start()

    def walk_step(self, index, way):
        """One walk step; returns the dirty sectors it writes back."""
        walk = self.walk
        if walk is None or (index, way) not in walk.remaining:
            self.problems.append(("bad walk step", index, way))
            return []
        walk.remaining.discard((index, way))
        tags = self.sets[index]
        if not tags.valid[way]:
            return []
        dirty = tags.dirty_sectors(way)
        self.writebacks += dirty
        tags.invalidate(way)
        return dirty

    def handover_done(self):
        walk = self.walk
        if walk is None:
            self.problems.append(("unexpected hand-over end",))
            return
        if walk.remaining:
            self.problems.append(("walk steps missing", len(walk.remaining)))
        for index, tags in enumerate(self.sets):
            for way in range(WAYS):
                if walk.leaving >> way & 1 and tags.valid[way]:
                    self.problems.append(("line left in a way that leaves the cache", index, way))
        self.done.append(walk)
        self.last_walk = walk
        self.after_done = 4
        self.mode = walk.new
        self.walk = None
        self._maybe_start()

    def walk_all(self):
        """Run every pending walk to its end; returns the sectors written back."""
        written = []
        while self.walk is not None:
            for index, way in list(self.walk.steps):
                if (index, way) in self.walk.remaining:
                    written += self.walk_step(index, way)
            self.handover_done()
            self.after_done = 0
        return written

    def tick(self):
        if self.after_done:
            self.after_done -= 1

    # lookups
    def lookup(self, dsec, kind, alloc, accel, class_ways=None):
        """One tag lookup. class_ways, when a monitor gives it, is checked
        against the ways the class may use at this point."""
        line, sector = dsec // LINE_SECTORS, dsec % LINE_SECTORS
        tags = self.sets[line % self.nsets]
        if class_ways is None:
            class_ways = self.class_ways(accel)
        elif class_ways not in self.allowed_ways(accel):
            self.problems.append(("illegal class ways", accel, class_ways,
                                  sorted(self.allowed_ways(accel))))
        can_alloc = alloc and class_ways != 0
        wants = can_alloc or kind == ATOMIC
        result = Lookup(self.part, dsec, kind, alloc, accel)
        way = tags.find(line)

        if self.ratio is not None and accel:
            present = way is not None and tags.sector_valid[way] >> sector & 1
            if self.ratio.count(not present):
                self._maybe_start()

        # line present
        if way is not None:
            tags.touch(way, accel)
            result.way = way
            if tags.sector_valid[way] >> sector & 1:
                result.outcome = HIT
            elif wants:
                result.outcome = SECTOR_MISS
                result.fetch = True
                tags.sector_valid[way] |= 1 << sector
            else:
                result.fetch = kind == READ
                result.dram_write = kind == WRITE
                return result
            if kind != READ:
                tags.sector_dirty[way] |= 1 << sector
            return result

        # line miss
        if can_alloc:
            victim = tags.victim(class_ways, accel)
            if tags.valid[victim]:
                result.evicted_line = tags.line[victim]
                result.writebacks = tags.dirty_sectors(victim)
                self.writebacks += result.writebacks
            self.events.append((accel, line, victim, result.evicted_line))
            tags.valid[victim] = True
            tags.line[victim] = line
            tags.sector_valid[victim] = 1 << sector
            tags.sector_dirty[victim] = (1 << sector) if kind != READ else 0
            tags.touch(victim, accel)
            result.outcome = LINE_MISS
            result.way = victim
            result.fetch = True
            return result

        # non-allocating miss, an atomic fetches and writes the whole sector back
        result.fetch = kind in (READ, ATOMIC)
        result.dram_write = kind in (WRITE, ATOMIC)
        return result

    # views
    def locate(self, dsec):
        line = dsec // LINE_SECTORS
        tags = self.sets[line % self.nsets]
        return tags, tags.find(line)

    def resident(self, dsec):
        tags, way = self.locate(dsec)
        return way is not None and bool(tags.sector_valid[way] >> (dsec % LINE_SECTORS) & 1)

    def dirty(self, dsec):
        tags, way = self.locate(dsec)
        return way is not None and bool(tags.sector_dirty[way] >> (dsec % LINE_SECTORS) & 1)

    def dirty_sectors(self):
        for tags in self.sets:
            for way in range(WAYS):
                if tags.valid[way]:
                    yield from tags.dirty_sectors(way)
