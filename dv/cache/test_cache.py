import os
import random
import sys
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from glg_model import REDUCED  # noqa: E402
from glg_model.cache import ATOMIC, READ, WAYS, WRITE, FrameSettings, ModeTimeline, RatioController  # noqa: E402
from glg_model.cache_data import FULL_STRB, CachedPartition, Request  # noqa: E402
from pkg_layout import TIMING_FIELDS, pack  # noqa: E402

# a partition's sets, and the sets of one slice, whose index is the partition's set less
# its top bit (the slice)
SLICES = 2
ROW_SETS = REDUCED.sets
SETS = ROW_SETS // SLICES

PORTS = 4

TAGS = 64
QUADS = 4
DSEC_W = 21
GRANULES = 8
HALVES = 2
HALF_BITS = 128
# rrsp_t: data, poison per half, err, tag and port
RRSP_W = 256 + HALVES + 1 + 6 + 4
# sreq_t bit of accel, above data, strb, dsec, row, quad, slice and part
ACCEL_BIT = 256 + 32 + DSEC_W + 8 + 2 + 1 + 2
KIND_BIT = ACCEL_BIT + 8
TAG_BIT = KIND_BIT + 2
PORT_BIT = TAG_BIT + 6
INTERNAL_BIT = PORT_BIT + 4
SREQ_W = INTERNAL_BIT + 1 + GRANULES
# dreq_t bit of dsec, above data, poison per half, mask and tag
DREQ_DSEC_BIT = 256 + HALVES + 32 + 8
WRSP_W = 75
# way_tag_t in the tag memory: valid, tag, sector valid and dirty bits
TAG_BITS = DSEC_W - 2 - (SETS - 1).bit_length()
WAY_BITS = 1 + TAG_BITS + 8
RSP_SRCS = SLICES + QUADS

SET_A = dict(
    t_rcd=8, t_rp=8, t_ras=17, t_rc=25, t_rrd_s=2, t_rrd_l=2, t_faw=8, t_ccd_s=1, t_ccd_l=2,
    t_wtr_s=2, t_wtr_l=6, t_rtw=7, t_wr=14, t_rtp=3, rl=9, wl=5, t_rfcpb=56, t_refipb=97,
    ref_postpone=8, age_cap=160, wr_high=24, wr_low=8,
)


def field(word, lsb, width):
    return word >> lsb & ((1 << width) - 1)


class LaneQueues:
    """Requests waiting for the lane of their slice, in the order the test pushed them."""

    def __init__(self):
        self.lanes = [deque() for _ in range(SLICES)]
        self.last = None

    def append(self, req):
        self.lanes[req.slice].append(req)
        self.last = req

    def clear(self):
        for lane in self.lanes:
            lane.clear()

    def __len__(self):
        return sum(len(lane) for lane in self.lanes)

    def __getitem__(self, index):
        assert index == -1
        return self.last


def slice_entry(name):
    """The entry of the slice under test in the per-slice list of the given name."""

    def get(self):
        return getattr(self, name)[self.slice]

    def put(self, value):
        getattr(self, name)[self.slice] = value

    return property(get, put)


class Env:
    """Drives the lanes of a partition's two cache slices. Tests of one slice use slice
    `slice` and its reference `model`; tests of both keep one reference per slice."""

    def __init__(self, dut, seed, split=16, cpu_mask=0, acc_mask=0, ready_rate=0.7, ratio=None,
                 slice=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.split = split
        self.cpu_mask = cpu_mask
        self.acc_mask = acc_mask
        self.ready_rate = ready_rate
        self.ratio = ratio
        self.ratio_seen = []
        self.slice = slice
        self.models = [None] * SLICES
        self.timelines = [None] * SLICES
        self.writebacks_of = [[] for _ in range(SLICES)]
        self.events_of = [[] for _ in range(SLICES)]
        self.walk_steps_of = [[] for _ in range(SLICES)]
        self.dram_errors_of = [0] * SLICES
        for other in range(SLICES):
            self.set_model(other, CachedPartition(SETS, split, cpu_mask, acc_mask,
                                                  ratio if other == slice else None))
        self.frame_settings = None
        self.bank_hits = 0
        self.pending = LaneQueues()
        self.free = {(d, p): deque(range(TAGS)) for d in "rw" for p in range(PORTS)}
        self.outstanding = {}
        self.errors = []
        self.accepted = []
        self.completed = 0
        self.dram_writes = [defaultdict(int) for _ in range(SLICES)]
        self.cycle = 0
        self.in_reset = True
        self.issue_rate = 1.0
        self.mshr_full_seen = False
        self.targets_full_seen = False
        self.sp_pending = deque()
        self.sp_mem = {}
        self.done_cycles = []
        self.deferred_seen = 0
        self.kept_split = None
        self.sp_refused = 0
        self.sp_refusals = 0
        self.owned_waits = 0
        self.epoch = 0
        self.open = defaultdict(int)
        self.frame_hold = 0
        self.drain_level = 0
        self.drain_cycles = 0
        self.sp_hold = False
        self.model_checks = True
        # response sources whose ready is held low, cycles in which each slice's walk last
        # had work left, lookups of both slices in one cycle
        self.hold_rsp = 0
        # slices whose reference follows the lookups, walk steps and mode changes
        self.checked = [True] * SLICES
        self.walk_active = [None] * SLICES
        self.walk_ends = []
        self.paired_lookups = 0
        # the partition's ratio controller against the reference counted per cycle: each
        # closed interval as (cycle, lookups, misses, lookups in the closing cycle), and the
        # controller's own snapshot of each as (cycle, lookups, misses)
        self.shared_ratio = None
        self.cycle_lookups = 0
        self.ratio_closes = []
        self.ratio_snaps = []
        self.ratio_cycles = []

    def reset_models(self):
        """Fresh references of every slice in the current modes, as a reset leaves the cache."""
        for other in range(SLICES):
            self.set_model(other, CachedPartition(SETS, self.split, self.cpu_mask, self.acc_mask))
            self.events_of[other] = []
            self.writebacks_of[other] = []

    def set_model(self, slice, model):
        """A new reference starts with a new mode timeline, as after a reset."""
        self.models[slice] = model
        self.timelines[slice] = ModeTimeline(model.cache)

    @property
    def model(self):
        return self.models[self.slice]

    @model.setter
    def model(self, model):
        self.set_model(self.slice, model)

    # records of the slice under test
    timeline = slice_entry("timelines")
    writebacks = slice_entry("writebacks_of")
    events = slice_entry("events_of")
    walk_steps = slice_entry("walk_steps_of")
    dram_errors = slice_entry("dram_errors_of")

    def cache(self, slice=None):
        return self.dut.u_partition.g_slice[self.slice if slice is None else slice].u_cache

    # setup
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        dut.rst_n.value = 0
        dut.dram_enable.value = 0
        dut.timing.value = pack(TIMING_FIELDS, SET_A)
        dut.split.value = self.split
        dut.cpu_mask.value = self.cpu_mask
        dut.acc_mask.value = self.acc_mask
        dut.frame_start.value = 0
        dut.drain_busy.value = 0
        dut.ratio_en.value = int(self.ratio is not None)
        dut.thr_low.value = self.ratio.thr_low if self.ratio else 32
        dut.thr_high.value = self.ratio.thr_high if self.ratio else 96
        dut.interval.value = self.ratio.interval if self.ratio else 1024
        dut.in_valid.value = 0
        for name in ("in_port", "in_tag", "in_kind", "in_amo", "in_dword", "in_alloc",
                     "in_accel", "in_dsec", "in_strb", "in_data"):
            getattr(dut, name).value = 0
        dut.rrsp_ready.value = 0
        dut.wrsp_ready.value = 0
        dut.bd_slice.value = self.slice
        dut.bd_op.value = 0
        dut.bd_dsec.value = 0
        dut.bd_data.value = 0
        dut.bd_poison.value = 0
        dut.bd_halves.value = 0
        dut.bd_clear.value = 1
        await ClockCycles(dut.clk, 8)
        dut.bd_clear.value = 0
        dut.rst_n.value = 1
        dut.dram_enable.value = 1
        for name in ("sp_valid", "sp_quad", "sp_port", "sp_tag", "sp_kind", "sp_row", "sp_strb",
                     "sp_data"):
            getattr(dut, name).value = 0
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._drive_sp())
        cocotb.start_soon(self._monitor())
        await self.wait_init()

    async def wait_init(self):
        dut = self.dut
        for _ in range(2000):
            await RisingEdge(dut.clk)
            if int(dut.cache_init_done.value) and int(dut.bank_init_done.value):
                break
        else:
            raise AssertionError("init_done never rose")
        self.in_reset = False

    def queue_last_alloc(self):
        self.pending[-1].alloc = True

    async def restart(self, seed):
        """Reset with cleared dram contents and a fresh reference."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        self.in_reset = True
        dut.bd_clear.value = 1
        await ClockCycles(dut.clk, 8)
        dut.bd_clear.value = 0
        self.rng = random.Random(seed)
        self.reset_models()
        self.completed = 0
        self.open.clear()
        dut.rst_n.value = 1
        await self.wait_init()

    async def reset(self, cycles=6):
        """Reset in mid-traffic: in-flight requests are lost, dram contents kept."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        self.in_reset = True
        await ClockCycles(dut.clk, cycles)
        self.pending.clear()
        for key in list(self.outstanding):
            self.free[key[:2]].append(key[2])
        self.outstanding.clear()
        self.open.clear()
        dut.rst_n.value = 1
        await self.wait_init()

    # requests
    def tag_for(self, kind, port):
        tags = self.free[("r" if kind == READ else "w", port)]
        return tags.popleft() if tags else None

    def push(self, req, slice=None):
        req.slice = self.slice if slice is None else slice
        self.bind(req)
        self.pending.append(req)

    def bind(self, req):
        """Queuing a request stands for its burst's address handshake, which binds it to the
        frame of that cycle until it is done."""
        req.epoch = self.epoch
        self.open[self.epoch] += 1

    def bound(self):
        """Sectors bound before the latest frame start and not yet done."""
        return sum(count for epoch, count in self.open.items() if epoch < self.epoch)

    async def _drive(self):
        """One request at a time on each slice's lane, both lanes in the same cycles."""
        dut = self.dut
        current = [None] * SLICES
        fields = ("port", "tag", "kind", "amo", "dword", "alloc", "accel", "dsec", "strb", "data")
        widths = (4, 6, 2, 4, 1, 1, 1, DSEC_W, 32, 256)
        while True:
            await RisingEdge(dut.clk)
            if self.in_reset:
                current = [None] * SLICES
                dut.in_valid.value = 0
                continue
            for lane, queue in enumerate(self.pending.lanes):
                if current[lane] is None and queue and self.rng.random() < self.issue_rate:
                    req = queue[0]
                    tag = self.tag_for(req.kind, req.port)
                    if tag is not None:
                        req.tag = tag
                        current[lane] = queue.popleft()
            valid = 0
            packed = dict.fromkeys(fields, 0)
            for lane, req in enumerate(current):
                if req is None:
                    continue
                valid |= 1 << lane
                values = (req.port, req.tag, req.kind, req.amo, int(req.dword), int(req.alloc),
                          int(req.accel), req.dsec, req.strb, req.data)
                for name, width, value in zip(fields, widths, values):
                    packed[name] |= value << (lane * width)
            dut.in_valid.value = valid
            for name in fields:
                getattr(dut, "in_" + name).value = packed[name]
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            ready = int(dut.in_ready.value)
            for lane, req in enumerate(current):
                if req is not None and ready >> lane & 1:
                    self.accept(req)
                    current[lane] = None

    async def _drive_sp(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk)
            if self.in_reset:
                current = None
                dut.sp_valid.value = 0
                continue
            if current is None and self.sp_pending and not self.sp_hold:
                req = self.sp_pending[0]
                tag = self.tag_for(req.kind, req.port)
                if tag is not None:
                    req.tag = tag
                    current = self.sp_pending.popleft()
            if current is not None:
                dut.sp_valid.value = 1
                dut.sp_quad.value = current.quad
                dut.sp_port.value = current.port
                dut.sp_tag.value = current.tag
                dut.sp_kind.value = current.kind
                dut.sp_row.value = current.row
                dut.sp_strb.value = current.strb
                dut.sp_data.value = current.data
            else:
                dut.sp_valid.value = 0
            await ReadOnly()
            if current is not None and int(dut.rst_n.value) and int(dut.sp_ready.value):
                self.accept_sp(current)
                current = None

    def accept_sp(self, req):
        """Scratchpad rows of ways in hand-over are refused, the others hold what was written."""
        req.accepted_at = self.cycle
        if self.sp_refused >> (req.row // ROW_SETS) & 1:
            req.expected = ("r", 0, False, True) if req.kind == READ else ("w", True, 0)
            self.sp_refusals += 1
        elif req.kind == READ:
            req.expected = ("r", self.sp_mem[(req.row, req.quad)], False, False)
        else:
            self.sp_mem[(req.row, req.quad)] = req.data
            req.expected = ("w", False, 0)
        self.outstanding[req.key()] = req

    def push_sp(self, kind, port, way, index, quad, data=0):
        req = Request(kind, port, 0, 0, FULL_STRB, data)
        req.row = way * ROW_SETS + index
        req.quad = quad
        self.bind(req)
        self.sp_pending.append(req)

    async def frame_start(self, split=None, cpu_mask=None, acc_mask=None):
        """Pulse frame start and change the active mode in the next cycle, as the registers do:
        a split that differs from the active one is kept back while the hand-over runs in the
        pulse cycle and goes in at the next frame start. The cache samples two cycles later.
        Returns whether the pulse met a hand-over."""
        dut = self.dut
        wanted = split if split is not None else self.split if self.kept_split is None else self.kept_split
        self.cpu_mask = self.cpu_mask if cpu_mask is None else cpu_mask
        self.acc_mask = self.acc_mask if acc_mask is None else acc_mask
        await RisingEdge(dut.clk)
        self.frame_settings = FrameSettings(wanted, self.cpu_mask, self.acc_mask)
        dut.frame_start.value = 1
        self.epoch += 1
        self.frame_hold = 2
        await ReadOnly()
        busy = bool(int(dut.handover_busy.value))
        await RisingEdge(dut.clk)
        dut.frame_start.value = 0
        self.kept_split = None
        if busy and wanted != self.split:
            self.kept_split = wanted
            self.deferred_seen += 1
        else:
            self.split = wanted
        dut.split.value = self.split
        dut.cpu_mask.value = self.cpu_mask
        dut.acc_mask.value = self.acc_mask
        await RisingEdge(dut.clk)
        await ReadOnly()
        return busy

    async def wait_handover(self, limit=20000):
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.handover_busy.value) and self.timeline.quiet:
                return
        raise AssertionError("hand-over never ended")

    def accept(self, req):
        """The reference takes the request at its lookup, in the monitor."""
        req.accepted_at = self.cycle
        self.outstanding[req.key()] = req
        self.accepted.append(req)

    def lookup(self, slice):
        """Feed the slice's reference with the lookup or walk step leaving its compare stage."""
        cache = self.cache(slice)
        if not int(cache.advance.value):
            return
        model = self.models[slice]
        if int(cache.c_walk.value):
            steps = self.walk_steps_of[slice]
            steps.append((int(cache.c_line.value) % SETS, int(cache.c_walk_way.value)))
            model.walk_step(*steps[-1])
            return
        word = int(cache.c_req.value)
        kind = field(word, KIND_BIT, 2)
        key = ("r" if kind == READ else "w", field(word, PORT_BIT, 4), field(word, TAG_BIT, 6))
        req = self.outstanding.get(key)
        if req is None or req.expected is not None or req.slice != slice:
            self.errors.append(f"cycle {self.cycle}: lookup of {key} in slice {slice} "
                               f"not outstanding")
            return
        ways = self.timelines[slice].class_ways(req.accel, int(cache.class_ways.value), self.cycle)
        if self.shared_ratio is not None and req.accel:
            self.shared_ratio.add(not model.cache.resident(req.dsec))
            self.cycle_lookups += 1
        req.expected = model.arrive(req, ways)

    def check_response(self, key, got, halves=0):
        """Compare a response with the reference. The poison flags per half are kept on the
        request (got_halves) for the tests that check them against their own expectations."""
        req = self.outstanding.pop(key, None)
        if req is None:
            self.errors.append(f"cycle {self.cycle}: response with no request {key}")
            return
        req.got = got
        req.got_halves = halves
        expected = req.expected
        if expected is not None and expected[0] == "r" and len(expected) == 3:
            expected = expected + (expected[2],)
        if self.model_checks and expected is not None and got != expected:
            self.errors.append(f"cycle {self.cycle}: {req} returned {got}, "
                               f"expected {expected}")
        if req.expected is None:
            self.errors.append(f"cycle {self.cycle}: {req} answered before its lookup")
        self.free[key[:2]].append(key[2])
        self.completed += 1
        self.open[req.epoch] -= 1

    async def _monitor(self):
        dut = self.dut
        rr = ww = 0
        while True:
            await RisingEdge(dut.clk)
            dut.rrsp_ready.value = rr
            dut.wrsp_ready.value = ww
            dut.drain_busy.value = self.drain_level
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_n.value):
                rr = ww = 0
                continue
            rvalid = int(dut.rrsp_valid.value)
            wvalid = int(dut.wrsp_valid.value)
            rword = int(dut.rrsp.value)
            wword = int(dut.wrsp.value)
            for s in range(RSP_SRCS):
                if rvalid >> s & 1 and rr >> s & 1:
                    rsp = field(rword, s * RRSP_W, RRSP_W)
                    port, tag = field(rsp, 265, 4), field(rsp, 259, 6)
                    err, poison, data = field(rsp, 258, 1), field(rsp, 256, 2), field(rsp, 0, 256)
                    # the port answers SLVERR for an error or for poison in either half
                    self.check_response(("r", port, tag),
                                        ("r", data, bool(poison), bool(err or poison)), poison)
                if wvalid >> s & 1 and ww >> s & 1:
                    rsp = field(wword, s * WRSP_W, WRSP_W)
                    port, tag = field(rsp, 71, 4), field(rsp, 65, 6)
                    self.check_response(("w", port, tag),
                                        ("w", bool(field(rsp, 64, 1)), field(rsp, 0, 64)))
            fired = int(dut.mon_dreq_fire.value)
            writing = int(dut.mon_dreq_write.value)
            dsecs = int(dut.mon_dreq_dsec.value)
            for slice in range(SLICES):
                if fired >> slice & writing >> slice & 1:
                    self.dram_writes[slice][field(dsecs, slice * DSEC_W, DSEC_W)] += 1
            fires = int(dut.mon_bank_fire.value)
            if fires:
                words = int(dut.mon_bank_req.value)
                for q in range(QUADS):
                    if fires >> q & 1 and not words >> (q * SREQ_W + INTERNAL_BIT) & 1:
                        self.bank_hits += 1
            for slice in range(SLICES):
                self.watch_slice(slice)
            timelines = [t for t, checked in zip(self.timelines, self.checked) if checked]
            if int(dut.frame_start.value):
                for timeline in timelines:
                    timeline.frame_start(self.cycle - 1, self.frame_settings)
            cache = self.cache()
            if int(cache.c_valid.value) and int(cache.c_walk.value) and \
                    int(cache.evict_owned.value) and not int(cache.advance.value):
                self.owned_waits += 1
            done = bool(int(dut.handover_done.value))
            if done:
                self.done_cycles.append(self.cycle)
                self.walk_ends.append(list(self.walk_active))
                if self.bound():
                    self.errors.append(f"cycle {self.cycle}: hand-over ended with {self.bound()} "
                                       f"sectors bound before the frame start not done")
            ratio = dut.u_partition.u_ratio
            if int(ratio.decided.value):
                self.ratio_seen.append(int(ratio.ratio.value))
                self.ratio_cycles.append(self.cycle)
            if int(ratio.snap_valid.value):
                self.ratio_snaps.append((self.cycle, int(ratio.snap_lookups.value),
                                         int(ratio.snap_misses.value)))
            for slice in range(SLICES):
                if self.checked[slice]:
                    self.lookup(slice)
            self.close_ratio_cycle()
            caches = [self.cache(slice) for slice in range(SLICES)]
            advancing = [int(c.advance.value) and not int(c.c_walk.value) for c in caches]
            self.paired_lookups += all(advancing)
            for slice in range(SLICES):
                if not int(self.cache(slice).walk_idle.value):
                    self.walk_active[slice] = self.cycle
            for timeline in timelines:
                timeline.end_cycle(self.cycle, done=done, busy=int(dut.handover_busy.value))
            if int(dut.violations.value):
                self.errors.append(f"dram model violation {int(dut.first_violation.value)}")
            self.observe()
            self.track_drain()
            rr = sum(1 << s for s in range(RSP_SRCS) if self.rng.random() < self.ready_rate)
            ww = sum(1 << s for s in range(RSP_SRCS) if self.rng.random() < self.ready_rate)
            rr &= ~self.hold_rsp
            ww &= ~self.hold_rsp

    def close_ratio_cycle(self):
        """End of a cycle for the reference ratio controller, which both slices count into."""
        if self.shared_ratio is None:
            return
        ratio = self.shared_ratio
        lookups, misses = ratio.lookups, ratio.misses
        if ratio.close() is not None:
            self.ratio_closes.append((self.cycle, lookups, misses, self.cycle_lookups))
        self.cycle_lookups = 0

    def watch_slice(self, slice):
        """Write-backs, read errors and allocations of one slice."""
        cache = self.cache(slice)
        if int(cache.u_wb.out_valid.value) and int(cache.u_wb.out_ready.value):
            self.writebacks_of[slice].append(int(cache.u_wb.out_req.value) >> DREQ_DSEC_BIT
                                             & ((1 << DSEC_W) - 1))
        if int(cache.u_dram.err_valid.value):
            self.dram_errors_of[slice] += 1
        if int(cache.do_line_miss.value):
            line = int(cache.c_line.value)
            victim = int(cache.evict_idx.value)
            evicted = None
            if int(cache.evict_valid.value):
                evicted = int(cache.evict_tag.value) * SETS + line % SETS
            accel = bool(int(cache.c_req.value) >> ACCEL_BIT & 1)
            self.events_of[slice].append((accel, line, victim, evicted))

    def track_drain(self):
        """Drive the drain input as the partition computes it from the ports' counts: high
        while a sector bound before the latest frame start is not done, and in the two
        cycles after the pulse."""
        self.drain_level = int(self.bound() > 0 or self.frame_hold > 0)
        self.drain_cycles += self.drain_level
        if self.frame_hold:
            self.frame_hold -= 1

    def observe(self):
        mshr = self.cache().u_mshr
        rrsp = self.cache().u_rrsp
        self.rsp_peak = max(getattr(self, "rsp_peak", 0), int(rrsp.count.value))
        self.rsp_ram_reads = getattr(self, "rsp_ram_reads", 0) + \
            int(rrsp.g_ram.u_fifo.read_pending.value)
        try:
            used = bin(int(mshr.valid.value)).count("1")
            self.mshr_peak = max(getattr(self, "mshr_peak", 0), used)
            if used == 32:
                self.mshr_full_seen = True
            if int(mshr.match.value) and int(mshr.match_full.value) and \
                    int(self.cache().c_valid.value):
                self.targets_full_seen = True
        except ValueError:
            pass

    async def drain(self, limit=40000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not len(self.pending) and not self.sp_pending and not self.outstanding:
                await ClockCycles(self.dut.clk, 200)
                return
        raise AssertionError(f"{len(self.outstanding)} requests never completed, e.g. "
                             f"{list(self.outstanding.values())[:4]}")

    # dram backdoor
    async def backdoor_read(self, dsec, slice=None):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.bd_slice.value = self.slice if slice is None else slice
        dut.bd_dsec.value = dsec
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await ReadOnly()
        return int(dut.bd_rdata.value), int(dut.bd_rpoison.value), int(dut.bd_rerr.value)

    async def preload(self, dsec, data, poison=0, slice=None):
        """Backdoor write of a dram sector, poison with bit h for half h."""
        dut = self.dut
        slice = self.slice if slice is None else slice
        await RisingEdge(dut.clk)
        dut.bd_slice.value = slice
        dut.bd_op.value = 1
        dut.bd_dsec.value = dsec
        dut.bd_data.value = data
        dut.bd_poison.value = poison
        await RisingEdge(dut.clk)
        dut.bd_op.value = 0
        dut.bd_slice.value = self.slice
        dram = self.models[slice].dram
        dram.data[dsec] = data
        dram.poison[dsec] = bool(poison)
        dram.error[dsec] = False

    async def set_read_error(self, dsec, halves=(1 << HALVES) - 1):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.bd_op.value = 2
        dut.bd_dsec.value = dsec
        dut.bd_halves.value = halves
        await RisingEdge(dut.clk)
        dut.bd_op.value = 0
        self.model.dram.error[dsec] = True

    async def check_dram(self, dsecs, slice=None):
        slice = self.slice if slice is None else slice
        dram = self.models[slice].dram
        for dsec in sorted(set(dsecs)):
            data, poison, err = await self.backdoor_read(dsec, slice)
            want_bad = dram.bad(dsec)
            if poison or err:
                if not want_bad:
                    self.errors.append(f"dram sector {dsec:#x} poisoned, expected clean")
            elif want_bad:
                self.errors.append(f"dram sector {dsec:#x} clean, expected poisoned")
            elif data != dram.data.get(dsec, 0):
                self.errors.append(f"dram sector {dsec:#x} holds {data:#x}, "
                                   f"expected {dram.data.get(dsec, 0):#x}")

    async def resync(self, dsecs):
        """After a reset, take the contents of the touched sectors from the device."""
        dram = self.model.dram
        for dsec in sorted(set(dsecs)):
            data, poison, err = await self.backdoor_read(dsec)
            dram.data[dsec] = data
            dram.poison[dsec] = bool(poison)
            dram.error[dsec] = bool(err)

    async def check_tags(self):
        await ReadOnly()
        mem = self.cache().u_tag.u_tags.mem
        for index in range(SETS):
            word = int(mem[index].value)
            want = self.model.sets[index]
            for w in range(WAYS):
                way = field(word, WAY_BITS * w, WAY_BITS)
                got = (bool(way >> (WAY_BITS - 1)), field(way, 8, TAG_BITS) * SETS + index,
                       field(way, 4, 4), field(way, 0, 4))
                exp = (want.valid[w], want.line[w], want.sector_valid[w], want.sector_dirty[w])
                if got[0] != exp[0] or (exp[0] and got != exp):
                    self.errors.append(f"set {index} way {w}: tag {got}, expected {exp}")
            repl = WAYS * WAY_BITS
            ranks = [field(word, repl + 15 + 4 * w, 4) for w in range(WAYS)]
            if ranks != want.rank or field(word, repl, 15) != want.tree:
                self.errors.append(f"set {index}: replacement {ranks} {field(word, repl, 15):#x}, "
                                   f"expected {want.rank} {want.tree:#x}")

    def check_writebacks(self):
        if sorted(self.writebacks) != sorted(self.model.writebacks):
            self.errors.append(f"write-backs {len(self.writebacks)} differ from the "
                               f"{len(self.model.writebacks)} expected")
        if len(set(self.writebacks)) != len(self.writebacks) and \
                sorted(self.writebacks) != sorted(self.model.writebacks):
            self.errors.append("a dirty sector was written back twice")
        if self.events != self.model.events:
            first = next(i for i, (a, b) in enumerate(zip(self.events + [None] * 9999,
                                                         self.model.events + [None] * 9999))
                         if a != b)
            self.errors.append(f"allocation {first}: {self.events[first:first + 1]}, expected "
                               f"{self.model.events[first:first + 1]}")

    async def check_cached_dram(self, dsecs):
        dram = self.model.dram
        for dsec in sorted(set(dsecs)):
            line = dsec >> 2
            tags = self.model.sets[line % SETS]
            way = tags.find(line)
            if way is not None and tags.sector_dirty[way] >> (dsec & 3) & 1:
                continue
            data, poison, err = await self.backdoor_read(dsec)
            if bool(poison or err) != dram.bad(dsec) or \
                    (not dram.bad(dsec) and data != dram.data.get(dsec, 0)):
                self.errors.append(f"dram sector {dsec:#x} holds {data:#x} {poison} {err}")

    def finish(self):
        for slice, model in enumerate(self.models):
            if self.checked[slice]:
                self.errors += [f"model of slice {slice}: {p}" for p in model.problems]
        assert not self.errors, "\n".join(self.errors[:20])


# request generators

def rand_data(rng):
    return rng.getrandbits(256)


def rand_write(rng, port, dsec, partial_share=0.4):
    if rng.random() < partial_share:
        strb = rng.getrandbits(32) or 1
    else:
        strb = FULL_STRB
    return Request(WRITE, port, 0, dsec, strb, rand_data(rng))


def rand_atomic(rng, port, dsec, op=None, dword=None):
    dword = rng.random() < 0.5 if dword is None else dword
    size = 8 if dword else 4
    offset = rng.randrange(0, 32, size)
    strb = ((1 << size) - 1) << offset
    op = rng.randint(1, 7) if op is None else op
    data = rand_data(rng)
    if op == 7 and rng.random() < 0.5:
        data = 0
    return Request(ATOMIC, port, 0, dsec, strb, data, amo=op, dword=dword)


def kind_request(rng, kind, port, dsec):
    """A read, or a random write or atomic, of one sector."""
    if kind == READ:
        return Request(READ, port, 0, dsec)
    if kind == WRITE:
        return rand_write(rng, port, dsec)
    return rand_atomic(rng, port, dsec)


def rand_request(rng, dsecs, alloc_share=0.5, accel=None, mix=(0.45, 0.35, 0.2)):
    dsec = rng.choice(dsecs)
    port = rng.randrange(PORTS)
    pick = rng.random()
    kind = READ if pick < mix[0] else WRITE if pick < mix[0] + mix[1] else ATOMIC
    req = kind_request(rng, kind, port, dsec)
    req.alloc = rng.random() < alloc_share
    req.accel = (port < 2) if accel is None else accel
    return req


def hot_sectors(rng, lines, spread=1 << 14):
    bases = rng.sample(range(spread), lines)
    return [base * 4 + s for base in bases for s in range(4)]


def push_random(env, rng, dsecs, count, **kwargs):
    for _ in range(count):
        env.push(rand_request(rng, dsecs, **kwargs))


async def started(dut, seed, model_checks=True, **settings):
    env = Env(dut, seed, **settings)
    env.model_checks = model_checks
    await env.start()
    return env


async def preload_some(env, dsecs, share=None):
    """Random data in the dram sectors given, or in each with probability share."""
    rng = env.rng
    for dsec in dsecs:
        if share is None or rng.random() < share:
            await env.preload(dsec, rand_data(rng))


async def uncached_finish(env, dsecs):
    await env.drain()
    await env.check_dram(dsecs)
    env.finish()


async def traffic_after_reset(env, dsecs, count, models=True, **kwargs):
    """Fresh references unless models is false, the touched sectors taken from the device, then
    random requests."""
    if models:
        env.reset_models()
    await env.resync(dsecs)
    env.errors.clear()
    push_random(env, env.rng, dsecs, count, **kwargs)


# tests: no cache ways (split 16)

@cocotb.test()
async def test_uncached_directed(dut):
    """Reads, full and partial writes and every atomic opcode, one at a time."""
    env = await started(dut, 101)
    rng = env.rng
    dsecs = hot_sectors(rng, 3)
    await preload_some(env, dsecs)
    for dsec in dsecs:
        for op in range(1, 8):
            for dword in (False, True):
                env.push(Request(READ, 0, 0, dsec))
                env.push(rand_write(rng, 1, dsec))
                env.push(rand_atomic(rng, 2, dsec, op=op, dword=dword))
                env.push(Request(READ, 3, 0, dsec))
                await env.drain()
    await env.check_dram(dsecs)
    env.finish()


@cocotb.test()
async def test_uncached_random(dut):
    """Random reads, writes and atomics from four ports on a few hot lines."""
    env = await started(dut, 202)
    rng = env.rng
    dsecs = hot_sectors(rng, 6) + hot_sectors(rng, 40)
    for _ in range(3000):
        hot = dsecs[:24] if rng.random() < 0.7 else dsecs
        env.push(rand_request(rng, hot))
    await env.drain()
    await env.check_dram(dsecs)
    assert env.completed == 3000
    env.finish()


@cocotb.test()
async def test_atomic_pairs(dut):
    """Two atomic adds to one dram word from two ports both take effect."""
    env = await started(dut, 303)
    rng = env.rng
    dsecs = hot_sectors(rng, 4)
    for round_ in range(60):
        dsec = rng.choice(dsecs)
        offset = 8 * rng.randrange(4)
        for port in (0, 1):
            req = Request(ATOMIC, port, 0, dsec, 0xFF << offset,
                          (rng.getrandbits(16) + 1) << (8 * offset), amo=1, dword=True)
            env.push(req)
        if round_ % 10 == 9:
            await env.drain()
    await uncached_finish(env, dsecs)


@cocotb.test()
async def test_mshr_limits(dut):
    """Atomic misses to many lines fill the entry file, merged targets fill a list."""
    env = await started(dut, 404)
    rng = env.rng
    lines = hot_sectors(rng, 160)
    for i in range(0, len(lines), 4):
        env.push(rand_atomic(rng, i // 4 % PORTS, lines[i]))
    await env.drain()
    line = hot_sectors(rng, 1)
    env.push(rand_atomic(rng, 0, line[0]))
    for k in range(12):
        kind = rng.choice((READ, WRITE, ATOMIC))
        dsec = rng.choice(line)
        env.push(kind_request(rng, kind, k % PORTS, dsec))
    await env.drain()
    await env.check_dram(lines + line)
    assert env.mshr_full_seen, f"the entry file never filled (peak {env.mshr_peak})"
    assert env.targets_full_seen, "no target list filled"
    env.finish()


@cocotb.test()
async def test_uncached_dram_error(dut):
    """A dram read error returns poisoned, and an atomic keeps the sector poisoned."""
    env = await started(dut, 505)
    rng = env.rng
    dsecs = hot_sectors(rng, 2)
    await preload_some(env, dsecs)
    bad = dsecs[1]
    await env.set_read_error(bad)
    env.push(Request(READ, 0, 0, bad))
    await env.drain()
    env.push(rand_atomic(rng, 1, bad, op=1))
    env.push(Request(READ, 2, 0, bad))
    await env.drain()
    env.push(Request(READ, 3, 0, bad))
    env.push(rand_atomic(rng, 0, dsecs[0], op=1))
    env.push(Request(READ, 0, 0, dsecs[0]))
    await env.drain()
    env.push(Request(WRITE, 1, 0, bad, FULL_STRB, rand_data(rng)))
    env.push(Request(READ, 2, 0, bad))
    await uncached_finish(env, dsecs)


@cocotb.test()
async def test_uncached_reset(dut):
    """Reset in mid-traffic, then traffic from the first cycle after init."""
    env = await started(dut, 606)
    rng = env.rng
    dsecs = hot_sectors(rng, 8)
    push_random(env, rng, dsecs, 400)
    await ClockCycles(dut.clk, 150)
    await env.reset()
    await traffic_after_reset(env, dsecs, 600, models=False)
    await uncached_finish(env, dsecs)


# tests: cache ways

CPU_MASK = 0x03F0
ACC_MASK = 0xFC00


async def cache_started(dut, seed, **settings):
    """started with split 4 and the masks above, unless settings give others."""
    return await started(dut, seed, **{"split": 4, "cpu_mask": CPU_MASK, "acc_mask": ACC_MASK, **settings})


def set_lines(rng, sets, per_set):
    lines = []
    for index in sets:
        for k in rng.sample(range(1, 4000), per_set):
            lines.append(k * SETS + index)
    return lines


def sectors_of(lines):
    return [line * 4 + s for line in lines for s in range(4)]


async def sweep_reads(env, dsecs):
    for dsec in sorted(set(dsecs)):
        env.push(Request(READ, 2, 0, dsec, alloc=False, accel=False))
    await env.drain()


async def cached_finish(env, dsecs):
    await env.drain()
    env.dut._log.info(f"{env.completed} requests, {len(env.events)} allocations, "
                      f"{len(env.writebacks)} write-backs, {env.bank_hits} hits")
    await env.check_tags()
    env.check_writebacks()
    await env.check_cached_dram(dsecs)
    await sweep_reads(env, dsecs)
    env.finish()


@cocotb.test()
async def test_cached_random(dut):
    """Random traffic with evictions, merged misses, hits under misses and atomics."""
    env = await cache_started(dut, 707)
    rng = env.rng
    lines = set_lines(rng, (0, 1, 5), 14)
    dsecs = sectors_of(lines)
    await preload_some(env, dsecs, 0.3)
    push_random(env, rng, dsecs, 4000, alloc_share=0.7, mix=(0.45, 0.4, 0.15))
    await cached_finish(env, dsecs)


@cocotb.test()
async def test_cached_merge_limits(dut):
    """Eight targets on one miss, a ninth waiting, hits to valid sectors meanwhile."""
    env = await cache_started(dut, 808)
    rng = env.rng
    lines = set_lines(rng, (3,), 4)
    line = lines[0]
    env.push(Request(READ, 2, 0, line * 4, alloc=True))
    await env.drain()
    # sector 0 valid; sector 1 misses and gathers targets, sector 0 hits meanwhile
    env.push(rand_atomic(rng, 2, line * 4 + 1))
    env.queue_last_alloc()
    for k in range(10):
        env.push(Request(READ, k % 4, 0, line * 4, alloc=True, accel=k % 4 < 2))
        req = kind_request(rng, rng.choice((READ, WRITE, ATOMIC)), k % 4, line * 4 + 1)
        req.alloc = True
        req.accel = k % 4 < 2
        env.push(req)
    await cached_finish(env, sectors_of(lines))
    assert env.targets_full_seen, "no target list filled"


@cocotb.test()
async def test_cached_writeback_reuse(dut):
    """Dirty evictions, then the evicted line again at once (write-back buffer)."""
    env = await cache_started(dut, 909)
    rng = env.rng
    lines = set_lines(rng, (7,), 9)
    for rounds in range(6):
        for line in lines:
            for s in range(4):
                req = rand_write(rng, 2 + s % 2, line * 4 + s)
                req.alloc = True
                env.push(req)
            env.push(Request(READ, 3, 0, lines[0] * 4 + rounds % 4, alloc=True))
    await cached_finish(env, sectors_of(lines))


@cocotb.test()
async def test_cached_poison(dut):
    """A dram read error fills poison; every later read of the sector is poisoned."""
    env = await cache_started(dut, 1010)
    rng = env.rng
    lines = set_lines(rng, (9,), 8)
    bad = lines[0] * 4 + 2
    await env.preload(bad, rand_data(rng))
    await env.set_read_error(bad)
    env.push(Request(READ, 2, 0, bad, alloc=True))
    await env.drain()
    env.push(Request(READ, 3, 0, bad, alloc=True))
    env.push(rand_atomic(rng, 2, bad))
    env.push(Request(WRITE, 2, 0, bad, 0x0F, rand_data(rng), alloc=True))
    await env.drain()
    env.push(Request(WRITE, 2, 0, lines[0] * 4, FULL_STRB, rand_data(rng), alloc=True))
    await env.drain()
    # evict the poisoned line, then read it back from dram
    for line in lines[1:]:
        env.push(Request(WRITE, 3, 0, line * 4, FULL_STRB, rand_data(rng), alloc=True))
    await env.drain()
    env.push(Request(READ, 2, 0, bad, alloc=True))
    await cached_finish(env, sectors_of(lines))


# poison per 16-byte half, checked against expectations worked out in each test, because the
# reference keeps one poison flag per dram sector

HALF_ONES = (1 << HALF_BITS) - 1
HALF_STRB = 0xFFFF


def half_strb(half):
    return HALF_STRB << (16 * half)


def zero_halves(data, halves):
    """Sector data as a read returns it, zero in each half whose flag is set."""
    for h in range(HALVES):
        if halves >> h & 1:
            data &= ~(HALF_ONES << (HALF_BITS * h))
    return data


def merge(old, new, strb):
    bits = sum(0xFF << (8 * b) for b in range(32) if strb >> b & 1)
    return old & ~bits | new & bits


def expect_read(env, req, data, halves):
    got = getattr(req, "got", None)
    if got is None:
        env.errors.append(f"{req}: no response")
    elif got[1] != data or req.got_halves != halves or got[2] != bool(halves):
        env.errors.append(f"{req}: data {got[1]:#x} poison {req.got_halves:#b}, "
                          f"expected {data:#x} poison {halves:#b}")


def expect_write(env, req, err):
    got = getattr(req, "got", None)
    if got is None:
        env.errors.append(f"{req}: no response")
    elif got[1] != err:
        env.errors.append(f"{req}: error {got[1]}, expected {err}")


async def expect_dram(env, dsec, data, poison, error=0):
    got = await env.backdoor_read(dsec)
    if got[1:] != (poison, error) or zero_halves(got[0], poison) != zero_halves(data, poison):
        env.errors.append(f"dram sector {dsec:#x}: data {got[0]:#x} poison {got[1]:#b} "
                          f"error {got[2]:#b}, expected {data:#x} poison {poison:#b} "
                          f"error {error:#b}")


async def evict_line(env, line, others):
    """Write whole sectors of other lines of the set from a cpu port until the line leaves."""
    rng = env.rng
    for other in others:
        env.push(Request(WRITE, 3, 0, other * 4, FULL_STRB, rand_data(rng), alloc=True))
    await env.drain()
    if env.model.sets[line % SETS].find(line) is not None:
        env.errors.append(f"line {line:#x} was not evicted")


def own_finish(env):
    assert not env.errors, "\n".join(env.errors[:20])


@cocotb.test()
async def test_fill_half_error(dut):
    """A fill with a read error on one half poisons only that half: hits of both halves, a
    partial write refused only in the bad half, and one error event per fill."""
    env = await cache_started(dut, 1212, model_checks=False)
    rng = env.rng
    for bad_half, line in zip((1, 0), set_lines(rng, (5,), 2)):
        dsec = line * 4 + 1
        bad = 1 << bad_half
        data = rand_data(rng)
        await env.preload(dsec, data)
        await env.set_read_error(dsec, halves=bad)
        errors = env.dram_errors
        fill = Request(READ, 2, 0, dsec, alloc=True)
        env.push(fill)
        await env.drain()
        hits = env.bank_hits
        hit = Request(READ, 3, 0, dsec, alloc=True)
        env.push(hit)
        await env.drain()
        if env.bank_hits == hits:
            env.errors.append(f"read of {dsec:#x} after its fill did not hit")

        # two bytes of one granule in each half
        new = rand_data(rng)
        good_strb = 0x3 << (16 * (1 - bad_half) + 4)
        write_good = Request(WRITE, 2, 0, dsec, good_strb, new, alloc=True)
        write_bad = Request(WRITE, 2, 0, dsec, 0x3 << (16 * bad_half + 4), new, alloc=True)
        after = Request(READ, 3, 0, dsec, alloc=True)
        for req in (write_good, write_bad, after):
            env.push(req)
        await env.drain()
        expect_read(env, fill, zero_halves(data, bad), bad)
        expect_read(env, hit, zero_halves(data, bad), bad)
        expect_write(env, write_good, False)
        expect_write(env, write_bad, True)
        expect_read(env, after, zero_halves(merge(data, new, good_strb), bad), bad)
        if env.dram_errors != errors + 1:
            env.errors.append(f"{env.dram_errors - errors} dram error events for one fill")
    own_finish(env)


@cocotb.test()
async def test_writeback_half_poison(dut):
    """A dirty sector with a poisoned granule in one half is written back with only that half
    poisoned, and reads of both halves give the same answer before and after the eviction."""
    env = await cache_started(dut, 1313, model_checks=False)
    rng = env.rng
    lines = set_lines(rng, (9,), 16)

    # double-bit error in granule 4 (half 1) of a dirty sector, through the sram array
    line = lines[0]
    dsec = line * 4 + 2
    data = rand_data(rng)
    env.push(Request(WRITE, 2, 0, dsec, FULL_STRB, data, alloc=True))
    await env.drain()
    way = env.model.sets[line % SETS].find(line)
    set_index = line % SETS
    quad = (dsec & 3) ^ (set_index & 3)
    mem = dut.u_partition.u_bank.g_quad[quad].u_quad.g_bank[2].u_sram.mem
    row = way * ROW_SETS + env.slice * SETS + set_index
    mem[row].value = int(mem[row].value) ^ 0b101
    await ClockCycles(dut.clk, 2)
    granule4 = ((1 << 32) - 1) << 128
    before = [Request(READ, 2, 0, dsec, alloc=True), Request(READ, 3, 0, dsec, alloc=False)]
    for req in before:
        env.push(req)
    await env.drain()
    for req in before:
        expect_read(env, req, data & ~granule4, 0b10)
    await evict_line(env, line, lines[1:8])
    if dsec not in env.writebacks:
        env.errors.append(f"sector {dsec:#x} was not written back")
    await expect_dram(env, dsec, data, 0b10)
    after = [Request(READ, 3, 0, dsec, alloc=False), Request(READ, 2, 0, dsec, alloc=True),
             Request(READ, 3, 0, dsec, alloc=True)]
    for req in after:
        env.push(req)
    await env.drain()
    for req in after:
        expect_read(env, req, zero_halves(data, 0b10), 0b10)

    # a fill with half 0 in error, half 1 rewritten whole, then evicted
    line = lines[8]
    dsec = line * 4 + 3
    data = rand_data(rng)
    await env.preload(dsec, data)
    await env.set_read_error(dsec, halves=0b01)
    new = rand_data(rng)
    fill = Request(READ, 2, 0, dsec, alloc=True)
    write = Request(WRITE, 2, 0, dsec, half_strb(1), new, alloc=True)
    for req in (fill, write):
        env.push(req)
    await env.drain()
    expect_read(env, fill, zero_halves(data, 0b01), 0b01)
    expect_write(env, write, False)
    await evict_line(env, line, lines[9:])
    expected = merge(data, new, half_strb(1))
    await expect_dram(env, dsec, expected, 0b01)
    reread = Request(READ, 3, 0, dsec, alloc=True)
    env.push(reread)
    await env.drain()
    expect_read(env, reread, zero_halves(expected, 0b01), 0b01)
    own_finish(env)


@cocotb.test()
async def test_uncached_half_error(dut):
    """An uncached read with a read error in one half returns zero data in that half only and
    the other half's data, with one error event per response."""
    env = await started(dut, 1414, model_checks=False)
    rng = env.rng
    dsecs = hot_sectors(rng, 1)
    for dsec, halves in zip(dsecs, (0b01, 0b10, 0b11, 0b00)):
        data = rand_data(rng)
        await env.preload(dsec, data)
        if halves:
            await env.set_read_error(dsec, halves=halves)
        errors = env.dram_errors
        reads = [Request(READ, p, 0, dsec) for p in range(2)]
        for req in reads:
            env.push(req)
        await env.drain()
        for req in reads:
            expect_read(env, req, zero_halves(data, halves), halves)
        if env.dram_errors != errors + (2 if halves else 0):
            env.errors.append(f"{env.dram_errors - errors} dram error events for two reads "
                              f"with errors {halves:#b}")
    own_finish(env)


@cocotb.test()
async def test_rewrite_poisoned_half(dut):
    """A 16-byte write of one half of a poisoned sector, non-allocating or allocating, leaves
    that half clean and the other poisoned, and a write of the other half clears the sector."""
    env = await cache_started(dut, 1515, model_checks=False)
    rng = env.rng
    lines = set_lines(rng, (3,), 10)
    cases = [(False, "poison", 0), (False, "error", 1), (True, "poison", 0), (True, "error", 1)]
    for index, (alloc, kind, first) in enumerate(cases):
        dsec = lines[index] * 4 + index % 4
        data = rand_data(rng)
        if kind == "poison":
            await env.preload(dsec, data, poison=0b11)
        else:
            await env.preload(dsec, data)
            await env.set_read_error(dsec)
        value = data
        left = 0b11
        for half in (first, 1 - first):
            new = rand_data(rng)
            write = Request(WRITE, 2, 0, dsec, half_strb(half), new, alloc=alloc)
            read = Request(READ, 3, 0, dsec, alloc=alloc)
            env.push(write)
            env.push(read)
            await env.drain()
            value = merge(value, new, half_strb(half))
            left &= ~(1 << half)
            expect_write(env, write, False)
            expect_read(env, read, zero_halves(value, left), left)
        if not alloc:
            await expect_dram(env, dsec, value, 0)
    await evict_line(env, lines[2], lines[4:])
    await evict_line(env, lines[3], [])
    for index in (2, 3):
        dsec = lines[index] * 4 + index % 4
        got = await env.backdoor_read(dsec)
        if got[1:] != (0, 0):
            env.errors.append(f"dram sector {dsec:#x} after write-back: poison {got[1]:#b} "
                              f"error {got[2]:#b}, expected clean")
    own_finish(env)


@cocotb.test()
async def test_cpu_isolation(dut):
    """With fixed masks, a cpu port's fills and evictions ignore accelerator traffic."""
    env = await cache_started(dut, 1111)
    runs = []
    for with_acc in (False, True):
        if runs:
            await env.restart(1111)
        rng = random.Random(1234)
        cpu_lines = set_lines(rng, (2, 6), 10)
        acc_lines = set_lines(random.Random(5), (2, 6), 10)
        acc_lines = [line for line in acc_lines if line not in cpu_lines]
        other = random.Random(99)
        for _ in range(1500):
            req = rand_request(rng, sectors_of(cpu_lines), alloc_share=0.8, accel=False)
            req.port = 2 + req.port % 2
            env.push(req)
            if with_acc and other.random() < 0.7:
                acc = rand_request(other, sectors_of(acc_lines), alloc_share=0.9, accel=True)
                acc.port = acc.port % 2
                env.push(acc)
        await cached_finish(env, sectors_of(cpu_lines + acc_lines))
        runs.append([e for e in env.events if not e[0]])
    assert runs[0] == runs[1], "cpu fills and evictions changed with accelerator traffic"
    assert len(runs[0]) > 50


@cocotb.test()
async def test_cached_ordering_cases(dut):
    """Atomic miss then a same-ID store, and write hits queued ahead of their eviction."""
    env = await cache_started(dut, 1212)
    rng = env.rng
    lines = set_lines(rng, (4,), 12)
    for round_ in range(8):
        line = lines[round_ % 4]
        word = 8 * rng.randrange(4)
        atomic = Request(ATOMIC, 2, 0, line * 4 + 1, 0xFF << word, rand_data(rng), amo=1,
                         dword=True, alloc=True)
        store = Request(WRITE, 2, 0, line * 4 + 1, 0xFF << word, rand_data(rng), alloc=True)
        env.push(atomic)
        env.push(store)
        env.push(Request(READ, 3, 0, line * 4 + 1, alloc=True))
        env.push(Request(READ, 3, 0, line * 4 + 2, alloc=True))
        env.push(rand_write(rng, 2, line * 4 + 2))
    await env.drain()
    # write hits to every cached line, then misses that evict them, then the victims again
    for line in lines[:6]:
        env.push(Request(WRITE, 3, 0, line * 4, FULL_STRB, rand_data(rng), alloc=True))
    for line in lines[6:]:
        env.push(Request(READ, 2, 0, line * 4 + 3, alloc=True))
        env.push(Request(READ, 3, 0, lines[0] * 4, alloc=True))
    for line in lines[:6]:
        env.push(Request(READ, 2, 0, line * 4, alloc=True))
    await cached_finish(env, sectors_of(lines))


@cocotb.test()
async def test_cached_atomics(dut):
    """Atomics on hits, on misses, behind outstanding misses, and with no way to allocate."""
    env = await cache_started(dut, 1313, acc_mask=0)
    rng = env.rng
    lines = set_lines(rng, (8, 9), 6)
    dsecs = sectors_of(lines)
    for _ in range(600):
        dsec = rng.choice(dsecs)
        port = rng.randrange(PORTS)
        if rng.random() < 0.5:
            req = rand_atomic(rng, port, dsec, op=rng.choice((1, 1, 6, 7)))
        else:
            req = Request(READ, port, 0, dsec)
        req.accel = port < 2
        req.alloc = rng.random() < 0.7
        env.push(req)
    await cached_finish(env, dsecs)


@cocotb.test()
async def test_cached_reset(dut):
    """Reset in mid-traffic with lines cached, then traffic right after init."""
    env = await cache_started(dut, 1414)
    rng = env.rng
    lines = set_lines(rng, (10, 11), 10)
    dsecs = sectors_of(lines)
    push_random(env, rng, dsecs, 800, alloc_share=0.8)
    await ClockCycles(dut.clk, 400)
    await env.reset()
    await traffic_after_reset(env, dsecs, 800, alloc_share=0.8)
    await cached_finish(env, dsecs)


@cocotb.test()
async def test_single_cycle_reset(dut):
    """One-cycle reset in cache mode; the active set returns to split 16 on the same edge."""
    env = await cache_started(dut, 1515)
    rng = env.rng
    lines = set_lines(rng, (3, 7), 6)
    dsecs = sectors_of(lines)
    push_random(env, rng, dsecs, 300, alloc_share=1.0)
    await env.drain()
    assert env.events, "no line was allocated before the reset"

    # the register block resets its active set on the same edge as the cache
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    env.in_reset = True
    env.split, env.cpu_mask, env.acc_mask = WAYS, 0x00FF, 0xFF00
    dut.split.value = env.split
    dut.cpu_mask.value = env.cpu_mask
    dut.acc_mask.value = env.acc_mask
    dut.rst_n.value = 1
    await env.wait_init()

    await traffic_after_reset(env, dsecs, 400, alloc_share=1.0)
    await env.drain()
    await ReadOnly()
    cache = env.cache()
    cpu_ways, acc_ways = int(cache.cpu_ways.value), int(cache.acc_ways.value)
    assert cpu_ways == 0 and acc_ways == 0, \
        f"cache ways after reset: cpu {cpu_ways:#06x} acc {acc_ways:#06x}"
    assert not env.events, f"{len(env.events)} lines allocated with split 16, e.g. {env.events[:4]}"
    await env.check_dram(dsecs)
    env.finish()


@cocotb.test()
async def test_lookup_rate(dut):
    """Hits to cached lines are looked up one a cycle."""
    env = await cache_started(dut, 1616, ready_rate=1.0)
    rng = env.rng
    lines = set_lines(rng, range(SETS), 2)
    for line in lines:
        env.push(Request(READ, 2, 0, line * 4, alloc=True))
        env.push(Request(READ, 3, 0, line * 4 + 1, alloc=True))
    await env.drain()
    start = len(env.accepted)
    for k in range(60):
        line = lines[k % len(lines)]
        env.push(Request(READ, k % 2 + 2, 0, line * 4 + k // len(lines), alloc=True))
    await env.drain()
    burst = env.accepted[start:]
    span = burst[-1].accepted_at - burst[0].accepted_at + 1
    dut._log.info(f"{len(burst)} hits accepted in {span} cycles")
    assert span <= len(burst) + 4, f"{len(burst)} hits took {span} cycles"
    await cached_finish(env, sectors_of(lines))


@cocotb.test()
async def test_response_backlog(dut):
    """DRAM-side read responses held back by the port fill the response queue to its credit
    limit, pass through its RAM and leave with the data the reference expects."""
    env = await cache_started(dut, 2424, ready_rate=1.0)
    rng = env.rng
    lines = set_lines(rng, (12, 13), 6)
    dsecs = sectors_of(lines)
    await preload_some(env, dsecs, 0.5)
    for rounds in range(3):
        env.ready_rate = 0.0
        for _ in range(80):
            env.push(rand_request(rng, dsecs, alloc_share=0.4, mix=(0.8, 0.15, 0.05)))
        await ClockCycles(dut.clk, 600)
        env.ready_rate = 1.0 if rounds != 1 else 0.3
        await env.drain()
    dut._log.info(f"response queue peak {env.rsp_peak}, {env.rsp_ram_reads} reads from its RAM")
    assert env.rsp_peak >= 8, f"response queue peak {env.rsp_peak}"
    assert env.rsp_ram_reads > 0, "no response passed through the queue RAM"
    await cached_finish(env, dsecs)


# hand-over of ways between cache and scratchpad

def fill_dirty(env, rng, lines, share_accel=0.5, slice=None):
    for line in lines:
        for s in range(4):
            if rng.random() < 0.6:
                accel = rng.random() < share_accel
                req = rand_write(rng, rng.randrange(2) if accel else 2 + rng.randrange(2),
                                 line * 4 + s)
                req.alloc = True
                req.accel = accel
                env.push(req, slice)


async def dirty_lines(env, per_set, share_accel=0.5):
    """Lines in every set, with dirty sectors from ports of both classes."""
    lines = set_lines(env.rng, range(SETS), per_set)
    fill_dirty(env, env.rng, lines, share_accel)
    await env.drain()
    return lines


async def hold_sp_writes(env, lines, first_way):
    """Scratchpad writes to rows of four ways from first_way on and cache traffic, then the
    scratchpad writes still waiting are held in the port; returns their number."""
    rng = env.rng
    for k in range(40):
        env.push_sp(WRITE, k % 4, first_way + k % 4, rng.randrange(ROW_SETS), rng.randrange(4),
                    rand_data(rng))
    push_random(env, rng, sectors_of(lines), 30, alloc_share=0.8)
    await ClockCycles(env.dut.clk, 12)
    env.sp_hold = True
    return len(env.sp_pending)


@cocotb.test()
async def test_handover_grow(dut):
    """Split grows with dirty lines and misses in flight; leaving rows are refused meanwhile."""
    env = await cache_started(dut, 1717)
    rng = env.rng
    lines = await dirty_lines(env, 8)

    # misses to the first sets, still in flight when the walk reaches them
    late = set_lines(rng, range(4), 6)
    for line in late:
        req = Request(READ, 2 + line % 2, 0, line * 4 + 1, alloc=True, accel=line % 3 == 0)
        env.push(req)
    await ClockCycles(dut.clk, 10)
    busy = await env.frame_start(split=8)
    assert not busy
    env.sp_refused = env.timeline.handover_ways
    assert env.sp_refused == 0x00F0

    # scratchpad accesses to the leaving rows, and cache traffic during the walk
    for k in range(24):
        kind = READ if k % 3 else WRITE
        env.push_sp(kind, k % 4, 4 + k % 4, rng.randrange(ROW_SETS), rng.randrange(4),
                    rand_data(rng))
    push_random(env, rng, sectors_of(lines + late), 60, alloc_share=0.8, mix=(0.4, 0.5, 0.1))
    await ClockCycles(dut.clk, 40)
    assert int(dut.handover_busy.value), "walk ended before the refusals were checked"
    await env.wait_handover()
    await env.drain()
    env.sp_refused = 0
    refused = env.sp_refusals

    # the new scratchpad rows work
    for k in range(16):
        env.push_sp(WRITE, k % 4, 4 + k % 4, k, k % 4, rand_data(rng))
    for k in range(16):
        env.push_sp(READ, (k + 1) % 4, 4 + k % 4, k, k % 4)
    await env.drain()
    for index in range(SETS):
        tags = env.model.sets[index]
        assert not any(tags.valid[w] for w in range(4, 8)), f"set {index} keeps a leaving way"
    dut._log.info(f"{len(env.walk_steps)} walk steps, {refused} refusals, "
                  f"{env.owned_waits} cycles waiting on a fill")
    assert len(env.walk_steps) == SETS * 4
    assert refused == 24
    assert env.owned_waits > 0, "no walk step waited for a miss in flight"
    assert len(env.done_cycles) == 1
    await cached_finish(env, sectors_of(lines + late))


@cocotb.test()
async def test_handover_class_change(dut):
    """Ways change class; write hits re-dirty lines of the moving ways during the walk."""
    env = await cache_started(dut, 1818)
    rng = env.rng
    lines = await dirty_lines(env, 10, share_accel=0.9)
    moving = [line for line in lines
              if env.model.sets[line % SETS].find(line) in (10, 11)]
    assert len(moving) > 8, f"{len(moving)} lines in the moving ways"
    busy = await env.frame_start(cpu_mask=0x0FF0, acc_mask=0xF000)
    assert not busy
    for line in moving * 2:
        req = rand_write(rng, rng.randrange(2), line * 4 + rng.randrange(4))
        req.alloc = True
        req.accel = True
        env.push(req)
    await env.wait_handover()
    push_random(env, rng, sectors_of(lines), 300, alloc_share=0.8, mix=(0.4, 0.5, 0.1))
    dut._log.info(f"{len(env.walk_steps)} walk steps, {len(env.model.writebacks)} write-backs")
    assert len(env.walk_steps) == SETS * 2
    await cached_finish(env, sectors_of(lines))


@cocotb.test()
async def test_handover_frame_during_walk(dut):
    """A frame start during a walk keeps its split for the next frame start."""
    env = await cache_started(dut, 1919)
    rng = env.rng
    lines = await dirty_lines(env, 8)
    assert not await env.frame_start(split=8)
    push_random(env, rng, sectors_of(lines), 200, alloc_share=0.8, mix=(0.4, 0.5, 0.1))
    await ClockCycles(dut.clk, 20)
    assert await env.frame_start(split=10, cpu_mask=0x13F0, acc_mask=0xEC00)
    await env.wait_handover()
    await env.drain()
    assert env.model.mode.split == 8
    assert len(env.done_cycles) == 2, f"{len(env.done_cycles)} hand-overs, expected 2"
    assert not await env.frame_start()
    push_random(env, rng, sectors_of(lines), 200, alloc_share=0.8, mix=(0.4, 0.5, 0.1))
    await env.wait_handover()
    dut._log.info(f"walks {[hex(t.walked) for t in env.model.done]}")
    assert [t.walked for t in env.model.done] == [0x00F0, 0x1000, 0x0300]
    assert len(env.walk_steps) == SETS * 7
    assert env.deferred_seen == 1 and env.model.deferred == 1
    await cached_finish(env, sectors_of(lines))


# cycles the port holds back scratchpad writes bound before a frame start, longer than
# any walk of these tests takes on its own
HOLD_CYCLES = 300


@cocotb.test()
async def test_handover_shrink(dut):
    """Split shrinks while scratchpad writes to the joining ways wait in the port; the
    hand-over waits for them, and the joining ways then fill."""
    env = await cache_started(dut, 2020, split=8)
    rng = env.rng
    lines = await dirty_lines(env, 6)
    held = await hold_sp_writes(env, lines, 4)
    before = env.drain_cycles
    assert not await env.frame_start(split=4)
    await ClockCycles(dut.clk, HOLD_CYCLES)
    waiting = bool(int(dut.handover_busy.value))
    env.sp_hold = False
    await env.wait_handover()
    waited = env.drain_cycles - before
    more = set_lines(rng, range(SETS), 6)
    fill_dirty(env, rng, more)
    await env.drain()
    used = {w for index in range(SETS) for w in range(4, 8) if env.model.sets[index].valid[w]}
    dut._log.info(f"{held} scratchpad writes held, {waited} cycles bound, "
                  f"joined ways in use {sorted(used)}")
    assert held > 0, "no scratchpad write was in flight at the frame start"
    assert waiting, "the hand-over ended while bound scratchpad writes were held"
    assert waited > HOLD_CYCLES
    assert len(env.done_cycles) == 1
    assert used, "the joining ways were never allocated"
    await cached_finish(env, sectors_of(lines + more))


@cocotb.test()
async def test_handover_class_change_bound(dut):
    """A class change that keeps the split also waits for sectors bound before its frame
    start, here scratchpad writes held in the port after the last walk step."""
    env = await cache_started(dut, 2121)
    lines = await dirty_lines(env, 6, share_accel=0.9)
    held = await hold_sp_writes(env, lines, 0)
    assert not await env.frame_start(cpu_mask=0x0FF0, acc_mask=0xF000)
    for _ in range(HOLD_CYCLES):
        await RisingEdge(dut.clk)
        if len(env.walk_steps) == SETS * 2 and not env.pending and not env.outstanding:
            break
    steps_done = len(env.walk_steps)
    await ClockCycles(dut.clk, 100)
    await ReadOnly()
    waiting = bool(int(dut.handover_busy.value))
    bound = env.bound()
    await RisingEdge(dut.clk)
    env.sp_hold = False
    await env.wait_handover()
    await env.drain()
    dut._log.info(f"{held} scratchpad writes held, {bound} bound sectors open after "
                  f"{steps_done} walk steps")
    assert held > 0 and bound == held, f"{bound} bound sectors open, {held} held"
    assert steps_done == SETS * 2, "the walk did not reach its last step while writes were held"
    assert waiting, "a class change ended while scratchpad writes bound before it were held"
    assert len(env.walk_steps) == SETS * 2
    assert len(env.done_cycles) == 1
    await cached_finish(env, sectors_of(lines))


@cocotb.test()
async def test_handover_walk_takes_turns(dut):
    """Walk steps take turns with lookups while both wait for the tag pipeline."""
    env = await cache_started(dut, 2222)
    rng = env.rng
    lines = await dirty_lines(env, 6, share_accel=0.9)
    push_random(env, rng, sectors_of(lines), 400, alloc_share=0.8)
    await ClockCycles(dut.clk, 20)
    assert not await env.frame_start(cpu_mask=0x0FF0, acc_mask=0xF000)
    tag = env.cache().u_tag
    contested = 0
    skipped = 0
    last_lane = False
    while len(env.walk_steps) < SETS * 2:
        await RisingEdge(dut.clk)
        await ReadOnly()
        both = int(tag.r_load.value) and int(tag.walk_valid.value) and \
            not int(tag.queue_empty.value) and int(tag.init_done.value)
        lane = bool(int(tag.pick_lane.value))
        if both:
            contested += 1
            if lane and last_lane:
                skipped += 1
        if int(tag.r_load.value) and (lane or int(tag.pick_walk.value)):
            last_lane = lane
    await env.wait_handover()
    dut._log.info(f"{contested} contested picks, {skipped} walk turns skipped")
    assert contested >= SETS, "lookups and walk steps seldom met"
    assert skipped == 0, f"{skipped} lookups taken on the walk's turn"
    await cached_finish(env, sectors_of(lines))


@cocotb.test()
async def test_ratio_controller(dut):
    """Miss-rate decisions of the accelerator class against the reference, with their walks."""
    ratio = RatioController(thr_low=32, thr_high=96, interval=48)
    env = Env(dut, 2121, split=4, cpu_mask=CPU_MASK, acc_mask=ACC_MASK, ratio=ratio)
    # the reference of the idle slice has no count of the other slice's lookups, so it cannot
    # follow the decisions; the walks of both slices are checked in the tests below
    env.checked[1] = False
    await env.start()
    rng = env.rng
    hot = set_lines(rng, range(SETS), 2)
    cold = set_lines(rng, range(SETS), 30)
    cpu_lines = set_lines(random.Random(7), range(SETS), 3)

    def accel(dsecs, write_share=0.3):
        dsec = rng.choice(dsecs)
        if rng.random() < write_share:
            req = rand_write(rng, rng.randrange(2), dsec)
        else:
            req = Request(READ, rng.randrange(2), 0, dsec)
        req.alloc = True
        req.accel = True
        return req

    # streaming misses, then a hot set that hits, then a blend near a quarter of misses
    for share, count in ((1.0, 150), (0.0, 700), (0.25, 300), (0.9, 200)):
        for _ in range(count):
            pool = cold if rng.random() < share else hot
            env.push(accel(sectors_of(pool)))
            if rng.random() < 0.3:
                cpu = rand_request(rng, sectors_of(cpu_lines), alloc_share=0.9, accel=False)
                cpu.port = 2 + cpu.port % 2
                env.push(cpu)
        await env.drain()
        await env.wait_handover()
    dut._log.info(f"decisions {env.ratio_seen}, {len(env.model.done)} walks "
                  f"{[hex(t.walked) for t in env.model.done]}")
    assert env.ratio_seen == ratio.decisions, \
        f"decisions {env.ratio_seen}, expected {ratio.decisions}"
    assert {1, 2, 3} <= set(ratio.decisions), "not every ratio was reached"
    assert len(env.model.done) >= 2
    await cached_finish(env, sectors_of(hot + cold + cpu_lines))


# both slices of the partition

async def slices_finish(env, dsecs):
    """Checks of cached_finish for each slice in turn."""
    await env.drain()
    for slice in range(SLICES):
        env.slice = slice
        await env.check_tags()
        env.check_writebacks()
        await env.check_cached_dram(dsecs)
        await sweep_reads(env, dsecs)
    env.slice = 0
    env.finish()


@cocotb.test()
async def test_slices_random(dut):
    """Both slices under random traffic at once, on the same channel-local sectors, each
    against its own reference: the slices share the data array and every cache way."""
    env = await cache_started(dut, 2525)
    rng = env.rng
    lines = set_lines(rng, (0, 3, 6), 12)
    dsecs = sectors_of(lines)
    for slice in range(SLICES):
        for dsec in dsecs:
            if rng.random() < 0.3:
                await env.preload(dsec, rand_data(rng), slice=slice)
    for _ in range(2500):
        for slice in range(SLICES):
            env.push(rand_request(rng, dsecs, alloc_share=0.7, mix=(0.45, 0.4, 0.15)), slice)
    await env.drain()
    dut._log.info(f"{env.completed} requests, {env.paired_lookups} cycles with a lookup in "
                  f"both slices, allocations {[len(e) for e in env.events_of]}")
    assert env.paired_lookups > 500, f"{env.paired_lookups} cycles with two lookups"
    assert all(len(events) > 50 for events in env.events_of)
    await slices_finish(env, dsecs)


async def walk_held(env, late, split=None, cpu_mask=None, acc_mask=None):
    """Hold the walk of slice `late` behind direct writes whose responses its port does not
    take, start a hand-over, and return once the other slice's walk has ended and the late
    one has not. The writes come after the frame start, so only the walk holds the hand-over.
    Writes are used because their response queue is much shallower than the 64 read slots."""
    dut = env.dut
    rng = env.rng
    env.hold_rsp = 1 << late
    assert not await env.frame_start(split=split, cpu_mask=cpu_mask, acc_mask=acc_mask)
    for dsec in hot_sectors(rng, 12, spread=1 << 12):
        env.push(Request(WRITE, 2 + dsec % 2, 0, (1 << 18) + dsec, FULL_STRB, rand_data(rng),
                         alloc=False), late)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.handover_busy.value) and int(env.cache(1 - late).walk_idle.value) \
                and not int(env.cache(late).walk_idle.value):
            break
    else:
        raise AssertionError(f"the walk of slice {1 - late} never ended before that of {late}")
    await ClockCycles(dut.clk, 200)
    await ReadOnly()
    assert int(dut.handover_busy.value), "the hand-over ended with one walk still held"
    assert not int(env.cache(late).walk_idle.value), f"the walk of slice {late} was not held"


@cocotb.test()
async def test_handover_walks_end_apart(dut):
    """A hand-over ends only when the walks of both slices are done. One slice's walk is held
    behind writes whose responses its port does not take while the other's ends; meanwhile
    the leaving rows of both slices stay refused, and a frame start keeps its split for the
    next one."""
    env = await cache_started(dut, 2626)
    rng = env.rng
    lines = set_lines(rng, range(SETS), 7)
    for slice in range(SLICES):
        fill_dirty(env, rng, lines, slice=slice)
    await env.drain()

    # split grows with slice 1 held: refusals in both halves of the leaving rows
    await walk_held(env, late=1, split=10)
    env.sp_refused = env.timeline.handover_ways
    assert env.sp_refused == 0x03F0
    for k in range(16):
        env.push_sp(READ if k % 2 else WRITE, k % 4, 4 + k % 6, k, k % 4, rand_data(rng))
    await ClockCycles(dut.clk, 60)
    refused = env.sp_refusals
    assert int(dut.handover_busy.value) and not env.done_cycles

    # a frame start while one walk has ended keeps its split, and applies its masks later
    assert await env.frame_start(split=12, cpu_mask=0x1C00, acc_mask=0xE000)
    assert env.kept_split == 12
    env.hold_rsp = 0
    await env.wait_handover()
    await env.drain()
    env.sp_refused = 0
    ends = env.walk_ends[0]
    dut._log.info(f"walks last busy in cycles {ends}, hand-overs done in {env.done_cycles}, "
                  f"{refused} refusals")
    assert refused == 16, f"{refused} of 16 scratchpad accesses refused"
    assert ends[1] > ends[0] + 200, "the walks did not end apart"
    assert env.done_cycles[0] > ends[1], "the hand-over ended before the held walk"
    for model in env.models:
        assert model.mode.split == 10

    # the kept split, now with slice 0 held, after a walk that changes class only
    await walk_held(env, late=0, split=12)
    env.hold_rsp = 0
    await env.wait_handover()
    await env.drain()
    ends = env.walk_ends[-1]
    assert ends[0] > ends[1] + 200 and env.done_cycles[-1] > ends[0]
    for model in env.models:
        assert model.mode.split == 12
        assert model.deferred == 1
    assert env.deferred_seen == 1
    assert len(env.done_cycles) == 3, f"{len(env.done_cycles)} hand-overs, expected 3"
    for slice in range(SLICES):
        assert len(env.walk_steps_of[slice]) == SETS * (6 + 3 + 2), \
            f"slice {slice}: {len(env.walk_steps_of[slice])} walk steps"
    await slices_finish(env, sectors_of(lines))


@cocotb.test()
async def test_ratio_two_slices_boundary(dut):
    """Accelerator lookups of both slices in the same cycles are counted by the partition's
    one ratio controller, both in the interval that their cycle ends, against the reference
    counted per cycle. Interval 7 is reached exactly and passed by one."""
    if not hasattr(RatioController, "close"):
        raise AssertionError("the reference ratio controller has no per-cycle count")
    # The controller is enabled after reset without a frame start, so the cache keeps its
    # masks, which are those of 1:1, and thresholds of 0 decide 1:1 every time: no walk.
    reference = RatioController(thr_low=0, thr_high=0, interval=7)
    env = Env(dut, 2828, split=4, cpu_mask=CPU_MASK, acc_mask=ACC_MASK)
    env.shared_ratio = reference
    await env.start()
    dut.thr_low.value = reference.thr_low
    dut.thr_high.value = reference.thr_high
    dut.interval.value = reference.interval
    dut.ratio_en.value = 1
    await ClockCycles(dut.clk, 2)
    rng = env.rng
    lines = set_lines(rng, range(SETS), 3)
    dsecs = sectors_of(lines)
    for _ in range(700):
        for slice in range(SLICES):
            req = Request(READ, rng.randrange(2), 0, rng.choice(dsecs), alloc=rng.random() < 0.8,
                          accel=True)
            env.push(req, slice)
    await env.drain()
    closes = env.ratio_closes
    snaps = env.ratio_snaps
    dut._log.info(f"{len(closes)} intervals, {env.paired_lookups} paired lookups, "
                  f"first {closes[:3]} against {snaps[:3]}")
    # the reference counts each lookup in its compare cycle c, the controller in c + 1
    assert [(c + 2, n, m) for c, n, m, _ in closes] == snaps, \
        "interval ends differ from the reference"
    assert env.ratio_cycles == [c + 4 for c, _, _, _ in closes]
    assert env.ratio_seen == reference.decisions
    assert any(n == 8 and k == 2 for _, n, _, k in closes), "no interval passed by a pair"
    assert any(n == 7 and k == 2 for _, n, _, k in closes), "no pair reached the interval"
    assert any(n == 7 and k == 1 for _, n, _, k in closes), "no single lookup ended one"
    assert len({m for _, _, m, _ in closes}) > 2, "misses hardly varied"
    await slices_finish(env, dsecs)


@cocotb.test()
async def test_handover_queued_hits(dut):
    """A hand-over does not end while hits to a walked way wait in a cache queue of a
    quadrant: read hits held behind the quadrant's full response path keep it busy after the
    walks have passed every line, and the leaving rows stay refused until they are done."""
    env = await cache_started(dut, 2929)
    rng = env.rng
    index = SETS - 1
    lines = set_lines(rng, (index,), 6)
    for line in lines:
        for sector in range(4):
            env.push(Request(READ, 2, 0, line * 4 + sector, alloc=True))
    for k in range(12):
        env.push_sp(WRITE, k % 2, k % 4, k, 0, rand_data(rng))
    await env.drain()

    # Every cache way leaves, so the walk reaches the last set late. Scratchpad reads issued
    # after the frame start take the response credits of quadrant 0, whose port holds its
    # responses, and hits to lines of the last set then wait in the cache queue.
    quad = 0
    sector = quad ^ (index & 3)
    env.hold_rsp = 1 << (SLICES + quad)
    assert not await env.frame_start(split=16)
    for k in range(12):
        env.push_sp(READ, k % 2, k % 4, k, quad)
    await ClockCycles(dut.clk, 24)
    for k in range(3):
        env.push(Request(READ, 2 + k % 2, 0, lines[k] * 4 + sector, alloc=True))
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if len(env.walk_steps) == SETS * 12 and not len(env.pending):
            break
    else:
        raise AssertionError(f"the walk stopped after {len(env.walk_steps)} steps")
    env.sp_refused = env.timeline.handover_ways
    env.push_sp(WRITE, 3, 4, index, quad + 1, rand_data(rng))
    await ClockCycles(dut.clk, 300)
    await ReadOnly()
    waiting = bool(int(dut.handover_busy.value))
    queued = int(env.cache().u_quad.count.value) & 0x7
    await RisingEdge(dut.clk)
    env.hold_rsp = 0
    await env.wait_handover()
    await env.drain()
    env.sp_refused = 0
    dut._log.info(f"{queued} hits queued at quadrant {quad} 300 cycles after the last walk step, "
                  f"hand-over done in {env.done_cycles}")
    assert queued > 0, "no hit waited in the cache queue"
    assert waiting, "the hand-over ended with hits of a walked way queued"
    assert env.sp_refusals == 1
    for k in range(4):
        env.push_sp(WRITE, k, 4 + k % 2, index, quad, rand_data(rng))
        env.push_sp(READ, k, 4 + k % 2, index, quad)
    await env.drain()
    await cached_finish(env, sectors_of(lines))
