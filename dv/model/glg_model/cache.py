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

    def find(self, line):
        for way in range(WAYS):
            if self.valid[way] and self.line[way] == line:
                return way
        return None

    def lru_victim(self, candidates):
        ways = [w for w in range(WAYS) if candidates >> w & 1]
        return max(ways, key=lambda w: self.rank[w])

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

    Only true LRU is modelled. Accelerator-class allocation uses tree PLRU,
    whose bit order the specification leaves open, so an allocating
    accelerator lookup raises.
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
            if not accel:
                tags.touch(way)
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
            if accel:
                raise NotImplementedError("accelerator-class allocation is not modelled")
            victim = tags.lru_victim(ways)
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
            tags.touch(victim)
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
