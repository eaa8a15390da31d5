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
# cycles from a lookup leaving the compare stage to its count in the ratio controller
RATIO_FLAG_LAG = 1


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
    """Interval miss-rate controller of the accelerator class of a partition.

    count() takes an accelerator-class lookup alone in its cycle and returns the
    decision when it ends an interval. A partition's two slices can each look up
    once a cycle, so a timed bench calls add() for every lookup of a cycle and
    close() at its end: both lookups fall in the interval that the cycle ends.
    share_log2 is the CPU share (1 for 1:1, 2 for 1:3, 3 for 1:7).
    """

    def __init__(self, thr_low=32, thr_high=96, interval=1024):
        self.thr_low = thr_low
        self.thr_high = thr_high
        self.interval = interval
        self.share_log2 = RATIO_1_1
        self.lookups = 0
        self.misses = 0
        self.counted = False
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
        """Counts one lookup; returns the decision when it ends an interval, else None."""
        self.add(miss)
        return self.close()

    def add(self, miss):
        """Counts one lookup of the current cycle."""
        self.counted = True
        self.lookups += 1
        self.misses += int(miss)

    def close(self):
        """End of a cycle. An interval ends only in a cycle with a lookup, once the count has
        reached the interval or gone beyond it."""
        counted, self.counted = self.counted, False
        if self.interval == 0:
            self.lookups = self.misses = 0
            return None
        if not counted or self.lookups < self.interval:
            return None
        share = self.decide(self.lookups, self.misses)
        self.decisions.append(share)
        self.lookups = self.misses = 0
        return share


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
    slice: int = 0
    chan: int = 0

    @property
    def hit(self):
        return self.outcome == HIT

    @property
    def fill(self):
        return self.fetch and self.outcome in (SECTOR_MISS, LINE_MISS)


class PartitionCache:
    """Tag-exact model of the cache of one partition, over its slices.

    Slice s holds the sets whose index has s as its top bit, so a line of
    slice s lives in set {s, line low bits}. The slices share the ways, the
    mode, the walk and the ratio controller. LRU ranks and PLRU trees are kept
    per set, so the two slices never touch each other's replacement state.
    With slices=1 the model is that of one cache over all its sets.

    The model needs the order of lookups at each slice's tag pipeline: a
    bench calls lookup() once per DRAM-space request in the order the requests
    leave the compare stage (a monitor of the lookup streams, or requests
    issued one at a time so that issue order is lookup order), and
    walk_step() for every walk step in that same stream. Lookups of different
    slices touch disjoint sets, so only their order against mode changes and
    ratio intervals matters. Lookups that wait
    (victim way still owned, allocation behind a non-allocating miss or a
    queued write-back) are counted when they finally pass, so merging,
    joining and the write-back buffer need no state here: a sector's valid
    bit is set at the lookup that allocates or joins, and an evicted dirty
    sector is written back at the lookup that evicts it.

    Modes change through frame_start(). Without a hand-over monitor, call
    walk_all() to perform the walk in its step order at the frame start.
    """

    def __init__(self, sets, part=0, mode=None, ratio=None, slices=1):
        self.nsets = sets
        self.part = part
        self.slices = slices
        self.slice_sets = sets // slices
        self.sets = [TagSet() for _ in range(sets)]
        self.ratio = ratio
        self.kept_share = RATIO_1_1
        # a timed bench lets decisions land and samples the ratio enable itself (ModeTimeline)
        self.timed = False
        self.ratio_sampled = None
        self.decided = []
        # accelerator lookups of a timed bench on their way to the ratio controller, as their
        # miss flags, oldest cycle first
        self.ratio_flags = [[] for _ in range(RATIO_FLAG_LAG + 1)]
        self.requested = mode or Mode()
        self.mode = self.wanted()
        self.walk = None
        self.done = []
        self.deferred = 0
        self.problems = []
        self.events = []
        self.writebacks = []

    # modes and hand-over
    @property
    def share_log2(self):
        return self.ratio.share_log2 if self.ratio is not None else self.kept_share

    def wanted(self):
        use_ratio = self.ratio is not None if self.ratio_sampled is None else self.ratio_sampled
        if not use_ratio:
            return self.requested
        split = self.requested.split
        return Mode(split, *ratio_masks(split, self.share_log2))

    def land(self, share):
        """A ratio decision takes effect. With the controller disabled since the decision it
        becomes the kept ratio."""
        if self.ratio is not None:
            self.ratio.share_log2 = share
        else:
            self.kept_share = share

    def class_ways(self, accel):
        if self.walk is not None:
            return self.walk.during(accel)
        return self.mode.ways(accel)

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

    def set_index(self, line, slice=0):
        return slice * self.slice_sets + line % self.slice_sets

    def slice_of_set(self, index):
        return index // self.slice_sets

    def walk_step(self, index, way):
        """One walk step on the partition's set index; returns the dirty sectors it writes back,
        all of the slice that holds the set."""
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
        self.mode = walk.new
        self.walk = None
        if not self.timed:
            self._maybe_start()

    def walk_all(self):
        """Run every pending walk to its end; returns the sectors written back."""
        return [dsec for _, dsec in self.walk_all_slices()]

    def walk_all_slices(self):
        """walk_all() with each sector written back as (slice, sector)."""
        written = []
        while self.walk is not None:
            for index, way in list(self.walk.steps):
                if (index, way) in self.walk.remaining:
                    slice = self.slice_of_set(index)
                    written += [(slice, dsec) for dsec in self.walk_step(index, way)]
            self.handover_done()
        return written

    # lookups
    def lookup(self, dsec, kind, alloc, accel, class_ways=None, slice=0):
        """One tag lookup in a slice. class_ways, when a timed bench gives it,
        replaces the ways of the current walk state (see ModeTimeline), and a
        timed bench ends each cycle's ratio count in ModeTimeline.end_cycle()."""
        line, sector = dsec // LINE_SECTORS, dsec % LINE_SECTORS
        tags = self.sets[self.set_index(line, slice)]
        if class_ways is None:
            class_ways = self.class_ways(accel)
        can_alloc = alloc and class_ways != 0
        wants = can_alloc or kind == ATOMIC
        result = Lookup(self.part, dsec, kind, alloc, accel, slice=slice,
                        chan=self.part * self.slices + slice)
        way = tags.find(line)

        present = way is not None and tags.sector_valid[way] >> sector & 1
        if self.timed and accel:
            self.ratio_flags[-1].append(not present)
        elif self.ratio is not None and accel:
            share = self.ratio.count(not present)
            if share is not None:
                self.land(share)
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

    def close_cycle(self):
        """End of a timed cycle. The controller counts the lookups that left the compare stage
        RATIO_FLAG_LAG cycles before, under its settings of this cycle, and decides an interval
        that they end. A disabled controller drops them."""
        flags = self.ratio_flags.pop(0)
        self.ratio_flags.append([])
        if self.ratio is None:
            return
        for miss in flags:
            self.ratio.add(miss)
        share = self.ratio.close()
        if share is not None:
            self.decided.append(share)

    # views
    def locate(self, dsec, slice=0):
        line = dsec // LINE_SECTORS
        tags = self.sets[self.set_index(line, slice)]
        return tags, tags.find(line)

    def resident(self, dsec, slice=0):
        tags, way = self.locate(dsec, slice)
        return way is not None and bool(tags.sector_valid[way] >> (dsec % LINE_SECTORS) & 1)

    def dirty(self, dsec, slice=0):
        tags, way = self.locate(dsec, slice)
        return way is not None and bool(tags.sector_dirty[way] >> (dsec % LINE_SECTORS) & 1)

    def dirty_sectors(self, slice=None):
        """Dirty sectors of one slice, or of every slice when slice is None."""
        for index, tags in enumerate(self.sets):
            if slice is not None and self.slice_of_set(index) != slice:
                continue
            for way in range(WAYS):
                if tags.valid[way]:
                    yield from tags.dirty_sectors(way)


KEEP = "keep"


@dataclass
class FrameSettings:
    """An armed partition set as a frame start applies it to the cache. ratio is
    (thr_low, thr_high, interval), None for a disabled controller, or KEEP."""

    split: int
    cpu_mask: int
    acc_mask: int
    ratio: object = KEEP


class ModeTimeline:
    """Cycle timing of the mode changes of one partition cache, as the interface
    specification gives it (Hand-over and ratio).

    Cycles are numbered at the block's pins. In every cycle x a bench calls
    class_ways() and lookup() for each lookup and walk_step() for each step
    leaving the compare stage in x, then end_cycle(x) with the hand-over end and
    HANDOVER_BUSY of that cycle. The end of a hand-over is taken from the bench,
    because it waits on DRAM and port traffic; everything else is predicted, and
    HANDOVER_BUSY is checked against the prediction in every cycle.

    A lookup in cycle x uses the class ways of cycle x - 1. A walk that begins
    in cycle s sets HANDOVER_BUSY from s + 1, so its ways apply from s + 2.
    """

    REGS_LAG = 1
    SAMPLE_LAG = 3
    RATIO_LAG = 3

    def __init__(self, cache):
        self.cache = cache
        cache.timed = True
        cache.ratio_sampled = cache.ratio is not None
        self.split = cache.requested.split
        self.cpu_mask = cache.requested.cpu_mask
        self.acc_mask = cache.requested.acc_mask
        self.ratio_enable = cache.ratio is not None
        self.kept = None
        self.frames = []
        self.landing = []
        self.starting = None
        self.busy = {}
        self.begun = []

    def frame_start(self, pin, settings):
        """A frame start pulse at the block's input in cycle pin; settings is None when the
        partition's set is not armed."""
        self.frames.append((pin, settings))

    @property
    def handover_ways(self):
        """Ways the active split gives to the scratchpad while the cache still holds them."""
        return cache_ways(self.cache.mode.split) & ~cache_ways(self.split)

    @property
    def quiet(self):
        """No walk running or due, and no frame start or decision still to act."""
        return self.cache.walk is None and self.starting is None and not self.frames and not self.landing

    def blocked(self, cycle):
        return any(pin + 1 <= cycle <= pin + 3 for pin, _ in self.frames)

    def class_ways(self, accel, seen=None, cycle=None):
        """Class ways of a lookup leaving the compare stage now; a differing seen value is a problem."""
        expected = self.cache.class_ways(accel)
        if seen is not None and seen != expected:
            self.cache.problems.append(("class ways", cycle, "accelerator" if accel else "cpu",
                                        "0x%04x" % seen, "0x%04x expected" % expected))
        return expected

    def walk_step(self, index, way):
        return self.cache.walk_step(index, way)

    def end_cycle(self, cycle, done=False, busy=None):
        cache = self.cache
        self.frames = [frame for frame in self.frames if frame[0] + self.SAMPLE_LAG >= cycle]
        cache.close_cycle()
        for share in cache.decided:
            self.landing.append((cycle + self.RATIO_LAG, share))
        cache.decided = []

        if done:
            if cache.walk is None:
                cache.problems.append(("hand-over ends without a walk", cycle))
            else:
                cache.handover_done()
        if self.starting is not None and self.starting[0] == cycle:
            cache.walk = Walk(cache.mode, self.starting[1], cache.nsets)
            self.begun.append(cycle - 1)
            self.starting = None
        self.busy[cycle] = cache.walk is not None
        self.busy.pop(cycle - 8, None)
        if busy is not None and bool(busy) != self.busy[cycle]:
            cache.problems.append(("HANDOVER_BUSY", cycle, int(busy), "expected %d" % self.busy[cycle]))

        for pin, settings in self.frames:
            if pin + self.REGS_LAG == cycle:
                self._apply(pin, settings)
            if pin + self.SAMPLE_LAG == cycle:
                cache.requested = Mode(self.split, self.cpu_mask, self.acc_mask)
                cache.ratio_sampled = self.ratio_enable

        for due, share in self.landing:
            if due == cycle:
                cache.land(share)
        self.landing = [entry for entry in self.landing if entry[0] > cycle]

        if cache.walk is None and self.starting is None and not self.blocked(cycle):
            want = cache.wanted()
            if want != cache.mode:
                self.starting = (cycle + 1, want)

    def _apply(self, pin, settings):
        """The active set after a frame start, seen from the cycle after next. A split that
        differs from the active one is kept back while a hand-over runs in the cycle after the pin."""
        cache = self.cache
        met = self.busy.get(pin + 1, False)
        if settings is None:
            if self.kept is not None and met:
                cache.deferred += 1
            elif self.kept is not None:
                self.split, self.kept = self.kept, None
            return
        if met:
            if settings.split != self.split:
                self.kept = settings.split
                cache.deferred += 1
            else:
                self.kept = None
        else:
            self.split, self.kept = settings.split, None
        self.cpu_mask, self.acc_mask = settings.cpu_mask, settings.acc_mask
        if settings.ratio is None:
            self.ratio_enable = False
            cache.set_ratio(False)
        elif settings.ratio is not KEEP:
            self.ratio_enable = True
            cache.set_ratio(True, *settings.ratio)
