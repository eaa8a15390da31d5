from glg_model import REDUCED, GlgModel
from glg_model.cache import (ATOMIC, HIT, KEEP, LINE_MISS, READ, SECTOR_MISS, UNCACHED, WRITE,
                             RATIO_1_1, RATIO_1_3, RATIO_1_7, FrameSettings, Mode, ModeTimeline,
                             PartitionCache, RatioController, TagSet, ratio_masks)
from glg_model.cache_data import CachedPartition, Request

SETS = REDUCED.sets


def fill_sequence(accel, mask, count):
    """Victims of count line misses to one set, each allocating."""
    cache = PartitionCache(SETS, mode=Mode(0, mask, mask))
    ways = []
    for n in range(count):
        result = cache.lookup((n + 1) * SETS * 4, READ, True, accel)
        assert result.outcome == LINE_MISS
        ways.append(result.way)
    return ways


# replacement order

def test_lru_fills_highest_way_first():
    assert fill_sequence(False, 0x00FF, 10) == [7, 6, 5, 4, 3, 2, 1, 0, 7, 6]


def test_plru_order_full_upper_half():
    # root points lower but the lower half holds no class way, so the walk goes
    # upper, and each allocation flips the path away from its way
    assert fill_sequence(True, 0xFF00, 9) == [8, 12, 10, 14, 9, 13, 11, 15, 8]


def test_plru_order_sparse_mask():
    # ways 5, 6 and 12: the lower subtree alternates between 5 and 6 while the
    # root alternates between the halves
    assert fill_sequence(True, 0x1060, 6) == [5, 12, 6, 12, 5, 12]


def test_plru_hit_steers_away():
    tags = TagSet()
    tags.touch(8, True)
    # nodes 0, 2, 5 and 11 lie on the path, and only the root points lower
    assert tags.tree == (1 << 2) | (1 << 5) | (1 << 11)
    assert tags.plru_victim(0xFF00) == 12


def test_lru_hit_reorders_ranks():
    tags = TagSet()
    tags.touch(3, False)
    assert tags.rank[:5] == [1, 2, 3, 0, 4]
    assert tags.lru_victim(0x000F) == 2


def test_cpu_lookups_leave_tree_alone():
    cache = PartitionCache(SETS, mode=Mode(0, 0x00FF, 0xFF00))
    cache.lookup(0x40, READ, True, False)
    assert all(tags.tree == 0 for tags in cache.sets)
    cache.lookup(0x80, READ, True, True)
    assert cache.sets[0].rank[7] == 0 and cache.sets[0].rank[15] == 15


# lookup outcomes

def test_sector_miss_joins_line_and_hit():
    cache = PartitionCache(SETS, mode=Mode(8, 0x0F00, 0xF000))
    first = cache.lookup(0x100, READ, True, False)
    assert (first.outcome, first.way, first.fetch) == (LINE_MISS, 11, True)
    second = cache.lookup(0x101, WRITE, True, False)
    assert (second.outcome, second.way, second.writebacks) == (SECTOR_MISS, 11, [])
    third = cache.lookup(0x101, READ, False, True)
    assert third.outcome == HIT and not third.fetch


def test_non_allocating_miss_changes_nothing():
    cache = PartitionCache(SETS, mode=Mode(8, 0x0F00, 0xF000))
    write = cache.lookup(0x200, WRITE, False, False)
    assert (write.outcome, write.fetch, write.dram_write) == (UNCACHED, False, True)
    atomic = cache.lookup(0x200, ATOMIC, False, False)
    assert (atomic.outcome, atomic.fetch, atomic.dram_write) == (UNCACHED, True, True)
    assert not any(tags.valid[w] for tags in cache.sets for w in range(16))


def test_atomic_to_present_line_takes_sector():
    cache = PartitionCache(SETS, mode=Mode(8, 0x0F00, 0xF000))
    cache.lookup(0x300, READ, True, False)
    result = cache.lookup(0x302, ATOMIC, False, False)
    assert result.outcome == SECTOR_MISS and cache.dirty(0x302)


def test_class_without_ways_does_not_allocate():
    cache = PartitionCache(SETS, mode=Mode(16, 0x00FF, 0xFF00))
    assert cache.lookup(0x40, READ, True, False).outcome == UNCACHED


def test_eviction_writes_each_dirty_sector_once():
    cache = PartitionCache(SETS, mode=Mode(14, 0x4000, 0x8000))
    line = 5
    cache.lookup(line * 4 + 1, WRITE, True, False)
    cache.lookup(line * 4 + 3, WRITE, True, False)
    cache.lookup(line * 4 + 0, READ, True, False)
    result = cache.lookup((line + SETS) * 4, READ, True, False)
    assert result.way == 14 and result.evicted_line == line
    assert result.writebacks == [line * 4 + 1, line * 4 + 3]
    again = cache.lookup((line + 2 * SETS) * 4, READ, True, False)
    assert again.writebacks == []


def test_write_back_then_reload_sees_latest_data():
    part = CachedPartition(SETS, 14, 0x4000, 0x8000)
    part.arrive(Request(WRITE, 0, 0, 0x10, data=0x1234, alloc=True))
    part.arrive(Request(READ, 0, 0, 0x10 + SETS * 4, alloc=True))
    assert part.dram.data[0x10] == 0x1234
    assert part.arrive(Request(READ, 0, 0, 0x10, alloc=True)) == ("r", 0x1234, False)


# ratio controller

def test_ratio_thresholds():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    # 256 x misses against 128 and 384
    assert ratio.decide(4, 0) == RATIO_1_7
    assert ratio.decide(4, 1) == RATIO_1_3
    assert ratio.decide(4, 2) == RATIO_1_1
    assert ratio.decide(8, 2) == RATIO_1_3
    assert ratio.decide(8, 3) == RATIO_1_1


def test_ratio_masks():
    assert ratio_masks(4, RATIO_1_1) == (0x03F0, 0xFC00)
    assert ratio_masks(4, RATIO_1_3) == (0x0070, 0xFF80)
    assert ratio_masks(4, RATIO_1_7) == (0x0010, 0xFFE0)
    assert ratio_masks(14, RATIO_1_7) == (0x4000, 0x8000)
    assert ratio_masks(16, RATIO_1_1) == (0, 0)


def test_ratio_decision_walks_changed_ways():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache = PartitionCache(SETS, mode=Mode(8, 0, 0), ratio=ratio)
    assert cache.mode == Mode(8, 0x0F00, 0xF000)
    for n in range(4):
        cache.lookup(0x40, READ, True, True)
    assert ratio.decisions == [RATIO_1_3]
    assert cache.walk is not None and cache.walk.walked == 0x0C00
    cache.walk_all()
    assert cache.mode == Mode(8, 0x0300, 0xFC00)


def test_ratio_interval_lowered_below_count():
    ratio = RatioController(thr_low=32, thr_high=96, interval=8)
    cache = PartitionCache(SETS, mode=Mode(8, 0, 0), ratio=ratio)
    for n in range(5):
        cache.lookup(0x40, READ, True, True)
    assert ratio.decisions == []
    # a frame start lowers the interval to 3 with 5 lookups counted: the next lookup ends it,
    # decided on its 6 lookups (one miss: 256 against 192 and 576)
    cache.set_ratio(True, 32, 96, 3)
    cache.lookup(0x40, READ, True, True)
    assert ratio.decisions == [RATIO_1_3] and ratio.lookups == 0
    for n in range(2):
        cache.lookup(0x40, READ, True, True)
    assert ratio.decisions == [RATIO_1_3]
    cache.lookup(0x40, READ, True, True)
    assert ratio.decisions == [RATIO_1_3, RATIO_1_7]


def test_ratio_interval_zero_never_ends():
    ratio = RatioController(thr_low=32, thr_high=96, interval=0)
    for n in range(70000):
        assert ratio.count(n % 3 == 0) is None
    assert ratio.lookups == 0 and ratio.misses == 0
    ratio.interval = 2
    assert ratio.count(False) is None
    assert ratio.count(False) == RATIO_1_7


def test_ratio_kept_while_disabled():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache = PartitionCache(SETS, mode=Mode(8, 0, 0), ratio=ratio)
    for n in range(4):
        cache.lookup(0x40, READ, True, True)
    cache.walk_all()
    cache.set_ratio(False)
    cache.frame_start(8, 0x0100, 0xFE00)
    cache.walk_all()
    cache.set_ratio(True, 32, 96, 16)
    assert cache.ratio.share_log2 == RATIO_1_3 and cache.ratio.lookups == 0
    cache.frame_start(6, 0x0100, 0xFE00)
    cache.walk_all()
    assert cache.mode == Mode(6, 0x00C0, 0xFF00)


# cycle timing of mode changes

def timed_cache(mode, ratio=None):
    cache = PartitionCache(SETS, mode=mode, ratio=ratio)
    return cache, ModeTimeline(cache)


def run_cycles(timeline, first, last, lookups=None, done=()):
    """end_cycle() from first to last; lookups maps a cycle to (dsec, accel) leaving the compare
    stage then, and the class ways each used are returned by cycle."""
    used = {}
    for cycle in range(first, last + 1):
        if lookups and cycle in lookups:
            dsec, accel = lookups[cycle]
            used[cycle] = timeline.class_ways(accel)
            timeline.cache.lookup(dsec, READ, True, accel, used[cycle])
        timeline.end_cycle(cycle, done=cycle in done)
    return used


def test_frame_start_walk_ways_from_six_cycles_after_the_pin():
    cache, timeline = timed_cache(Mode(8, 0x0F00, 0xF000))
    timeline.frame_start(100, FrameSettings(8, 0x0300, 0xFC00))
    used = run_cycles(timeline, 100, 110, {x: (0x40, False) for x in range(100, 111)})
    assert timeline.begun == [104]
    assert all(used[x] == 0x0F00 for x in range(100, 106))
    assert all(used[x] == 0x0300 for x in range(106, 111))
    assert [timeline.busy[x] for x in range(103, 106)] == [False, False, True]
    used = run_cycles(timeline, 111, 113, {x: (0x40, False) for x in range(111, 114)}, done={112})
    assert (used[112], used[113]) == (0x0300, 0x0300)
    assert cache.mode == Mode(8, 0x0300, 0xFC00) and cache.walk is None


def test_walk_end_gives_new_ways_to_the_next_lookup():
    cache, timeline = timed_cache(Mode(8, 0x0F00, 0xF000))
    timeline.frame_start(100, FrameSettings(8, 0x0700, 0xF800))
    run_cycles(timeline, 100, 110)
    used = run_cycles(timeline, 111, 114, {x: (0x40, True) for x in range(111, 115)}, done={112})
    assert (used[111], used[112], used[113]) == (0xF000, 0xF000, 0xF800)


def test_walk_after_a_walk_begins_at_its_end():
    # a frame start met by the running hand-over: the masks follow once it ends
    cache, timeline = timed_cache(Mode(8, 0x0F00, 0xF000))
    timeline.frame_start(100, FrameSettings(8, 0x0300, 0xFC00))
    run_cycles(timeline, 100, 109)
    timeline.frame_start(110, FrameSettings(10, 0x0C00, 0xF000))
    used = run_cycles(timeline, 110, 125, {x: (0x40, False) for x in range(110, 126)}, done={120})
    assert cache.deferred == 1 and timeline.kept == 10
    assert timeline.begun == [104, 120]
    assert used[120] == 0x0300 and used[121] == 0x0300 and used[122] == 0x0000
    assert timeline.busy[120] is False and timeline.busy[121] is True


def test_ratio_decision_walk_from_six_cycles_after_the_last_lookup():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache, timeline = timed_cache(Mode(8, 0, 0), ratio)
    lookups = {x: (0x40, True) for x in (200, 201, 202, 203)}
    lookups.update({x: (0x80, False) for x in range(204, 211)})
    used = run_cycles(timeline, 200, 210, lookups)
    assert ratio.decisions == [RATIO_1_3] and timeline.begun == [207]
    assert used[208] == 0x0F00 and used[209] == 0x0300


def test_no_walk_begins_while_a_frame_start_applies():
    # a decision landing in the cycle after the pin waits for the sampled modes, and takes them
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache, timeline = timed_cache(Mode(8, 0, 0), ratio)
    timeline.frame_start(302, FrameSettings(10, 0, 0, KEEP))
    run_cycles(timeline, 296, 310, {x: (0x40, True) for x in range(297, 301)})
    assert timeline.begun == [306]
    assert cache.walk.new == Mode(10, *ratio_masks(10, RATIO_1_3))


def disable_at(offset):
    """Kept ratio after a frame start that disables the controller, offset cycles after the
    cycle in which the interval's last lookup leaves the compare stage."""
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache, timeline = timed_cache(Mode(8, 0x0F00, 0xF000), ratio)
    last = 404
    timeline.frame_start(last + offset, FrameSettings(8, 0x0F00, 0xF000, None))
    run_cycles(timeline, 400, 420, {x: (0x40, True) for x in range(last - 3, last + 1)})
    return cache.share_log2, len(ratio.decisions)


def test_disable_keeps_every_decision_of_a_counted_interval():
    # a lookup is counted in the cycle after it leaves the compare stage, under the active
    # set of that cycle, which is new from the pin + 2
    assert disable_at(-2) == (RATIO_1_1, 0)
    assert disable_at(-1) == (RATIO_1_1, 0)
    for offset in (0, 1, 2, 3):
        assert disable_at(offset) == (RATIO_1_3, 1)


def test_decision_uses_the_thresholds_of_its_last_lookup():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache, timeline = timed_cache(Mode(8, 0x0F00, 0xF000), ratio)
    timeline.frame_start(503, FrameSettings(8, 0x0F00, 0xF000, (0, 0, 4)))
    run_cycles(timeline, 500, 510, {x: (0x40, True) for x in range(500, 504)})
    assert ratio.decisions == [RATIO_1_3]


# hand-over walks

def test_split_growth_walks_leaving_ways():
    cache = PartitionCache(SETS, mode=Mode(8, 0x0F00, 0xF000))
    cache.lookup(0x4, WRITE, True, False)
    cache.lookup(0x4 + SETS * 4, WRITE, True, False)
    cache.frame_start(12, 0x1000, 0xE000)
    assert cache.walk.walked == 0x1F00 and cache.walk.leaving == 0x0F00
    assert cache.class_ways(False) == 0
    written = cache.walk_all()
    assert sorted(written) == [0x4, 0x4 + SETS * 4]
    assert cache.mode.split == 12 and not cache.busy
    assert not list(cache.dirty_sectors())


def test_frame_start_during_walk_defers_split():
    cache = PartitionCache(SETS, mode=Mode(8, 0x0F00, 0xF000))
    cache.frame_start(12, 0x3000, 0xC000)
    cache.frame_start(14, 0x4000, 0x8000)
    assert cache.deferred == 1
    cache.walk_all()
    assert cache.mode == Mode(12, 0x4000, 0x8000)


def test_walk_without_steps_takes_later_modes():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache = PartitionCache(SETS, mode=Mode(8, 0, 0), ratio=ratio)
    for n in range(4):
        cache.lookup(0x40, READ, True, True)
    assert cache.walk.walked == 0x0C00
    cache.ratio = None
    cache.frame_start(10, 0x0300, 0xFC00, busy=False)
    assert cache.walk.walked == 0x0C00
    cache.replan()
    assert cache.walk.walked == 0x0F00 and cache.walk.new == Mode(10, 0x0300, 0xFC00)
    cache.walk_step(0, 8)
    cache.frame_start(12, 0x0300, 0xFC00, busy=False)
    cache.replan()
    assert cache.walk.walked == 0x0F00 and len(cache.walk.remaining) == len(cache.walk.steps) - 1


def test_line_allocated_behind_the_walk_is_a_problem():
    cache = PartitionCache(SETS, mode=Mode(8, 0x0100, 0xF000))
    cache.frame_start(10, 0x0C00, 0xF000)
    cache.walk_step(0, 8)
    cache.lookup(0x0, READ, True, False, class_ways=0x0100)
    assert cache.sets[0].valid[8]
    for index, way in cache.walk.steps:
        if (index, way) in cache.walk.remaining:
            cache.walk_step(index, way)
    cache.handover_done()
    assert cache.problems == [("line left in a way that leaves the cache", 0, 8)]


# top-level model

def test_top_model_allocates_for_accelerators():
    model = GlgModel(REDUCED)
    model.frame_start(0, 8, 0x0F00, 0xF000)
    model.accel[1] = True
    model.write(1, 0x0, 0xAB, 0xFFFFFFFF, alloc=True)
    assert model.lookups[-1].outcome == LINE_MISS and model.lookups[-1].way == 12
    written = model.frame_start(0, 16, 0, 0)
    assert written == [(0, 0)]
    assert model.dram_writes[(0, 0)] == 1


def test_top_model_ratio_decision_walks():
    from glg_model.addrmap import PartitionMode
    model = GlgModel(REDUCED)
    model.apply_mode(0, PartitionMode(split=8), ratio=(True, 32, 96, 4))
    assert (model.modes[0].cpu_mask, model.modes[0].acc_mask) == (0x0F00, 0xF000)
    model.accel[1] = True
    model.accel[2] = False
    # a CPU line in way 11 of partition 0, dirtied by the lookup that ends the interval; chunk 5
    # folds to channel 0, so the line is line 16 of channel 0, in set 0 like line 0
    model.read(2, 0x2800, alloc=True)
    for n in range(3):
        model.read(1, 0x0, alloc=True)
    model.write(1, 0x2800, 0x5A, 0xFF, alloc=True)
    # one miss in four is between the thresholds, so 1:3 moves ways 10 and 11
    assert model.ratios[0].ratio == 3
    assert (model.modes[0].cpu_mask, model.modes[0].acc_mask) == (0x0300, 0xFC00)
    # the walk writes the line back with the data of that last write
    assert model.decode(1, 0x2800).chan == 0 and model.decode(1, 0x2800).dsec == 64
    assert model.dram_writes[(0, 64)] == 1
    assert model.dram_sector(0, 64).data[0] == 0x5A


# ECC

def test_ecc_columns_from_table():
    from glg_model.ecc import codeword
    # data bit 0 is in c0, c1 and c2, data bit 31 in c3, c5 and c6
    assert codeword(1) == 0b0000111 << 32 | 1
    assert codeword(1 << 31) == 0b1101000 << 32 | 1 << 31
    assert codeword(0, poison=True) == 0x7F << 32


def test_ecc_decode_cases():
    from glg_model.ecc import CORRECTED, UNCORRECTABLE, codeword, decode
    word = codeword(0xDEADBEEF)
    assert decode(word) == (0xDEADBEEF, "clean")
    assert decode(word ^ 1 << 7) == (0xDEADBEEF, CORRECTED)
    assert decode(word ^ 1 << 35) == (0xDEADBEEF, CORRECTED)
    assert decode(word ^ 0b11) == (0, UNCORRECTABLE)
    poison = codeword(0, poison=True)
    assert decode(poison)[1] == UNCORRECTABLE
    for bit in range(39):
        assert decode(poison ^ 1 << bit)[1] == UNCORRECTABLE


def test_bank_rmw_keeps_poison_on_refused_write():
    from glg_model.bank import ArrayModel
    array = ArrayModel(4, 16, 0)
    array.write_full(0, 3, 0xFFFFFFFF, 0x1111)
    array.mem[0][3][1].flips = 2
    err, _ = array.rmw(0, 3, 0, 0, 0x30, 0xAB00)
    assert err
    data, poison, event = array.read(0, 3)
    assert poison and event is None
    assert array.mem[0][3][1].pcode


def test_reserved_write_before_atomic_write_is_ordered_after():
    from glg_model.bank import operand_granules, reserved_after_atomic
    dword = operand_granules(0xFF << 8, 1)
    word = operand_granules(0xF << 12, 0)
    assert (dword, word) == (0xC, 0x8)
    assert reserved_after_atomic(20, dword, 19, 0x04)
    assert not reserved_after_atomic(20, dword, 18, 0xFF)
    assert not reserved_after_atomic(20, dword, 19, 0x03)
    assert not reserved_after_atomic(20, word, 19, 0x04)


# slot schedule

def test_slot_anchor_and_table_switch():
    from glg_model.slots import SlotSchedule, SlotTable
    first = SlotTable([(1, None, None, None), (2, None, None, None)], 2, 3)
    second = SlotTable([(None, 3, None, None)], 1, 1)
    schedule = SlotSchedule(first)
    assert schedule.at(5) == (first, 1)
    schedule.pulse(100, second)
    # bank cycles before 116 keep the old table and index
    assert schedule.at(115) == (first, (115 // 3) % 2)
    assert schedule.at(116) == (second, 0)
    # rotating slot 1 is physical quadrant (1 + b) mod 4
    assert schedule.owner(116, (1 + 116) % 4) == 3


def test_port_grants_limit():
    from glg_model.slots import PortGrants
    grants = PortGrants(2, 1)
    grants.set_table(0, 2, 3, [(1, None, None, None), (None, None, None, None)])
    assert grants.owns_any(0) and not grants.owns_any(1)
    assert grants.limit(0) == 4 * 2 * 3
    assert grants.own(0, 0, 0) and not grants.own(0, 0, 4)


def ar_handshakes(accept, frame=None):
    """A reserved port granted every quadrant on every bank cycle, its ARs taken in the given cycles."""
    from glg_model.rsv_timing import RsvBurst, RsvPortTiming, RsvSchedules, fixed_table
    model = GlgModel(REDUCED)
    schedules = RsvSchedules(REDUCED.parts, [fixed_table((0, 0, 0, 0))] * REDUCED.parts)
    timing = RsvPortTiming(0, model, schedules)
    timing.exact_ar = True
    base = 0x10_0000_0000
    # sectors 0-3, 4-5 (continuing), 16 (not), 17 (continuing, after idle), 18 (continuing, in the frame start's decode)
    for sector, length, release in ((0, 3, 10), (4, 1, 10), (16, 0, 10), (17, 0, 40), (18, 0, 53)):
        burst = RsvBurst(base + 32 * sector, length)
        burst.release = release
        timing.queue_read(burst)
    for cycle in range(70):
        if cycle == frame:
            timing.frame_start(cycle)
        valid = bool(timing.ar_queue) and timing.ar_queue[0].release <= cycle
        timing.step(cycle, valid, valid and cycle in accept, 0, 0, 0, 0)
    return timing


def test_reserved_ar_handshake_cycles():
    # first AR at a + 5, a continuing one right after the last sector before it, a jump five cycles after
    # it is valid, and continuing ones after idle one cycle after they are valid
    assert ar_handshakes({15, 19, 25, 41, 54}).errors == []
    assert len(ar_handshakes({15, 19, 24, 41, 54}).errors) == 1
    assert len(ar_handshakes({15, 20, 26, 41, 54}).errors) == 1
    assert len(ar_handshakes({15, 19, 25, 40, 54}).errors) == 1
    assert len(ar_handshakes({15, 19, 25, 41, 55}).errors) == 1
    # a frame start in cycle 50 holds every AR in cycles 52 to 56
    assert ar_handshakes({15, 19, 25, 41, 57}, frame=50).errors == []
    assert len(ar_handshakes({15, 19, 25, 41, 54}, frame=50).errors) == 1


def ar_after_open_limit(last_accept):
    """32 single-beat reads of consecutive sectors; R beats are refused until cycle 80, so the last AR meets 31
    open bursts. ARs before it are taken as they become due (cycle 5, then one every two cycles)."""
    from glg_model.rsv_timing import RsvBurst, RsvPortTiming, RsvSchedules, fixed_table
    model = GlgModel(REDUCED)
    schedules = RsvSchedules(REDUCED.parts, [fixed_table((0, 0, 0, 0))] * REDUCED.parts)
    timing = RsvPortTiming(0, model, schedules)
    timing.exact_ar = True
    for sector in range(32):
        timing.queue_read(RsvBurst(0x10_0000_0000 + 32 * sector, 0))
    accept = set(range(5, 67, 2)) | {last_accept}
    for cycle in range(110):
        valid = bool(timing.ar_queue)
        timing.step(cycle, valid, valid and cycle in accept, 0, 0, 0, 0)
        head = timing.r_expect[0] if timing.r_expect else None
        rvalid = head is not None and cycle >= head.present_at
        if rvalid:
            timing.check_r(cycle, 1, int(cycle >= 80), head.data or 0, head.resp, int(head.last), 0, head.txid)
    return timing


def test_reserved_ar_at_open_burst_limit():
    # the beat taken in cycle 80 frees the continuing AR from cycle 81, so it may be taken from cycle 82 and is
    # due by cycle 86
    for cycle in (82, 84, 86):
        timing = ar_after_open_limit(cycle)
        assert timing.errors == [] and timing.open_limit_waits == 1
    assert len(ar_after_open_limit(81).errors) == 1
    assert len(ar_after_open_limit(87).errors) == 1


# registers

def test_time_capture_same_cycle():
    from glg_model.regs import TimeCapture
    capture = TimeCapture()
    capture.step(10, True, False)
    capture.step(20, True, False)
    assert capture.chirp_count == 2
    capture.step(30, True, True)
    assert (capture.chirp_time, capture.frame_time, capture.chirp_count) == (30, 30, 1)


def test_stream_bytes_and_quota():
    from glg_model.model import FIXED, INCR, read_bytes, write_bytes
    from glg_model.regs import RD, WR, StreamQuotas
    assert read_bytes(0x1003, 3, 2, INCR) == 1 + 3 * 4
    assert read_bytes(0x1003, 3, 2, FIXED) == 4 * 1
    assert read_bytes(0x1000, 0, 7, INCR) == 32
    assert write_bytes([0x0F0F, 0xFFFFFFFF]) == 40
    quotas = StreamQuotas([[64, 0]])
    quotas.step(0, [[64, 32]])
    quotas.step(0, [[1, 32]])
    assert quotas.status[0][RD] == 0
    quotas.step(0, [[0, 0]])
    assert quotas.status[0][RD] == 1 and quotas.status[0][WR] == 0 and quotas.dl_quota
    assert quotas.status_word() == 1


def event(addr=0, **bits):
    """An error log event with the given class bits set."""
    from glg_model.regs import DL_CLASSES, ERR_CLASSES
    e = {c: 0 for c in ERR_CLASSES + DL_CLASSES}
    e.update(bits)
    e["addr"] = addr
    return e


def test_error_log_first_source():
    from glg_model.regs import ErrorLog
    log = ErrorLog(2)
    log.step([event(), event(0x20, slverr=1)], [event(0x10, decerr=1)])
    assert (log.log_source, log.log_addr, log.status) == (1, 0x20, 0b11)
    log.step([event(0x40, decerr=1), event()], [event()])
    assert log.log_addr == 0x20 and log.count[0] == 1
    log.step([event(), event()], [event(0x80, ecc_single=3)], clear=0b11)
    assert log.count[0] == 2 and log.status == 0b100 and log.log_source == 16
    log.step([event(), event()], [event()])
    assert log.count[2] == 3



def test_error_count_saturation():
    from glg_model.regs import COUNT_MAX, ErrorLog

    quiet = [event(), event()]
    log = ErrorLog(2)
    log.count[2] = COUNT_MAX - 5
    log.step(quiet, [event(ecc_single=4), event(ecc_single=1)])
    log.step(quiet, [event(ecc_single=3), event()])
    assert log.count[2] == COUNT_MAX
    log.step(quiet, quiet)
    assert log.count[2] == COUNT_MAX
    # a clearing write restarts from the count added in its cycle, and counting goes on
    log.step(quiet, [event(ecc_single=2), event()])
    log.step(quiet, quiet, count_clear=0b100)
    assert log.count[2] == 2 and log.status == 0b100
    log.step(quiet, quiet)
    assert log.count[2] == 2

def test_top_model_mode_binding():
    from glg_model.addrmap import DECERR, OKAY
    from glg_model.params import SCRATCH_BASE
    model = GlgModel(REDUCED)
    addr = SCRATCH_BASE + 4 * 12 * SETS * 32
    assert model.read(0, addr).resp == OKAY
    model.frame_start(0, 12, 0x1000, 0xE000)
    # a burst accepted before the frame start still decodes with split 16
    assert model.read(0, addr).resp == DECERR
    assert model.read(0, addr, modes=model.prev_modes).resp == OKAY


def test_top_model_handover_refuses_leaving_rows():
    from glg_model.addrmap import OKAY, SLVERR, PartitionMode
    from glg_model.params import SCRATCH_BASE
    model = GlgModel(REDUCED)
    old = PartitionMode(split=8)
    model.apply_mode(0, old)
    new = PartitionMode(split=12, cpu_mask=0x3000, acc_mask=0xC000)
    model.begin_handover(0, old, new)
    row = 11 * SETS
    addr = SCRATCH_BASE + 4 * row * 32
    assert model.read(0, addr).resp == SLVERR
    assert model.read(0, addr - 4 * SETS * 32 * 4).resp == OKAY
    model.end_handover(0)
    assert model.read(0, addr).resp == OKAY


# address map

def dram_decode(build, addr):
    from glg_model import AddressMap, PartitionMode
    target = AddressMap(build).decode(addr, [PartitionMode()] * build.parts)
    return (target.chan, target.part, target.slice, target.dsec) if target.ok else None


def test_dram_linear_interleave():
    from glg_model import FULL
    # chunk 3 is one group in both builds: channel 3, slice 1 of partition 1
    assert dram_decode(REDUCED, 0x1800) == (3, 1, 1, 0)
    assert dram_decode(FULL, 0x1800) == (3, 1, 1, 0)
    # chunk 0x5D, sector 63: 2-bit groups 01 11 01 1 fold to 2, 3-bit groups 101 011 1 to 7
    assert dram_decode(REDUCED, 0x5D << 11 | 0x7E0) == (2, 1, 0, 23 << 6 | 63)
    assert dram_decode(FULL, 0x5D << 11 | 0x7E0) == (7, 3, 1, 11 << 6 | 63)


def test_dram_linear_window_ends():
    from glg_model import FULL
    # reduced: chunk 0x1FFFF, eight groups of 3 and a last group 1; the last sector of channel 1
    assert dram_decode(REDUCED, (1 << 28) - 32) == (1, 0, 1, (1 << 21) - 1)
    assert dram_decode(REDUCED, 1 << 28) is None
    # full: chunk 2^23 - 1, seven groups of 7 and a last group of 3 zero-extended
    assert dram_decode(FULL, (1 << 34) - 32) == (4, 2, 0, (1 << 26) - 1)
    assert dram_decode(FULL, 1 << 34) is None


def test_consecutive_chunks_rotate_over_every_channel():
    from glg_model import FULL
    for build in (REDUCED, FULL):
        chans = build.parts * 2
        for start in (0, chans * 5, chans * chans * 3):
            seen = {dram_decode(build, (start + n) << 11)[0] for n in range(chans)}
            assert seen == set(range(chans))


def test_scratchpad_quadrant():
    from glg_model import AddressMap, PartitionMode
    from glg_model.params import SCRATCH_BASE, SCRATCH_WINDOW
    target = AddressMap(REDUCED).decode(SCRATCH_BASE + SCRATCH_WINDOW + 5 * 32, [PartitionMode()] * 2)
    assert (target.part, target.row, target.quad) == (1, 1, 0)


def test_reset_cube_in_sram_and_dram():
    from glg_model import AddressMap, PartitionMode
    from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE, SRAM_CUBE_BASE
    amap = AddressMap(REDUCED)
    modes = [PartitionMode()] * 2
    # r = 5, c = 3, v = 2 in the range-major window: fields r (4 bits), v (2), c (6)
    offset = (5 | 2 << 4 | 3 << 6) << 5
    sram = amap.decode(SRAM_CUBE_BASE + offset, modes)
    # n = (3 x 4 + 2) x 16 + 5 = 229, quadrant {r'[0], r'[1]} ^ c' ^ v' = 2 ^ 3 ^ 2
    assert (sram.part, sram.row, sram.quad) == (0, 57, 3)
    # tile 4 of 8 x 8 x 1 tiles, offset 29, so linear 9120 is chunk 4, which folds to
    # channel 1 (slice 1 of partition 0), channel-local sector 1 << 6 | 29
    dram = amap.decode(DRAM_CUBE_BASE + offset, modes)
    assert (dram.chan, dram.part, dram.slice, dram.dsec) == (1, 0, 1, 93)
    chirp_major = amap.decode(SRAM_CUBE_BASE + CUBE_WINDOW + ((3 | 5 << 6 | 2 << 10) << 5), modes)
    assert (chirp_major.row, chirp_major.quad) == (57, 3)


def test_interval_ending_write_is_written_back_with_its_data():
    model = GlgModel(REDUCED)
    model.accel[0] = True
    full = (1 << 32) - 1
    mode = model.modes[0].__class__(split=8, cpu_mask=0x0F00, acc_mask=0xF000)
    model.apply_mode(0, mode, ratio=(True, 32, 96, 8))
    # one miss in eight gives 1:3, then eight hits give 1:7
    for n in range(16):
        model.read(0, 0x000, alloc=True)
    assert model.ratios[0].ratio == 7
    # line 1 takes way 9, and the write ending the interval (1:3) is walked with its data
    model.write(0, 0x080, 1, full, alloc=True)
    assert model.caches[0].locate(0x080 >> 5)[1] == 9
    for n in range(6):
        model.read(0, 0x080, alloc=True)
    model.write(0, 0x080, 2, full, alloc=True)
    assert model.ratios[0].ratio == 3
    assert int.from_bytes(model.dram_sector(0, 0x080 >> 5).data, "little") == 2


def test_handover_status_pulse_beats_clear():
    from glg_model.regs import HandoverStatus
    status = HandoverStatus()
    status.step(done=0b01, deferred=0b10)
    assert status.status == 0x0201
    status.step(done=0b01, clear=0xFFFF)
    assert status.status == 0x0001 and status.irq(0x0200) == 0 and status.irq(0x0001) == 1


def test_split_kept_in_handover():
    from glg_model.regs import ShadowSets
    sets = ShadowSets(1, {"SPLIT": 16, "WAY_MASK": 0}, [])
    sets.write(0, "SPLIT", 8)
    sets.write(0, "WAY_MASK", 5)
    sets.arm(1)
    assert sets.frame_start(busy=1) == 1
    assert sets.active[0][0] == {"SPLIT": 16, "WAY_MASK": 5}
    assert sets.frame_start(busy=1) == 1
    assert sets.frame_start() == 0 and sets.active[0][0]["SPLIT"] == 8
    assert sets.prev[0][0]["SPLIT"] == 16

    # an armed set with the active split drops a kept one
    sets.write(0, "SPLIT", 4)
    sets.arm(1)
    assert sets.frame_start(busy=1) == 1
    sets.write(0, "SPLIT", 8)
    sets.arm(1)
    assert sets.frame_start(busy=1) == 0
    assert sets.frame_start() == 0 and sets.active[0][0]["SPLIT"] == 8


def test_dram_masked_write_keeps_poison():
    from glg_model.cache_data import FULL_STRB, DramImage
    image = DramImage()
    image.write(5, 0, FULL_STRB, True)
    image.write(5, 0xAB, 0x1, False)
    assert image.contents(5) == (0xAB, True)
    image.error[6] = True
    image.write(6, 0xCD00, 0x2, False)
    assert image.contents(6) == (0xCD00, True)
    image.write(6, 0, FULL_STRB, False)
    assert image.contents(6) == (0, False)


# compressed dram cubes

def compressed_model(tiles=(3, 3, 0), elem=4, chans=2, bins=128, split=16, compress=True):
    from glg_model.addrmap import PartitionMode
    from glg_model.cube import CubeLayout
    model = GlgModel(REDUCED)
    tr, tc, tv = tiles
    cube = CubeLayout(bins=bins, chirps=64, chans=chans, elem=elem, vn=1, dram_base=0x8000,
                      tile_r_log2=tr, tile_c_log2=tc, tile_v_log2=tv, compress=compress)
    for part in range(REDUCED.parts):
        mode = PartitionMode(split=split, cube=cube, cpu_mask=0xFFFF if split < 16 else 0x00FF,
                             acc_mask=0)
        model.apply_mode(part, mode)
    return model


def cube_addr(model, order, r, c, v, part=0):
    return cube_addr_of(model.modes[part].cube, order, r, c, v, part)


def cube_addr_of(cube, order, r, c, v, part=0):
    from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE
    return DRAM_CUBE_BASE + (4 * part + order) * CUBE_WINDOW + cube.encode(order, r, c, v)


def random_block(rng, elem8):
    from glg_model import bfp
    width = 32 if elem8 else 16
    count = 8 if elem8 else 16
    # blocks of every exponent, some at the component limits
    top = rng.randint(1, width)
    values = [rng.randint(-(1 << (top - 1)), (1 << (top - 1)) - 1) for _ in range(count)]
    if rng.random() < 0.2:
        values[rng.randrange(count)] = rng.choice([(1 << (width - 1)) - 1, -(1 << (width - 1))])
    return bfp.to_beat(bfp.from_components(values, elem8))


def within_bound(written, read, elem8):
    """Every component of read within the specified error of written, computed here."""
    from glg_model import bfp
    mantissa = 15 if elem8 else 7
    a = bfp.components(bfp.from_beat(written), elem8)
    b = bfp.components(bfp.from_beat(read), elem8)
    width = max((x if x >= 0 else ~x).bit_length() + 1 for x in a)
    e = max(0, width - mantissa)
    for x, y in zip(a, b):
        top = (1 << (mantissa - 1)) - 1
        saturated = e > 0 and (x >> e) + (x >> (e - 1) & 1) > top
        bound = 0 if e == 0 else (1 << e if saturated else 1 << (e - 1))
        if abs(x - y) > bound:
            return False
    return True


SHAPES = [(3, 3, 0), (0, 3, 3), (2, 2, 2), (1, 2, 3), (0, 0, 6), (6, 0, 0), (0, 6, 0), (3, 1, 2)]


def test_compressed_address_of_every_tile_shape():
    from dataclasses import replace
    from glg_model import AddressMap, PartitionMode
    from glg_model.cube import CubeLayout
    amap = AddressMap(REDUCED)
    for tiles in SHAPES:
        for elem in (4, 8):
            tr, tc, tv = tiles
            plain = CubeLayout(bins=512, chirps=64, chans=64, elem=elem, dram_base=0x4000,
                               tile_r_log2=tr, tile_c_log2=tc, tile_v_log2=tv)
            packed = replace(plain, compress=True)
            modes = [PartitionMode(cube=packed)] * 2
            for r, c, v in [(0, 0, 0), (1, 0, 0), (5, 9, 3), (63, 63, 63), (17, 40, 62), (2, 1, 33)]:
                r %= packed.range_sectors
                # the compressed sector sits at half the uncompressed offset from the base
                offset = plain.dram_linear(r, c, v) - plain.dram_base
                want = amap.dram_linear(packed.dram_base + (offset >> 6 << 5))
                got = amap.decode(cube_addr_of(packed, 2, r, c, v), modes)
                assert (got.chan, got.dsec, got.comp, got.half, got.elem8) == \
                    (want.chan, want.dsec, True, offset >> 5 & 1, elem == 8), (tiles, elem, r, c, v)
                assert amap.decode(cube_addr_of(plain, 2, r, c, v), [PartitionMode(cube=plain)] * 2).comp is False


def test_compressed_address_examples():
    from glg_model.cube import CubeLayout
    # 8 x 8 x 1 tiles of a 16 x 64 x 2 cube: tile of (r 13, c 10, v 1) is (1 x 2 + 1) x 2 + 1 = 7,
    # offset (2 x 1 + 0) x 8 + 5 = 21, so sector 10 of the tile's half row, half 1
    cube = CubeLayout(chans=2, dram_base=0x10000, compress=True)
    assert cube.dram_linear(13, 10, 1) == 0x10000 + 7 * 1024 + 10 * 32
    assert cube.dram_half(13, 10, 1) == 1
    # 1 x 8 x 8 tiles: channel is the innermost axis with an extent above one
    cube = CubeLayout(chans=16, tile_r_log2=0, tile_c_log2=3, tile_v_log2=3, compress=True)
    assert cube.dram_linear(0, 0, 6) == cube.dram_linear(0, 0, 7) == 3 * 32
    assert (cube.dram_half(0, 0, 6), cube.dram_half(0, 0, 7)) == (0, 1)
    # 1 x 64 x 1 tiles: chirp is the only axis left
    cube = CubeLayout(tile_r_log2=0, tile_c_log2=6, tile_v_log2=0, compress=True)
    assert cube.dram_linear(3, 4, 0) == cube.dram_linear(3, 5, 0) == 3 * 1024 + 2 * 32


def test_compressed_tiles_share_rows_and_neighbours_share_sectors():
    from glg_model.cube import CubeLayout
    for tiles in SHAPES:
        tr, tc, tv = tiles
        cube = CubeLayout(bins=512, chirps=64, chans=64, tile_r_log2=tr, tile_c_log2=tc,
                          tile_v_log2=tv, dram_base=0x20000, compress=True)
        rows = {}
        sectors = {}
        for r in range(0, cube.range_sectors, max(1, cube.range_sectors // 16)):
            for c in range(0, 64, 3):
                for v in range(0, 64, 5):
                    tile, u = cube.tile_offset(r, c, v)
                    addr = cube.dram_linear(r, c, v)
                    rows.setdefault((addr - cube.dram_base) >> 11, set()).add(tile)
                    sectors.setdefault(addr, set()).add((cube.dram_half(r, c, v), r, c, v))
        for row, found in rows.items():
            assert found <= {2 * row, 2 * row + 1}, (tiles, row, found)
        # the innermost axis with an extent above one: range, then channel, then chirp
        axis = 0 if tr else (2 if tv else 1)
        for addr, blocks in sectors.items():
            assert len({half for half, *_ in blocks}) == len(blocks)
        r, c, v = 0, 0, 0
        step = [0, 0, 0]
        step[axis] = 1
        first = cube.dram_linear(r, c, v), cube.dram_half(r, c, v)
        second = cube.dram_linear(*step), cube.dram_half(*step)
        assert first[0] == second[0] and (first[1], second[1]) == (0, 1), tiles


def groups_of(model, addr, length, size, burst, write=False, strbs=None):
    return [(g.beats, g.sent) for g in model.sector_groups(addr, length, size, burst, write, strbs=strbs)]


def test_pairs_incr_wrap_fixed():
    from glg_model import FIXED, INCR, WRAP
    model = compressed_model()
    at = cube_addr(model, 0, 0, 3, 1)
    # range-major beats with 8 x 8 x 1 tiles: sectors r and r + 1 pair from even r
    assert groups_of(model, at, 3, 5, INCR) == [((0, 1), True), ((2, 3), True)]
    assert groups_of(model, at + 32, 3, 5, INCR) == [((0,), True), ((1, 2), True), ((3,), True)]
    # r = 2, 3, 0, 1 pairs, r = 1, 2, 3, 0 pairs only its middle
    assert groups_of(model, at + 64, 3, 5, WRAP) == [((0, 1), True), ((2, 3), True)]
    assert groups_of(model, at + 32, 3, 5, WRAP) == [((0,), True), ((1, 2), True), ((3,), True)]
    assert groups_of(model, at, 3, 5, FIXED) == [((0,), True), ((1,), True), ((2,), True), ((3,), True)]
    # the tile ends at r = 8, and a pair needs neighbours in one tile
    assert groups_of(model, at + 7 * 32, 1, 5, INCR) == [((0,), True), ((1,), True)]
    # chirp-major beats step across the tile's inner axis, so nothing pairs
    chirp = cube_addr(model, 1, 0, 0, 0)
    assert groups_of(model, chirp, 3, 5, INCR) == [((k,), True) for k in range(4)]


def test_pairs_narrow_and_refused_beats():
    from glg_model import INCR
    from glg_model.addrmap import DECERR, SLVERR
    model = compressed_model()
    at = cube_addr(model, 0, 0, 0, 0)
    # 16-byte reads: two beats per block, so a pair joins the second beat of one block
    # with the first of the next
    assert groups_of(model, at, 3, 4, INCR) == [((0,), True), ((1, 2), True), ((3,), True)]
    # narrow writes are refused at the port and never pair
    groups = model.sector_groups(at, 3, 4, INCR, True)
    assert [(g.beats, g.resp) for g in groups] == [((k,), SLVERR) for k in range(4)]
    # a beat with part of its strobes is refused, and its neighbour stays single
    full = (1 << 32) - 1
    groups = model.sector_groups(at, 3, 5, INCR, True, strbs=[full, full, full >> 1, full])
    assert [(g.beats, g.resp) for g in groups] == [((0, 1), None), ((2,), SLVERR), ((3,), None)]
    # three channels in a four-channel field: channel 3 is DECERR
    model = compressed_model(tiles=(0, 3, 3), chans=3)
    at = cube_addr(model, 2, 0, 0, 0)
    groups = model.sector_groups(at, 3, 5, INCR, False)
    assert [(g.beats, g.resp) for g in groups] == [((0, 1), None), ((2,), None), ((3,), DECERR)]


def test_compressed_cube_reads_back_in_every_order():
    import random
    from glg_model import FIXED, INCR, WRAP, bfp, burst_beats
    from glg_model.addrmap import OKAY
    rng = random.Random(5)
    for elem, tiles, split, alloc in [(4, (3, 3, 0), 16, False), (8, (0, 3, 3), 8, True),
                                      (4, (2, 2, 2), 8, True), (8, (1, 2, 3), 16, False)]:
        elem8 = elem == 8
        model = compressed_model(tiles=tiles, elem=elem, chans=8, split=split)
        cube = model.modes[0].cube
        R, C, V = cube.range_sectors, 8, 8
        written = {}
        # write a corner of the cube range-major in bursts of 1 to 16 beats from any sector
        coords = [(r, c, v) for c in range(C) for v in range(V) for r in range(R)]
        n = 0
        while n < len(coords):
            length = min(rng.randint(1, 16), len(coords) - n)
            r, c, v = coords[n]
            if r + length > R:
                length = R - r
            data = [random_block(rng, elem8) for _ in range(length)]
            resps = model.write_burst(0, cube_addr(model, 0, r, c, v), length - 1, 5, INCR, data,
                                      None, alloc=alloc)
            assert resps == [OKAY] * length
            for k in range(length):
                written[coords[n + k]] = data[k]
            n += length
        # read it back in each order window, with every burst type and narrow beats
        for order in range(3):
            for _ in range(60):
                r, c, v = rng.randrange(R), rng.randrange(C), rng.randrange(V)
                size = rng.choice([5, 5, 4, 2])
                burst = rng.choice([INCR, INCR, WRAP, FIXED])
                length = rng.choice([1, 3, 7]) if burst == WRAP else rng.randint(0, 7)
                at = cube_addr(model, order, r, c, v) + rng.randrange(0, 32, 1 << size)
                results = model.read_burst(1, at, length, size, burst, alloc=alloc)
                for beat, result in zip(burst_beats(at, length, size, burst), results):
                    offset = (beat.addr - cube_addr(model, order, 0, 0, 0)) & ((1 << 30) - 1)
                    key = cube.decode(order, offset)
                    if key not in written:
                        assert result.resp != OKAY or result.data == 0
                        continue
                    want = bfp.to_beat(bfp.roundtrip(bfp.from_beat(written[key]), elem8))
                    assert result.resp == OKAY and result.data == want, (order, key)
                    assert within_bound(written[key], result.data, elem8)
        # the walk writes the cached halves back, and the DRAM image holds the encoded blocks
        model.frame_start(0, 16, 0, 0)
        model.frame_start(1, 16, 0, 0)
        for key, data in list(written.items())[::7]:
            target = model.amap.decode(cube_addr(model, 0, *key), model.modes)
            raw = bytes(model.dram_sector(target.chan, target.dsec).data)
            assert raw[16 * target.half:16 * target.half + 16] == bfp.encode(bfp.from_beat(data), elem8)


def linear_of(model, r, c, v):
    return model.modes[0].cube.dram_linear(r, c, v)


def write_pair_and_single(model, alloc):
    """Blocks at r = 0 and 1 (one sector) of chirp 5, channel 1, written as one pair."""
    import random
    from glg_model import INCR
    rng = random.Random(7)
    data = [random_block(rng, False) for _ in range(2)]
    at = cube_addr(model, 0, 0, 5, 1)
    assert model.write_burst(0, at, 1, 5, INCR, data, None, alloc=alloc) == [0, 0]
    return at, data


def expect_blocks(model, at, data, poisoned, alloc):
    """Both blocks read single and as a pair: the poisoned halves SLVERR with zero data."""
    from glg_model import INCR, bfp
    from glg_model.addrmap import OKAY, SLVERR
    singles = [model.read_burst(1, at + 32 * h, 0, 5, INCR, alloc=alloc)[0] for h in range(2)]
    pair = model.read_burst(1, at, 1, 5, INCR, alloc=alloc)
    for results in (singles, pair):
        for h, result in enumerate(results):
            if poisoned >> h & 1:
                assert (result.resp, result.poison, result.data) == (SLVERR, True, 0)
            else:
                want = bfp.to_beat(bfp.roundtrip(bfp.from_beat(data[h]), False))
                assert (result.resp, result.poison, result.data) == (OKAY, False, want)


def test_poisoned_half_keeps_other_block_across_eviction():
    from glg_model.addrmap import SLVERR
    model = compressed_model(split=8)
    at, data = write_pair_and_single(model, alloc=True)
    target = model.amap.decode(at, model.modes)
    assert model.caches[target.part].dirty(target.dsec, target.slice)
    # a double-bit error in granule 5 (half 1) of the cached sector
    model.poison_granules(target, 1 << 5)
    expect_blocks(model, at, data, 0b10, alloc=True)
    # an uncompressed read of the sector sees the poison of either half
    linear = model.amap.decode(linear_of(model, 0, 5, 1), model.modes)
    assert (linear.chan, linear.dsec) == (target.chan, target.dsec)
    assert model.read(1, linear_of(model, 0, 5, 1)).resp == SLVERR
    model.frame_start(target.part, 16, 0, 0)
    assert model.dram_sector(target.chan, target.dsec).poison == 0b10
    expect_blocks(model, at, data, 0b10, alloc=False)
    model.frame_start(target.part, 8, 0xFF00, 0)
    expect_blocks(model, at, data, 0b10, alloc=True)


def test_rewritten_half_clears_its_poison():
    import random
    from glg_model import INCR, bfp
    from glg_model.addrmap import OKAY, SLVERR
    rng = random.Random(9)
    for alloc in (False, True):
        model = compressed_model(split=8)
        at, data = write_pair_and_single(model, alloc=False)
        target = model.amap.decode(at, model.modes)
        # both halves poisoned in DRAM, then a read error on half 0 too
        model.dram_backdoor(target.chan, target.dsec, 1, data=0, poison=0b11)
        model.dram_backdoor(target.chan, target.dsec, 2, halves=0b01)
        expect_blocks(model, at, data, 0b11, alloc=False)
        # chirp-major writes of 8 x 8 x 1 tiles never pair, so each block is a 16-byte write
        fresh = random_block(rng, False)
        chirp = cube_addr(model, 1, 0, 5, 1)
        groups = model.sector_groups(chirp, 1, 5, INCR, True)
        assert [g.beats for g in groups] == [(0,), (1,)]
        assert model.write_burst(0, chirp, 0, 5, INCR, [fresh], None, alloc=alloc) == [OKAY]
        data[0] = fresh
        expect_blocks(model, at, data, 0b10, alloc=alloc)
        model.frame_start(target.part, 16, 0, 0)
        d = model.dram_sector(target.chan, target.dsec)
        assert (d.poison, d.error) == (0b10, 0)
        assert bytes(d.data[:16]) == bfp.encode(bfp.from_beat(fresh), False)
        expect_blocks(model, at, data, 0b10, alloc=False)
        # rewriting half 1 alone clears the rest
        fresh = random_block(rng, False)
        assert model.write_burst(0, at + 32, 0, 5, INCR, [fresh], None, alloc=alloc) == [OKAY]
        data[1] = fresh
        expect_blocks(model, at, data, 0, alloc=alloc)
        assert model.read(1, linear_of(model, 0, 5, 1)).resp == OKAY


def test_paired_sweeps_cost_one_lookup_per_two_sectors():
    import random
    from glg_model import INCR
    rng = random.Random(11)
    for alloc, split in ((False, 16), (True, 8), (False, 8)):
        model = compressed_model(split=split, chans=1)
        at = cube_addr(model, 0, 0, 0, 0)
        # 8 x 8 x 1 tiles: a range-major sweep of one tile is 4 bursts of 16 beats
        for burst in range(4):
            data = [random_block(rng, False) for _ in range(16)]
            model.write_burst(0, at + 512 * burst, 15, 5, INCR, data, None, alloc=alloc)
        # one DRAM access per sector: a write-allocate fill, or the paired write itself
        assert len(model.lookups) == 32
        accesses = model.dram_fetches + model.dram_writes
        assert len(accesses) == 32 and set(accesses.values()) == {1}
        assert sum(model.dram_writes.values()) == (0 if alloc else 32)
        del model.lookups[:]
        model.dram_fetches.clear()
        for burst in range(4):
            model.read_burst(1, at + 512 * burst, 15, 5, INCR, alloc=alloc)
        assert len(model.lookups) == 32
        assert sum(model.dram_fetches.values()) == (0 if alloc else 32)
        assert max(model.dram_fetches.values(), default=0) <= 1
        # chirp-major over the same tile pairs nothing, one lookup per sector
        del model.lookups[:]
        model.read_burst(1, cube_addr(model, 1, 0, 0, 0), 7, 5, INCR, alloc=alloc)
        assert len(model.lookups) == 8


def test_uncached_read_with_one_half_in_error():
    from glg_model.addrmap import SLVERR
    model = compressed_model()
    at, data = write_pair_and_single(model, alloc=False)
    target = model.amap.decode(at, model.modes)
    raw = int.from_bytes(model.dram_sector(target.chan, target.dsec).data, "little")
    model.dram_backdoor(target.chan, target.dsec, 2, halves=0b01)
    # the uncompressed view returns SLVERR with half 0 zero and half 1 as held
    linear = model.read(1, linear_of(model, 0, 5, 1))
    assert (linear.resp, linear.poison, linear.data) == (SLVERR, True, raw >> 128 << 128)
    expect_blocks(model, at, data, 0b01, alloc=False)
    model.dram_backdoor(target.chan, target.dsec, 3, halves=0b01)
    expect_blocks(model, at, data, 0, alloc=False)
    assert model.read(1, linear_of(model, 0, 5, 1)).data == raw


def test_exponent_field_above_emax_reads_as_emax():
    from glg_model import INCR, bfp
    from glg_model.addrmap import OKAY
    for elem8, field, emax, mantissa in ((False, 12, 9, 7), (False, 15, 9, 7), (True, 31, 17, 15),
                                         (True, 18, 17, 15)):
        model = compressed_model(elem=8 if elem8 else 4)
        at = cube_addr(model, 0, 0, 0, 0)
        exp_bits = 5 if elem8 else 4
        count = 8 if elem8 else 16
        width = 32 if elem8 else 16
        # mantissa j is j - 3, so both signs, with the unused top bits set
        half = field
        for j in range(count):
            half |= ((j - 3) & ((1 << mantissa) - 1)) << (exp_bits + mantissa * j)
        half |= ((1 << 128) - 1) >> (exp_bits + mantissa * count) << (exp_bits + mantissa * count)
        # written through DRAM linear, where the bytes are not compressed
        assert model.write(0, 0x8000, half | half << 128, (1 << 32) - 1) == OKAY
        want = 0
        for j in range(count):
            want |= ((j - 3) << emax & ((1 << width) - 1)) << (width * j)
        results = model.read_burst(1, at, 1, 5, INCR)
        assert [(r.resp, r.data) for r in results] == [(OKAY, want)] * 2, (elem8, field)
        assert bfp.decode(half.to_bytes(16, "little"), elem8) == want.to_bytes(32, "little")


def test_top_exponent_saturates_without_wrapping():
    from glg_model import bfp
    # 32767 rounds up to a mantissa of 64, saturated to 63, and returns 32256
    block = bfp.from_components([32767, -32768, 1, -1] + [0] * 12, False)
    half = int.from_bytes(bfp.encode(block, False), "little")
    assert half & 0xF == 9
    assert half >> 4 & 0x7F == 63 and half >> 11 & 0x7F == 64
    assert bfp.components(bfp.roundtrip(block, False), False)[:4] == [32256, -32768, 0, 0]
    assert bfp.error_bounds(block, False)[:2] == [512, 256]
    top = (1 << 31) - 1
    block = bfp.from_components([top, -(1 << 31), 65536, -65537] + [0] * 4, True)
    half = int.from_bytes(bfp.encode(block, True), "little")
    assert half & 0x1F == 17
    assert half >> 5 & 0x7FFF == 16383
    assert bfp.components(bfp.roundtrip(block, True), True)[:4] == [16383 << 17, -(1 << 31), 1 << 17, -(1 << 17)]
    # the largest value that rounds up without carrying out of the mantissa
    block = bfp.from_components([32767 - 256, -32768] + [0] * 14, False)
    assert bfp.components(bfp.roundtrip(block, False), False)[0] == 63 << 9


def test_half_layout_bits():
    from glg_model import bfp
    # e = 0: component 0 is 1 at bits 10:4, component 15 is -1 at bits 115:109
    block = bfp.from_components([1] + [0] * 14 + [-1], False)
    assert int.from_bytes(bfp.encode(block, False), "little") == 1 << 4 | 0x7F << 109
    # 8-byte elements: e = 2 for a 17-bit value, mantissa (x >>> 2) + x[1]
    block = bfp.from_components([65535, 0, 0, 0, 0, 0, 0, -6], True)
    bits = int.from_bytes(bfp.encode(block, True), "little")
    assert bits & 0x1F == 2
    assert bits >> 5 & 0x7FFF == 16384 - 1
    assert bits >> (5 + 15 * 7) & 0x7FFF == (-1) & 0x7FFF
    assert bits >> 125 == 0


def test_dram_half_poison_rule():
    from glg_model.model import DramSector
    d = DramSector()
    raw = bytes(range(32))
    d.write(raw, (1 << 32) - 1, 0b10)
    assert d.poison == 0b10
    # part of half 1 keeps its flag, all of half 0 takes the write's bit
    d.write(raw, 0x00FF_FFFF, 0b01)
    assert d.poison == 0b11
    d.write(raw, 0x0000_FFFF, 0)
    assert d.poison == 0b10
    d.error = 0b11
    d.write(raw, 0xFFFF_0000, 0)
    assert (d.poison, d.error, d.rerr) == (0, 0b01, 0b01)
    d.write(raw, 0x0000_0001, 0)
    assert d.rerr == 0b01
    # a write covering none of a half leaves it
    d.write(raw, 0x0001_0000, 0b01)
    assert d.rerr == 0b01


def test_dram_image_fill_poisons_only_halves_in_error():
    from glg_model.cache_data import FULL_STRB, DramImage
    image = DramImage()
    data = int.from_bytes(bytes(range(1, 33)), "little")
    image.write(3, data, FULL_STRB, 0b10)
    fill = image.read(3)
    assert (fill.poison, fill.data) == (0xF0, data & ((1 << 128) - 1))
    image.error[3] = 0b01
    assert image.read(3).poison == 0xFF
    image.write(3, 0, 0x0000_FFFF, 0)
    assert (image.read(3).poison, image.rerr(3)) == (0xF0, 0b10)
    # a bench with one flag per sector sets True, which covers both halves
    image.error[4] = True
    assert image.read(4).poison == 0xFF


def test_compressed_misuse_writes_nothing():
    import random
    from glg_model import INCR
    from glg_model.addrmap import OKAY, SLVERR
    rng = random.Random(17)
    model = compressed_model(split=8)
    at, data = write_pair_and_single(model, alloc=True)
    lookups = len(model.lookups)
    junk = [random_block(rng, False) for _ in range(4)]
    full = (1 << 32) - 1
    # narrow beats and partial strobes are refused without a request
    assert model.write_burst(0, at, 3, 4, INCR, junk, None) == [SLVERR] * 4
    assert model.write_burst(0, at, 1, 5, INCR, junk[:2], [full, full ^ 1]) == [OKAY, SLVERR]
    assert len(model.lookups) == lookups + 1
    data[0] = junk[0]
    expect_blocks(model, at, data, 0, alloc=True)
    # an atomic to a compressed cube is malformed
    assert model.atomic(0, at, 1, 0, 2, 5) == (SLVERR, None)
    assert model.write(0, at, junk[3], full >> 16) == SLVERR
    expect_blocks(model, at, data, 0, alloc=True)
    assert len(model.lookups) == lookups + 1 + 6


def test_uncompressed_bursts_match_beat_calls():
    import random
    from glg_model import FIXED, INCR, WRAP, burst_beats
    from glg_model.params import SCRATCH_BASE, SRAM_CUBE_BASE
    rng = random.Random(19)
    models = [compressed_model(split=8, compress=False) for _ in range(2)]
    for model in models:
        model.accel[1] = True
    for step in range(300):
        base = rng.choice([0, 0x1000, SCRATCH_BASE, SRAM_CUBE_BASE, cube_addr(models[0], 0, 0, 0, 0),
                           cube_addr(models[0], 1, 0, 0, 0)])
        addr = base + rng.randrange(0, 0x4000)
        size = rng.choice([5, 5, 4, 3, 2, 0])
        burst = rng.choice([INCR, WRAP, FIXED])
        length = rng.choice([1, 3, 7, 15]) if burst == WRAP else rng.randint(0, 15)
        if burst == WRAP:
            addr &= ~((1 << size) - 1)
        port, alloc = rng.randrange(2), rng.random() < 0.5
        beats = burst_beats(addr, length, size, burst)
        if rng.random() < 0.5:
            data = [rng.getrandbits(256) for _ in beats]
            strbs = [b.lanes & rng.getrandbits(32) if rng.random() < 0.2 else b.lanes for b in beats]
            got = models[0].write_burst(port, addr, length, size, burst, data, strbs, alloc=alloc)
            want = [models[1].write(port, b.addr, data[k], strbs[k], alloc=alloc) for k, b in enumerate(beats)]
        else:
            got = models[0].read_burst(port, addr, length, size, burst, alloc=alloc)
            want = [models[1].read(port, b.addr, alloc=alloc) for b in beats]
        assert got == want, (step, hex(addr), length, size, burst)
        if step == 150:
            target = models[0].amap.decode(addr, models[0].modes)
            if target.dram:
                for model in models:
                    model.dram_backdoor(target.chan, target.dsec, 2, halves=0b10)
    assert [(lk.dsec, lk.outcome, lk.way) for lk in models[0].lookups] == \
        [(lk.dsec, lk.outcome, lk.way) for lk in models[1].lookups]
    assert models[0].dram_writes == models[1].dram_writes


# lockstep checks

def test_safety_status_bits():
    from glg_model import safety as s
    assert s.status_bit(s.OWNER, 1) == 7 and s.status_bit(s.SCHED, 3) == 12
    assert [s.status_bit(g) for g in (s.XREQ, s.XRRSP, s.XWRSP)] == [16, 17, 18]
    assert s.bit_source(7) == (s.OWNER, 1) and s.bit_source(18) == (s.XWRSP, 0)
    assert s.implemented_bits(2) == 0x700FF and s.implemented_bits(4) == 0x7FFFF
    assert s.test_word(s.COMPARE, s.XRRSP, index=5) == 0x0005_0050
    assert s.test_word(s.TEST_OWNER, s.SCHED, 1, 3) == 0x3102


def test_slot_check_bit():
    from glg_model.rsv_timing import slot_word
    from glg_model.safety import slot_check, slot_entry_ok
    # port 3 valid in slot 0: three ones in the entry, entry 5 adds two
    assert slot_check(0x83, 5) == 1
    assert slot_check(0x83, 4) == 0
    # the reset table is empty, so the check bit is the parity of the entry number
    assert [slot_check(0, e) for e in (0, 1, 3, 62, 63)] == [0, 1, 0, 1, 0]
    word = slot_word((2, None, 11, 0))
    assert slot_check(word, 9) == (1 + 1 + 3 + 1 + 1 + 2) % 2
    # a single select line flips the parity of the number, so a wrong entry with the same data fails
    for index in range(64):
        for bit in range(6):
            assert not slot_entry_ok(word, slot_check(word, index ^ 1 << bit), index)
    # bits outside the valid and owner fields are not covered
    assert slot_check(word | 0x70, 9) == slot_check(word, 9)


def test_safety_timeline():
    from glg_model.safety import detect_cycle, self_test_cycle, timeline
    assert detect_cycle(50) == 52 and detect_cycle(50, copy=True) == 50
    assert self_test_cycle(10) == 12
    t = timeline(100)
    assert (t.group_output, t.status, t.time_cycle, t.irq, t.alarm) == (102, 103, 101, 104, 104)


def run_safety(regs, steps):
    """Steps a SafetyRegs over cycles 0 onwards with time_now = 1000 + cycle; steps maps a cycle to
    the keyword arguments of its step. Returns (status, alarm, irq) after every cycle."""
    trace = []
    for cycle in range(max(steps) + 3):
        regs.step(time=1000 + cycle - 1, **steps.get(cycle, {}))
        trace.append((regs.status, regs.alarm, regs.irq))
    return trace


def test_safety_report_and_alarm():
    from glg_model import safety as s
    regs = s.SafetyRegs(2)
    bit = 1 << s.status_bit(s.ARB, 1)
    trace = run_safety(regs, {12: {"reports": bit}, 3: {"irq_en": bit}})
    # reported in x + 2 = 12: status from 13, alarm and interrupt from 14, time of 11
    assert trace[11] == (0, 0, 0) and trace[12] == (bit, 0, 0) and trace[13] == (bit, 1, 1)
    assert regs.first == s.first_word(s.ARB, 1) == 0x8000_0101 and regs.time == 1011
    # alarm enable cleared by a write in cycle 20: alarm low from 22, interrupt kept
    regs = s.SafetyRegs(2)
    trace = run_safety(regs, {12: {"reports": bit}, 3: {"irq_en": bit}, 20: {"alarm_en": 0}})
    assert trace[20] == (bit, 1, 1) and trace[21] == (bit, 0, 1)


def test_safety_first_record():
    from glg_model import safety as s
    regs = s.SafetyRegs(4)
    owner1 = 1 << s.status_bit(s.OWNER, 1)
    xreq, xwrsp = 1 << s.status_bit(s.XREQ), 1 << s.status_bit(s.XWRSP)
    # the lowest bit wins among reports of one cycle
    run_safety(regs, {5: {"reports": owner1 | xreq}})
    assert regs.first == s.first_word(s.OWNER, 1) and regs.time == 1004
    # held while any bit is set
    run_safety(regs, {2: {"reports": 1}, 4: {"clear": owner1}})
    assert regs.first == s.first_word(s.OWNER, 1) and regs.status == xreq | 1
    # a report meeting the write that clears every bit finds the status clear
    run_safety(regs, {3: {"reports": xwrsp | xreq, "clear": 0xFFFF_FFFF}})
    assert regs.status == xwrsp | xreq and regs.first == s.first_word(s.XREQ) and regs.time == 1002
    # an event wins over the clear of its own bit
    run_safety(regs, {1: {"reports": xreq, "clear": xreq}})
    assert regs.status == xwrsp | xreq


def test_safety_reset_values():
    from glg_model import safety as s
    regs = s.SafetyRegs(2)
    assert [regs.read(o) for o in (s.SAFETY_STATUS, s.SAFETY_IRQ_EN, s.SAFETY_ALARM_EN, s.SAFETY_FIRST,
                                   s.SAFETY_TIME_LO, s.SAFETY_TIME_HI, s.SAFETY_TEST)] == [0, 0, 0x700FF, 0, 0, 0, 0]
    # bits of partitions the build does not have are never set
    regs.step(reports=1 << s.status_bit(s.SCHED, 3))
    assert regs.status == 0


def test_comparator_enable_after_reset():
    from glg_model.safety import compares
    # reset low in cycle 10 alone: no compare in 10, 11 and 12
    rst = [1] * 10 + [0] + [1] * 10
    assert [c for c in range(8, 16) if not compares(rst, c)] == [10, 11, 12]
    rst = [0] * 3 + [1] * 10
    assert [compares(rst, c) for c in range(3, 7)] == [False, False, True, True]


def test_frame_start_rule():
    from glg_model.safety import frame_starts_legal, summary_load_cycles
    assert frame_starts_legal([0, 4, 8, 100])
    assert not frame_starts_legal([0, 4, 7])
    assert summary_load_cycles(20) == (22, 24)


def test_compare_test_reports():
    from glg_model import safety as s
    assert s.compare_test_report(s.XRRSP, 1, 3, 8) == 1 << 17
    assert s.compare_test_report(s.SCHED, 1, 8, 8) == 0
    assert s.compare_test_report(s.PARITY, 0, 0, 8) == 0


# two cache slices per partition

def sliced_cache(mode, ratio=None):
    return PartitionCache(SETS, mode=mode, ratio=ratio, slices=2)


def test_slice_is_the_top_bit_of_the_set():
    cache = sliced_cache(Mode(8, 0x0F00, 0xF000))
    # line 17 of each slice: set 1 in slice 0, set 8 + 1 in slice 1
    cache.lookup(17 * 4 + 2, READ, True, False, slice=0)
    assert cache.sets[1].valid[11] and not cache.sets[9].valid[11]
    assert cache.resident(17 * 4 + 2, 0) and not cache.resident(17 * 4 + 2, 1)
    cache.lookup(17 * 4 + 2, WRITE, True, False, slice=1)
    assert cache.sets[9].valid[11] and cache.sets[9].line[11] == 17
    assert cache.dirty(17 * 4 + 2, 1) and not cache.dirty(17 * 4 + 2, 0)
    assert list(cache.dirty_sectors(0)) == [] and list(cache.dirty_sectors(1)) == [17 * 4 + 2]


def test_slices_keep_their_own_replacement_state():
    cache = sliced_cache(Mode(0, 0x00FF, 0xFF00))
    # three CPU lines and two accelerator lines in set 0 of slice 0
    cpu = [cache.lookup(line * 4, READ, True, False, slice=0).way for line in (0, 8, 16)]
    acc = [cache.lookup(line * 4, READ, True, True, slice=0).way for line in (24, 32)]
    assert (cpu, acc) == ([7, 6, 5], [8, 12])
    # set 8 of slice 1 starts from the reset ranks and tree
    assert cache.lookup(0, READ, True, False, slice=1).way == 7
    assert cache.lookup(8 * 4, READ, True, True, slice=1).way == 8
    assert cache.sets[8].rank[7] == 0 and cache.sets[0].rank[5] == 0


def test_lookup_names_its_channel():
    cache = PartitionCache(SETS, part=1, mode=Mode(8, 0x0F00, 0xF000), slices=2)
    result = cache.lookup(0x40, READ, True, False, slice=1)
    assert (result.part, result.slice, result.chan) == (1, 1, 3)


def test_two_lookups_of_a_cycle_share_an_interval():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    # a cycle of two hits and one of a single hit, then two lookups: the count goes 2, 3, 5
    for misses in ((False, False), (False,)):
        for miss in misses:
            ratio.add(miss)
        assert ratio.close() is None
    ratio.add(False)
    ratio.add(True)
    # 5 lookups with 1 miss: 256 against 160 and 480. Had the fifth gone to the next interval,
    # 4 hits would have given 1:7.
    assert ratio.close() == RATIO_1_3 and (ratio.lookups, ratio.misses) == (0, 0)
    for n in range(3):
        assert ratio.count(False) is None
    assert ratio.count(False) == RATIO_1_7


def test_interval_ends_only_in_a_cycle_with_a_lookup():
    ratio = RatioController(thr_low=32, thr_high=96, interval=8)
    for n in range(5):
        ratio.add(False)
    assert ratio.close() is None
    ratio.interval = 3
    assert ratio.close() is None and ratio.lookups == 5
    ratio.add(True)
    assert ratio.close() == RATIO_1_3


def run_slice_cycles(timeline, first, last, lookups=None, done=(), steps=None):
    """run_cycles() with up to one lookup per slice a cycle: lookups maps a cycle to a list of
    (slice, dsec, accel), steps a cycle to a list of (set, way) walk steps."""
    used = {}
    for cycle in range(first, last + 1):
        for slice, dsec, accel in (lookups or {}).get(cycle, ()):
            used[cycle, slice] = timeline.class_ways(accel)
            timeline.cache.lookup(dsec, READ, True, accel, used[cycle, slice], slice=slice)
        for index, way in (steps or {}).get(cycle, ()):
            timeline.walk_step(index, way)
        timeline.end_cycle(cycle, done=cycle in done)
    return used


def test_ratio_decision_on_lookups_of_both_slices():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache = sliced_cache(Mode(8, 0, 0), ratio)
    timeline = ModeTimeline(cache)
    # CPU lines first, so the accelerator lookups of 0x40 hit in both slices
    lookups = {190: [(0, 0x40, False), (1, 0x40, False)],
               200: [(0, 0x40, True), (1, 0x40, True)],
               201: [(0, 0x40, True)],
               202: [(0, 0x40, True), (1, 0x80, True)]}
    lookups.update({x: [(0, 0x100, False)] for x in range(203, 211)})
    used = run_slice_cycles(timeline, 190, 210, lookups)
    # the lookups of cycle 202 end the interval on 5 lookups with 1 miss, and walk from four
    # cycles later
    assert ratio.decisions == [RATIO_1_3] and timeline.begun == [206]
    assert used[207, 0] == 0x0F00 and used[208, 0] == 0x0300
    assert cache.walk.walked == 0x0C00 and len(cache.walk.steps) == 2 * SETS


def test_handover_ends_only_when_both_slices_are_walked():
    cache = sliced_cache(Mode(8, 0x0F00, 0xF000))
    timeline = ModeTimeline(cache)
    run_slice_cycles(timeline, 90, 91, {90: [(0, 0x4, False), (1, 0x4, False)]})
    cache.lookup(0x4, WRITE, True, False, 0x0F00, slice=0)
    cache.lookup(0x4, WRITE, True, False, 0x0F00, slice=1)
    timeline.frame_start(100, FrameSettings(12, 0x1000, 0xE000))
    run_slice_cycles(timeline, 92, 105)
    assert timeline.begun == [104] and cache.walk.walked == 0x1F00
    # slice 0 walks its eight sets, slice 1 none, and the design ends the hand-over
    slice0 = [(index, way) for index, way in cache.walk.steps if index < SETS // 2]
    assert len(slice0) == 40 and cache.walk_step(1, 11) == [0x4]
    for index, way in slice0:
        if (index, way) != (1, 11):
            cache.walk_step(index, way)
    timeline.end_cycle(106, done=True)
    assert ("walk steps missing", 40) in cache.problems
    assert ("line left in a way that leaves the cache", 9, 11) in cache.problems


def test_walk_writes_back_each_slice_to_its_own_channel():
    model = GlgModel(REDUCED)
    model.frame_start(0, 8, 0x0F00, 0xF000)
    # chunks 0 and 1 fold to channels 0 and 1: sector 0 of each, one set apart in the partition
    assert (model.decode(0, 0x000).chan, model.decode(0, 0x800).chan) == (0, 1)
    assert model.write(0, 0x000, 0x11, 0xFF, alloc=True) == 0
    assert model.write(0, 0x800, 0x22, 0xFF, alloc=True) == 0
    assert (model.lookups[0].chan, model.lookups[1].chan) == (0, 1)
    assert model.caches[0].sets[0].valid[11] and model.caches[0].sets[8].valid[11]
    # chunk 2 is channel 2, slice 0 of partition 1, and a non-allocating write goes straight out
    model.write(0, 0x1000, 0x33, 0xFF)
    assert model.dram_writes == {(2, 0): 1}
    written = model.frame_start(0, 16, 0, 0)
    assert sorted(written) == [(0, 0), (1, 0)]
    assert (model.slice_writes(0, 0), model.slice_writes(0, 1), model.slice_writes(1, 0)) == (1, 1, 1)
    assert (model.dram_sector(0, 0).data[0], model.dram_sector(1, 0).data[0]) == (0x11, 0x22)
    # the allocating write fetched the sector once, and the read after the walk fetches it again
    assert model.read(0, 0x800).data & 0xFF == 0x22 and model.dram_fetches[(1, 0)] == 2


def test_frame_start_during_one_slices_walk_defers_the_split():
    cache = sliced_cache(Mode(8, 0x0F00, 0xF000))
    timeline = ModeTimeline(cache)
    timeline.frame_start(100, FrameSettings(12, 0x1000, 0xE000))
    run_slice_cycles(timeline, 100, 105)
    for index, way in list(cache.walk.steps):
        if index < SETS // 2:
            cache.walk_step(index, way)
    timeline.frame_start(110, FrameSettings(14, 0x4000, 0x8000))
    run_slice_cycles(timeline, 106, 115)
    assert cache.deferred == 1 and timeline.kept == 14
    steps = {116: [(index, way) for index, way in cache.walk.steps if index >= SETS // 2]}
    run_slice_cycles(timeline, 116, 118, steps=steps, done={117})
    # the masks of the second frame start take a walk of their own once the first has ended
    assert cache.problems == [] and cache.mode == Mode(12, 0x1000, 0xE000)
    assert timeline.begun == [104, 117] and cache.walk.new == Mode(12, 0x4000, 0x8000)


def test_ratio_decision_waits_for_both_walks():
    ratio = RatioController(thr_low=32, thr_high=96, interval=4)
    cache = sliced_cache(Mode(8, 0, 0), ratio)
    timeline = ModeTimeline(cache)
    timeline.frame_start(100, FrameSettings(10, 0, 0, KEEP))
    run_slice_cycles(timeline, 100, 105)
    # ways 8 and 9 leave, and way 12 joins the CPU class (1:1 of six ways is 10 to 12)
    assert timeline.begun == [104] and cache.walk.walked == 0x1300
    steps = {106: [(index, way) for index, way in cache.walk.steps if index < SETS // 2]}
    # slice 0 has walked, slice 1 not: four lookups with one miss, the last in cycle 113, decide 1:3
    lookups = {x: [(0, 0x40, True)] for x in range(110, 114)}
    run_slice_cycles(timeline, 106, 130, lookups, steps=steps)
    assert ratio.decisions == [RATIO_1_3] and timeline.begun == [104]
    assert cache.walk.new == Mode(10, *ratio_masks(10, RATIO_1_1))
    steps = {131: [(index, way) for index, way in cache.walk.steps if index >= SETS // 2]}
    run_slice_cycles(timeline, 131, 140, steps=steps, done={132})
    assert timeline.begun == [104, 132]
    assert cache.walk.new == Mode(10, *ratio_masks(10, RATIO_1_3))


def test_error_log_channel_sources():
    from glg_model.regs import CHAN_SOURCE, ErrorLog

    quiet = [event(), event()]
    log = ErrorLog(2)
    # channels 3 and 1 in one cycle: channel 1 is logged, and both are counted
    log.step(quiet, quiet, chan_events=[event(), event(0x100, dram_err=1), event(), event(0x300, dram_err=1)])
    assert (log.log_source, log.log_addr, log.status) == (CHAN_SOURCE + 1, 0x100, 0b10000)
    log.step(quiet, quiet, clear=0b10000, chan_events=[event(0x40, dram_err=1), event(), event(), event()])
    assert log.count[4] == 2 and (log.log_source, log.log_addr) == (24, 0x40)
    # a partition wins over a channel of a lower number, and a port over both
    log.step(quiet, [event(), event(0x200, ecc_double=1)], clear=0b10000,
             chan_events=[event(0x80, dram_err=1), event(), event(), event()])
    assert (log.log_source, log.log_addr) == (17, 0x200)
    log.step([event(), event(0x20, slverr=1)], quiet, clear=0b11000,
             chan_events=[event(0x80, dram_err=1), event(), event(), event()])
    assert (log.log_source, log.log_addr) == (1, 0x20)
    log.step(quiet, quiet)
    assert log.count[4] == 5


def test_channel_register_blocks():
    from glg_model import FULL
    from glg_model.regs import CHAN_RESET_WORDS, chan_reg, timing_fields
    # eight channels fill 0x0400 to 0x04FF, after the twelve port blocks and before partition 0
    assert [chan_reg(c) for c in (0, 3, 7)] == [0x400, 0x460, 0x4E0]
    assert chan_reg(FULL.parts * 2 - 1, 0x1C) < 0x2000 and chan_reg(0) >= 0x200 + 0x20 * FULL.ports
    timing = timing_fields(CHAN_RESET_WORDS[1:])
    assert (timing["t_rcd"], timing["t_rc"], timing["rl"], timing["wl"], timing["t_refipb"]) == (8, 25, 9, 5, 97)
