from dataclasses import dataclass, field

from .params import LINE_SECTORS, WAYS

READ, WRITE, ATOMIC = "read", "write", "atomic"

# lookup outcomes
HIT = "hit"
SECTOR_MISS = "sector_miss"
LINE_MISS = "line_miss"
UNCACHED = "uncached"


class TagSet:
    """Tags, sector state and replacement state of one set."""

    def __init__(self):
        self.valid = [False] * WAYS
        self.line = [0] * WAYS
        self.sector_valid = [0] * WAYS
        self.sector_dirty = [0] * WAYS
        # true lru rank per way, 0 is the most recent; the reset rank is the way index
        self.rank = list(range(WAYS))
        # tree plru in heap order, bit n set points node n at its upper child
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
        node, low, size = 0, 0, WAYS
        while size > 1:
            half = size // 2
            lower = candidates >> low & ((1 << half) - 1)
            upper = candidates >> (low + half) & ((1 << half) - 1)
            go_upper = bool(self.tree >> node & 1)
            if go_upper and not upper or not go_upper and not lower:
                go_upper = not go_upper
            if go_upper:
                low += half
            node = 2 * node + (2 if go_upper else 1)
            size = half
        return low

    def plru_touch(self, way):
        node, low, size = 0, 0, WAYS
        while size > 1:
            half = size // 2
            upper = way >= low + half
            # point away from the way just used
            if upper:
                self.tree &= ~(1 << node)
                low += half
            else:
                self.tree |= 1 << node
            node = 2 * node + (2 if upper else 1)
            size = half

    def use(self, way, accel):
        if accel:
            self.plru_touch(way)
        else:
            self.touch(way)

    def touch(self, way):
        mine = self.rank[way]
        for w in range(WAYS):
            if self.rank[w] < mine:
                self.rank[w] += 1
        self.rank[way] = 0


@dataclass
class Lookup:
    """Outcome of one tag lookup, in lookup order."""

    part: int
    dsec: int
    kind: str
    alloc: bool
    outcome: str
    fetch: bool = False
    way: int | None = None
    evicted_line: int | None = None
    writebacks: list = field(default_factory=list)
    dram_write: bool = False


class PartitionCache:
    """Tag-exact cache of one partition for CPU-class requesters.

    CPU-class lookups keep true LRU ranks and accelerator-class lookups the
    tree PLRU bits of each set.
    """

    def __init__(self, sets):
        self.sets = [TagSet() for _ in range(sets)]

    @staticmethod
    def class_ways(mode, accel):
        cache_ways = ((1 << WAYS) - 1) & ~((1 << mode.split) - 1)
        return (mode.acc_mask if accel else mode.cpu_mask) & cache_ways

    def lookup(self, mode, part, dsec, kind, alloc, accel, evict):
        """evict(part, dsec) is called for every dirty sector of a victim, in sector order."""
        line, sector = dsec // LINE_SECTORS, dsec % LINE_SECTORS
        tags = self.sets[line % len(self.sets)]
        ways = self.class_ways(mode, accel)
        can_alloc = alloc and ways != 0
        result = Lookup(part, dsec, kind, alloc, UNCACHED)
        way = tags.find(line)
        if way is not None:
            tags.use(way, accel)
            result.way = way
            if tags.sector_valid[way] >> sector & 1:
                result.outcome = HIT
            elif can_alloc or kind == ATOMIC:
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
        if can_alloc:
            victim = tags.plru_victim(ways) if accel else tags.lru_victim(ways)
            if tags.valid[victim]:
                old = tags.line[victim]
                result.evicted_line = old
                for s in range(LINE_SECTORS):
                    if tags.sector_dirty[victim] >> s & 1:
                        result.writebacks.append(old * LINE_SECTORS + s)
                        evict(part, old * LINE_SECTORS + s)
            tags.valid[victim] = True
            tags.line[victim] = line
            tags.sector_valid[victim] = 1 << sector
            tags.sector_dirty[victim] = (1 << sector) if kind != READ else 0
            tags.use(victim, accel)
            result.outcome = LINE_MISS
            result.way = victim
            result.fetch = True
            return result
        # non-allocating miss: an atomic fetches and writes the whole sector back
        result.fetch = kind in (READ, ATOMIC)
        result.dram_write = kind in (WRITE, ATOMIC)
        return result

    def resident(self, dsec):
        line, sector = dsec // LINE_SECTORS, dsec % LINE_SECTORS
        tags = self.sets[line % len(self.sets)]
        way = tags.find(line)
        return way is not None and bool(tags.sector_valid[way] >> sector & 1)

    def dirty_sectors(self):
        for tags in self.sets:
            for way in range(WAYS):
                if tags.valid[way]:
                    for s in range(LINE_SECTORS):
                        if tags.sector_dirty[way] >> s & 1:
                            yield tags.line[way] * LINE_SECTORS + s

    def walk(self, ways, evict, part):
        """Clean and invalidate every line of the given ways."""
        for tags in self.sets:
            for way in range(WAYS):
                if not ways >> way & 1:
                    continue
                if tags.valid[way]:
                    for s in range(LINE_SECTORS):
                        if tags.sector_dirty[way] >> s & 1:
                            evict(part, tags.line[way] * LINE_SECTORS + s)
                tags.valid[way] = False
                tags.sector_valid[way] = 0
                tags.sector_dirty[way] = 0
