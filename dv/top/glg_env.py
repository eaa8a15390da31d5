import os
import random
import sys
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSource, AxiAWSource, AxiBSink, AxiRSink, AxiWSource

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "common"))

from apb import ApbMaster  # noqa: E402
from glg_model import FULL, REDUCED, GlgModel, burst_beats, merge_bresp  # noqa: E402
from glg_model.addrmap import DECERR, OKAY, SLVERR  # noqa: E402
from glg_model.cache import ATOMIC, KEEP, READ, UNCACHED, FrameSettings, ModeTimeline, PartitionCache  # noqa: E402
from glg_model.dram import dram_sector  # noqa: E402
from glg_model.params import LINE_SECTORS, SLICES  # noqa: E402
from glg_model.regs import CHAN_RESET_WORDS, chan_reg  # noqa: E402
from pkg_layout import row_width  # noqa: E402

CLOCK_NS = 10
# Set by make netlist-test. The gate netlist keeps no signal below the top module's units, so
# checks that follow the tag pipelines are left out and every check at the ports stays.
NETLIST = os.environ.get("GLG_NETLIST") == "1"
RESP_NAMES = {OKAY: "OKAY", 1: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}


class TestFailure(AssertionError):
    pass


def allocating(cache):
    """AxCACHE bits 3 and 2 ask for allocation in DRAM space."""
    return bool(cache & 0b1100)


def pause_generator(rng, probability):
    while True:
        yield rng.random() < probability


def derived_rng(seed, *names):
    """A generator of its own for one use of a test's seed. A string seed is hashed with SHA-512, so
    the stream does not depend on the interpreter's hash seed."""
    return random.Random("/".join(str(name) for name in (seed,) + names))


def dram_line_addr(build, chan, line, sector=0):
    """DRAM linear address of a sector of a cache line of one channel (channel-local line)."""
    c = build.chan_log2
    x = line >> 4 << c
    fold, y = 0, x
    while y:
        fold ^= y & ((1 << c) - 1)
        y >>= c
    x |= fold ^ chan
    return x << 11 | (line & 15) << 7 | sector << 5


def part_line_split(build, line):
    """(slice, channel-local line) of a partition line. Partition lines number the lines of a
    partition's cache as one cache over all its sets, so that line n is in set n % sets, which is
    set n % SLICE_SETS of slice (n % sets) // SLICE_SETS."""
    index = line % build.sets
    return index // build.slice_sets, line // build.sets * build.slice_sets + index % build.slice_sets


def part_line(build, slice, local):
    """Partition line of a channel-local line of a slice."""
    return local // build.slice_sets * build.sets + slice * build.slice_sets + local % build.slice_sets


def part_line_addr(build, part, line, sector=0, byte=0):
    """DRAM linear address of a byte of a partition line (see part_line_split)."""
    slice, local = part_line_split(build, line)
    return dram_line_addr(build, part * SLICES + slice, local, sector) + byte


def lane_mask(lanes):
    mask = 0
    for j in range(32):
        if lanes >> j & 1:
            mask |= 0xFF << (8 * j)
    return mask


class ReadTxn:
    def __init__(self, port, txid, addr, length, size, burst, cache, expected):
        self.port = port
        self.id = txid
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.cache = cache
        self.expected = expected
        self.beats = []
        self.done = Event()
        self.issue_cycle = None
        self.handshake_cycle = None
        self.beat_cycles = []


class WriteTxn:
    def __init__(self, port, txid, addr, length, size, burst, cache, user, expected_resp, expected_old):
        self.port = port
        self.id = txid
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.cache = cache
        self.user = user
        self.expected_resp = expected_resp
        self.expected_old = expected_old
        self.resp = None
        self.old = None
        self.done = Event()
        self.last_w_cycle = None
        self.b_cycle = None


class AxiPort:
    """One AXI4 port: channel drivers, per-ID order checks and the read scoreboard."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        dut, clk, rst = env.dut, env.dut.clk, env.dut.rst_n
        bus = AxiBus.from_prefix(dut, "s%d_axi" % index)
        self.aw = AxiAWSource(bus.write.aw, clk, rst, reset_active_level=False)
        self.w = AxiWSource(bus.write.w, clk, rst, reset_active_level=False)
        self.b = AxiBSink(bus.write.b, clk, rst, reset_active_level=False)
        self.ar = AxiARSource(bus.read.ar, clk, rst, reset_active_level=False)
        self.r = AxiRSink(bus.read.r, clk, rst, reset_active_level=False)
        self.reads = {}
        self.writes = {}
        self.current_read = None
        self.errors = env.errors
        self.completed = 0
        self.outstanding = 0
        self.in_reset = False
        self.backpressure = (0.0, 0.0)
        self.backpressure_sets = 0
        cocotb.start_soon(self._r_loop())
        cocotb.start_soon(self._b_loop())

    def set_backpressure(self, valid_gap=0.0, ready_low=0.0):
        """Random VALID gaps and READY-low cycles, each channel drawing once a cycle from its own
        generator, so the pattern depends only on the seed and the cycle."""
        self.backpressure = (valid_gap, ready_low)
        self.backpressure_sets += 1
        for name, source in (("aw", self.aw), ("w", self.w), ("ar", self.ar)):
            if valid_gap:
                rng = derived_rng(self.env.seed, "backpressure", self.index, name, self.backpressure_sets)
                source.set_pause_generator(pause_generator(rng, valid_gap))
            else:
                source.clear_pause_generator()
                source.pause = False
        for name, sink in (("b", self.b), ("r", self.r)):
            if ready_low:
                rng = derived_rng(self.env.seed, "backpressure", self.index, name, self.backpressure_sets)
                sink.set_pause_generator(pause_generator(rng, ready_low))
            else:
                # a cleared generator leaves the last pause level in place
                sink.clear_pause_generator()
                sink.pause = False

    def flush(self):
        """Forget everything in flight (reset); beats seen until reset ends are dropped."""
        self.in_reset = True
        # the channel sources keep their queues through a reset, and W beats left in them would be
        # sent after it as the data of the next burst
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.clear()
        for q in list(self.reads.values()) + list(self.writes.values()):
            for t in q:
                t.done.set()
        self.reads.clear()
        self.writes.clear()
        self.current_read = None
        self.outstanding = 0

    def error(self, text):
        self.errors.append("port %d, cycle %d: %s" % (self.index, self.env.cycle, text))

    # reads
    def read(self, addr, length=0, size=5, burst=1, txid=0, cache=0b0011):
        results = self.env.model.read_burst(self.index, addr, length, size, burst, alloc=allocating(cache))
        expected = list(zip(burst_beats(addr, length, size, burst), results))
        txn = ReadTxn(self.index, txid, addr, length, size, burst, cache, expected)
        self.reads.setdefault(txid, deque()).append(txn)
        self.outstanding += 1
        ar = self.ar._transaction_obj()
        ar.arid = txid
        ar.araddr = addr
        ar.arlen = length
        ar.arsize = size
        ar.arburst = burst
        ar.arcache = cache
        self.ar.send_nowait(ar)
        return txn

    async def _r_loop(self):
        while True:
            r = await self.r.recv()
            if self.in_reset:
                continue
            rid = int(r.rid)
            queue = self.reads.get(rid)
            if self.current_read is not None and self.current_read.id != rid:
                self.error("R beat of ID %d inside burst of ID %d" % (rid, self.current_read.id))
            if not queue:
                self.error("R beat with ID %d and no read outstanding" % rid)
                continue
            txn = queue[0]
            self.current_read = txn
            k = len(txn.beats)
            data, resp, last = int(r.rdata), int(r.rresp), int(r.rlast)
            poison = int(r.ruser) & 1
            txn.beats.append((data, resp, poison))
            beat, exp = txn.expected[k]
            self.check_read_beat(txn, k, beat, exp, data, resp, poison)
            if last != (k == txn.length):
                self.error("RLAST %d on beat %d of a %d-beat read at 0x%x" % (last, k, txn.length + 1, txn.addr))
            if k == txn.length or last:
                queue.popleft()
                self.current_read = None
                self.outstanding -= 1
                self.completed += 1
                self.env.progress += 1
                txn.done.set()

    def check_read_beat(self, txn, k, beat, exp, data, resp, poison):
        where = "read 0x%x beat %d (addr 0x%x)" % (txn.addr, k, beat.addr)
        if exp is None:
            return
        if exp.poison:
            if resp != SLVERR or not poison:
                self.error("%s: poisoned sector answered %s poison %d" % (where, RESP_NAMES[resp], poison))
            elif exp.target.comp and data & lane_mask(beat.lanes):
                self.error("%s: poisoned compressed beat with data 0x%064x, expected zero" % (where, data))
            return
        if poison:
            self.error("%s: poison flag without poison" % where)
        if resp != exp.resp:
            self.error("%s: RRESP %s, expected %s" % (where, RESP_NAMES[resp], RESP_NAMES[exp.resp]))
            return
        if exp.checkable:
            mask = lane_mask(beat.lanes)
            if (data ^ exp.data) & mask:
                self.error("%s: data 0x%064x, expected 0x%064x (lanes 0x%08x)" % (where, data & mask, exp.data & mask, beat.lanes))

    # writes
    def write(self, addr, beats_data, strbs=None, length=None, size=5, burst=1, txid=0, cache=0b0011, user=0):
        """beats_data: one 256-bit lane image per beat; strbs default to the beat's lanes."""
        model = self.env.model
        if length is None:
            length = len(beats_data) - 1
        beats = burst_beats(addr, length, size, burst)
        if strbs is None:
            strbs = [b.lanes for b in beats]
        expected_old = None
        alloc = allocating(cache)
        if user:
            resp, expected_old = model.atomic(self.index, addr, user, length, size, beats_data[0], alloc=alloc)
            resps = [resp]
        else:
            resps = model.write_burst(self.index, addr, length, size, burst, beats_data[:length + 1], strbs, alloc=alloc)
        txn = WriteTxn(self.index, txid, addr, length, size, burst, cache, user, merge_bresp(resps), expected_old)
        self.writes.setdefault(txid, deque()).append(txn)
        self.outstanding += 1
        aw = self.aw._transaction_obj()
        aw.awid = txid
        aw.awaddr = addr
        aw.awlen = length
        aw.awsize = size
        aw.awburst = burst
        aw.awcache = cache
        aw.awuser = user
        self.aw.send_nowait(aw)
        for k in range(length + 1):
            w = self.w._transaction_obj()
            w.wdata = beats_data[k]
            w.wstrb = strbs[k]
            w.wlast = int(k == length)
            self.w.send_nowait(w)
        return txn

    async def _b_loop(self):
        while True:
            b = await self.b.recv()
            if self.in_reset:
                continue
            bid = int(b.bid)
            queue = self.writes.get(bid)
            if not queue:
                self.error("B with ID %d and no write outstanding" % bid)
                continue
            txn = queue.popleft()
            txn.resp = int(b.bresp)
            txn.old = int(b.buser)
            where = "write 0x%x id %d" % (txn.addr, bid)
            if txn.resp != txn.expected_resp:
                self.error("%s: BRESP %s, expected %s" % (where, RESP_NAMES[txn.resp], RESP_NAMES[txn.expected_resp]))
            elif txn.user and txn.expected_old is not None and txn.old != txn.expected_old:
                self.error("%s: BUSER 0x%x, expected old value 0x%x" % (where, txn.old, txn.expected_old))
            self.outstanding -= 1
            self.completed += 1
            self.env.progress += 1
            txn.done.set()


class DramMonitor:
    """Column commands seen at the DRAM pins of every channel, as channel-local sectors keyed by
    (channel, sector)."""

    def __init__(self, env):
        self.env = env
        b = env.build
        self.row_bits = b.dsec_bits - 10
        self.open_row = [[None] * 16 for _ in range(b.chans)]
        self.reads = Counter()
        self.writes = Counter()
        self.log = []
        self.unknown_rows = 0
        cocotb.start_soon(self._run())

    def clear(self):
        self.reads.clear()
        self.writes.clear()

    def channel_counts(self, counts=None):
        """Column commands of each channel in a Counter keyed by (channel, sector), the writes
        by default."""
        counts = self.writes if counts is None else counts
        per = [0] * self.env.build.chans
        for (chan, _), n in counts.items():
            per[chan] += n
        return per

    def reset(self):
        self.open_row = [[None] * 16 for _ in self.open_row]

    async def _run(self):
        dut = self.env.dut
        chans = self.env.build.chans
        row_mask = (1 << self.row_bits) - 1
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            row_valid = int(dut.dram_row_valid.value)
            col_valid = int(dut.dram_col_valid.value)
            if not (row_valid or col_valid):
                continue
            if row_valid:
                cmd = int(dut.dram_row_cmd.value)
                bank = int(dut.dram_row_bank.value)
                row = int(dut.dram_row_addr.value)
            if col_valid:
                write = int(dut.dram_col_write.value)
                col_bank = int(dut.dram_col_bank.value)
                col = int(dut.dram_col_addr.value)
            for c in range(chans):
                if row_valid >> c & 1 and (cmd >> (2 * c) & 3) == 0:
                    self.open_row[c][bank >> (4 * c) & 15] = row >> (self.row_bits * c) & row_mask
                if col_valid >> c & 1:
                    b = col_bank >> (4 * c) & 15
                    r = self.open_row[c][b]
                    if r is None:
                        self.unknown_rows += 1
                        continue
                    dsec = dram_sector(r, b, col >> (6 * c) & 63)
                    is_write = write >> c & 1
                    (self.writes if is_write else self.reads)[(c, dsec)] += 1
                    self.log.append((self.env.cycle, c, "WR" if is_write else "RD", dsec))


class MissEntries:
    """Non-allocating miss entries of one cache slice, opened and joined by the lookups as they leave
    the compare stage, and freed when the MSHR retires them.

    A non-allocating atomic that misses opens an entry, which fetches its sector and writes each
    sector it changed to DRAM once, when it retires. Until then a later non-allocating atomic to
    the line joins it, and so does a non-allocating read or write to a sector that the entry
    fetches. Such a join adds no DRAM access of its own. A lookup that meets the entry while the
    MSHR applies it waits for the retire, so the entry takes joins for exactly as long as the MSHR
    has not retired it. An allocating lookup of the line waits for the retire too.
    """

    def __init__(self):
        self.fetched = {}
        self.opening = deque()
        self.lines = {}

    def lookup(self, result):
        """Drops the DRAM fetch and write of a lookup that joins an entry holding its sector, and
        returns whether it did. None means an allocating lookup passed a live entry of its line."""
        line = result.dsec // LINE_SECTORS
        fetched = self.fetched.get(line)
        if fetched is None:
            if result.outcome == UNCACHED and result.kind == ATOMIC:
                self.fetched[line] = {result.dsec}
                self.opening.append(line)
            return False
        if result.outcome != UNCACHED:
            return None
        if result.dsec in fetched:
            result.fetch = False
            result.dram_write = False
            return True
        if result.kind == ATOMIC:
            fetched.add(result.dsec)
        return False

    def opened(self, index, line):
        """The MSHR opens entry index without a way; returns False unless the model opened one for the line."""
        if not self.opening or self.opening[0] != line:
            return False
        self.opening.popleft()
        self.lines[index] = line
        return True

    def retire(self, index):
        line = self.lines.pop(index, None)
        if line is not None:
            del self.fetched[line]


def sector_count_errors(predicted_reads, seen_reads, predicted_writes, seen_writes):
    """DRAM reads and writes per (channel, sector) against a prediction. Writes are never merged, so
    their count must be exact. A queued full write answers a later read of its sector without a DRAM
    access, so a sector that was written may show fewer reads than predicted, never more."""
    errors = []
    for key in sorted(set(predicted_writes) | set(seen_writes)):
        want, got = predicted_writes[key], seen_writes[key]
        if got != want:
            errors.append("channel %d sector 0x%x written %d times, predicted %d" % (key + (got, want)))
    for key in sorted(set(predicted_reads) | set(seen_reads)):
        want, got = predicted_reads[key], seen_reads[key]
        if got > want or (got < want and not predicted_writes[key]):
            errors.append("channel %d sector 0x%x read %d times, predicted %d" % (key + (got, want)))
    return errors


class LookupMonitor:
    """Lookups and walk steps as they leave the compare stage of the tag pipeline of every cache
    slice, fed in that order to the tag model of its partition, and the DRAM reads and writes it
    predicts against the column commands at the pins of each channel.

    Slice s of partition k is channel c = 2k + s. Its requests are taken at the crossbar's DRAM
    lane c into the cache and its walk steps at the walk port of its tag pipeline, and each is
    matched with its exit from the compare stage, where it acts. Both slices of a partition can
    look up in one cycle, and both lookups use the class ways of that cycle and count in the same
    ratio interval. The class ways a lookup allocates in are read from its slice's walk unit and
    must be exactly those the model's mode timeline gives for that cycle. HANDOVER_BUSY of the
    partition is checked against the timeline in every cycle, and only the end of each hand-over
    (both slices walked) is taken from the design. Likewise the retire of each non-allocating miss
    entry is taken from the slice's MSHR (see MissEntries), and every entry it opens without a way
    must be one that the model opened.

    Sector counts (reads, writes, absorbed) are keyed by (channel, sector), and trace holds
    (cycle, channel, sector, outcome) of every lookup.
    """

    QUIET = 300

    def __init__(self, env):
        self.env = env
        b = env.build
        self.build = b
        self.reads = Counter()
        self.writes = Counter()
        self.seen_reads = Counter()
        self.seen_writes = Counter()
        self.lookups = 0
        self.steps = 0
        self.walks = 0
        self.compared = 0
        self.dropped = 0
        self.joined = 0
        # writes that lookups joined to a non-allocating miss entry did not make, since the start
        self.absorbed = Counter()
        # (cycle, channel, sector, outcome) of every lookup as it leaves the compare stage
        self.trace = []
        self.reset_state()
        # the simulator shows no signal of an interface port, so each slice's lane port is
        # watched through the crossbar's interface instance bound to it, index c for channel c
        mss = env.dut.u_mss
        self.lanes = [mss.xb_dram_lane[c] for c in range(b.chans)]
        partitions = [mss.g_part[k].u_partition for k in range(b.parts)]
        caches = [partitions[c // SLICES].g_slice[c % SLICES].u_cache for c in range(b.chans)]
        self.cache_units = caches
        self.tags = [cache.u_tag for cache in caches]
        self.mshrs = [cache.u_mshr for cache in caches]
        self.walk_units = [cache.u_walk for cache in caches]
        self.handover = [partition.handover_busy for partition in partitions]
        self.done = [partition.handover_done for partition in partitions]
        row_w = row_width(b.sets)
        low = [("data", 256), ("strb", 32), ("dsec", b.dsec_bits), ("row", row_w), ("quad", 2), ("slice", 1),
               ("part", 2), ("accel", 1), ("alloc", 1), ("dram", 1), ("amo_dword", 1), ("amo", 4), ("kind", 2)]
        self.fields = []
        shift = 0
        for name, width in low:
            self.fields.append((name, shift, (1 << width) - 1))
            shift += width
        cocotb.start_soon(self._run())

    def reset_state(self):
        """Tag models and mode timelines as a reset leaves them; predictions not yet checked are dropped."""
        parts, chans = self.build.parts, self.build.chans
        if self.env.dram_monitor is not None and hasattr(self, "caches"):
            self.dropped += self.pending()
        if hasattr(self, "timelines"):
            self.walks += sum(len(timeline.begun) for timeline in self.timelines)
        self.caches = [PartitionCache(self.build.sets, part, slices=SLICES) for part in range(parts)]
        self.timelines = [ModeTimeline(cache) for cache in self.caches]
        self.armed = {}
        self.arrivals = [deque() for _ in range(chans)]
        self.entered = [deque() for _ in range(chans)]
        self.reads.clear()
        self.writes.clear()
        self.entries = [MissEntries() for _ in range(chans)]
        if self.env.dram_monitor is not None:
            self.seen_reads = Counter(self.env.dram_monitor.reads)
            self.seen_writes = Counter(self.env.dram_monitor.writes)

    def unpack(self, value):
        return {name: value >> shift & mask for name, shift, mask in self.fields}

    def arm(self, part, split, cpu_mask, acc_mask, ratio=KEEP):
        """Modes programmed for the next frame start; ratio is (thr_low, thr_high, interval), None
        for a disabled controller, or KEEP when the ratio registers are left as they are."""
        self.armed[part] = FrameSettings(split, cpu_mask, acc_mask, ratio)

    def error(self, text):
        self.env.errors.append("cycle %d: %s" % (self.env.cycle, text))

    def predict_writes(self, chan, dsecs):
        for dsec in dsecs:
            self.writes[(chan, dsec)] += 1

    # lookups and walk steps, index c for channel c, the slice c % 2 of partition c // 2
    def walk_step(self, chan, index, way):
        """A walk step of a slice on its own set index."""
        self.steps += 1
        part, slice = divmod(chan, SLICES)
        self.predict_writes(chan, self.caches[part].walk_step(slice * self.build.slice_sets + index, way))

    def lookup(self, chan, req, cycle, class_ways):
        part, slice = divmod(chan, SLICES)
        cache = self.caches[part]
        dsec = req["dsec"]
        accel = bool(req["accel"])
        expected = self.timelines[part].class_ways(accel)
        if class_ways != expected:
            self.error("channel %d lookup of sector 0x%x allocates in %s ways 0x%04x, the model gives 0x%04x"
                       % (chan, dsec, "accelerator" if accel else "cpu", class_ways, expected))
        if req["part"] != part or req["slice"] != slice:
            self.error("channel %d looks up sector 0x%x of partition %d slice %d" % (chan, dsec, req["part"], req["slice"]))
        result = cache.lookup(dsec, req["kind"], bool(req["alloc"]), accel, expected, slice=slice)
        self.lookups += 1
        self.trace.append((cycle, chan, dsec, result.outcome))
        joined = self.entries[chan].lookup(result)
        if joined is None:
            self.error("channel %d lookup of sector 0x%x (%s) passed the non-allocating miss entry of its line"
                       % (chan, dsec, result.outcome))
        elif joined:
            self.joined += 1
            if result.kind != READ:
                self.absorbed[(chan, dsec)] += 1
        if result.fetch:
            self.reads[(chan, dsec)] += 1
        if result.dram_write:
            self.writes[(chan, dsec)] += 1
        self.predict_writes(chan, result.writebacks)

    def leave_compare(self, chan, cycle):
        tag = self.tags[chan]
        if int(tag.c_walk.value):
            if not self.entered[chan]:
                self.error("channel %d: a walk step leaves the compare stage without having entered" % chan)
                return
            index, way = self.entered[chan].popleft()
            shown = int(tag.c_line.value) % self.build.slice_sets, int(tag.c_walk_way.value)
            if shown != (index, way):
                self.error("channel %d: walk step of set %d way %d entered, set %d way %d acts"
                           % ((chan, index, way) + shown))
            self.walk_step(chan, index, way)
            return
        if not self.arrivals[chan]:
            self.error("channel %d: a lookup leaves the compare stage without a request" % chan)
            return
        req = self.arrivals[chan].popleft()
        shown = self.unpack(int(tag.c_req.value))
        if any(shown[name] != req[name] for name in ("dsec", "kind", "alloc", "accel")):
            self.error("channel %d: request %s entered, %s looked up" % (chan, req, shown))
        walk = self.walk_units[chan]
        ways = int((walk.acc_ways if req["accel"] else walk.cpu_ways).value)
        self.lookup(chan, req, cycle, ways)

    async def _run(self):
        dut = self.env.dut
        in_reset = False
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            if not int(dut.rst_n.value):
                in_reset = True
                continue
            if in_reset:
                in_reset = False
                self.reset_state()
            if int(dut.frame_start.value):
                for part, timeline in enumerate(self.timelines):
                    timeline.frame_start(cycle, self.armed.get(part))
                self.armed = {}
            for part in range(self.build.parts):
                chans = range(part * SLICES, (part + 1) * SLICES)
                for chan in chans:
                    tag = self.tags[chan]
                    if int(tag.c_valid.value) and int(tag.c_advance.value):
                        self.leave_compare(chan, cycle)
                timeline = self.timelines[part]
                timeline.end_cycle(cycle, done=bool(int(self.done[part].value)),
                                   busy=int(self.handover[part].value))
                for problem in self.caches[part].problems:
                    self.error("partition %d tag model: %s" % (part, problem))
                self.caches[part].problems.clear()
                for chan in chans:
                    tag = self.tags[chan]
                    if int(tag.walk_valid.value) and int(tag.walk_ready.value):
                        index = int(tag.walk_set.value) % self.build.slice_sets
                        self.entered[chan].append((index, int(tag.walk_way.value)))
                    lane = self.lanes[chan]
                    if int(lane.valid.value) and int(lane.ready.value):
                        self.arrivals[chan].append(self.unpack(int(lane.req.value)))
                    self.follow_entries(chan)

    def follow_entries(self, chan):
        unit, mshr = self.cache_units[chan], self.mshrs[chan]
        entries = self.entries[chan]
        if int(unit.w_open.value) and not int(unit.w_open_way.value):
            index, line = int(unit.w_entry.value), int(unit.w_line.value)
            if not entries.opened(index, line):
                self.error("channel %d: the MSHR opens entry %d for line 0x%x without a way, the model opens %s"
                           % (chan, index, line, [hex(x) for x in entries.opening] or "none"))
        if int(mshr.s2_fire.value) and int(mshr.s2_last.value):
            entries.retire(int(mshr.s2_entry.value))

    async def check(self):
        """Wait until the DRAM pins are quiet, then compare the commands since the last check with the
        prediction (see sector_count_errors). Every sector predicted or seen at the pins is compared,
        and the model's problems are reported."""
        seen = self.env.dram_monitor
        start = self.env.cycle
        last = len(seen.log)
        quiet_since = self.env.cycle
        while self.env.cycle - quiet_since < self.QUIET and self.env.cycle - start < 20 * self.QUIET:
            await RisingEdge(self.env.dut.clk)
            if len(seen.log) != last:
                last, quiet_since = len(seen.log), self.env.cycle
        reads = seen.reads - self.seen_reads
        writes = seen.writes - self.seen_writes
        self.seen_reads, self.seen_writes = Counter(seen.reads), Counter(seen.writes)
        errors = []
        if seen.unknown_rows:
            errors.append("%d column commands to a bank with no row open" % seen.unknown_rows)
        if any(self.arrivals) or any(self.entered):
            errors.append("requests or walk steps still in the tag pipeline at a quiet point: %s, %s"
                          % ([len(q) for q in self.arrivals], [len(q) for q in self.entered]))
        errors += sector_count_errors(self.reads, reads, self.writes, writes)
        self.compared += len(set(self.writes) | set(writes)) + len(set(self.reads) | set(reads))
        self.reads.clear()
        self.writes.clear()
        for error in errors:
            self.env.errors.append("cycle %d: %s" % (self.env.cycle, error))
        for cache in self.caches:
            for problem in cache.problems:
                self.env.errors.append("partition %d tag model: %s" % (cache.part, problem))
            cache.problems.clear()

    def pending(self):
        """Sector counts (a sector read, or written) predicted or seen at the pins since the last check."""
        seen = self.env.dram_monitor
        reads = set(seen.reads - self.seen_reads) | set(self.reads)
        writes = set(seen.writes - self.seen_writes) | set(self.writes)
        return len(reads) + len(writes)

    def report(self, log):
        """Logs the compared share in one parseable line and returns it in percent. Sector counts
        of commands after the last check, or dropped by a reset before one, count as not compared."""
        total = self.compared + self.dropped + self.pending()
        share = 100.0 * self.compared / total if total else 0.0
        walks = self.walks + sum(len(timeline.begun) for timeline in self.timelines)
        log.info("lookup monitor: %d lookups checked against the model's class ways, %d walk steps, %d walks "
                 "begun, compared %d of %d DRAM-space sector counts (%.1f%%), writes exact, %d lookups joined "
                 "a non-allocating miss entry holding their sector",
                 self.lookups, self.steps, walks, self.compared, total, share, self.joined)
        return share


class GlgEnv:
    def __init__(self, dut, seed=1, full=None):
        self.dut = dut
        if full is None:
            full = hasattr(dut, "s4_axi_awvalid")
        self.build = FULL if full else REDUCED
        wanted = os.environ.get("BUILD_KIND")
        if wanted and wanted != self.build.name:
            raise TestFailure("simulating the %s build, %s was asked for" % (self.build.name, wanted))
        self.seed = seed
        self.rng = random.Random(seed)
        self.model = GlgModel(self.build)
        self.errors = []
        self.progress = 0
        self.cycle = 0
        self.ports = []
        self.apb = None
        self.armed = {}
        self.dram_monitor = None
        self.lookup_monitor = None
        self.time_offset = 0

    async def start(self, reset_cycles=8):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self._count_cycles())
        dut.rst_n.value = 0
        dut.chirp_start.value = 0
        dut.frame_start.value = 0
        dut.time_now.value = 0
        dut.dram_bd_op.value = 0
        dut.dram_bd_dsec.value = 0
        dut.dram_bd_data.value = 0
        dut.dram_bd_poison.value = 0
        dut.dram_bd_halves.value = 0
        dut.dram_bd_clear.value = 0
        self.apb = ApbMaster(dut, dut.clk)
        self.ports = [AxiPort(self, p) for p in range(self.build.ports)]
        if hasattr(dut, "dram_col_valid"):
            self.dram_monitor = DramMonitor(self)
        await self.reset(reset_cycles)

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.dut.time_now.value = self.cycle + self.time_offset

    def monitor_lookups(self):
        if NETLIST:
            self.dut._log.info("lookup monitor off: the netlist keeps no tag pipeline signals")
            return None
        self.lookup_monitor = LookupMonitor(self)
        return self.lookup_monitor

    async def check_lookups(self):
        """Compare the DRAM commands since the last check with the lookup monitor's prediction and
        fail unless every DRAM-space sector was compared."""
        monitor = self.lookup_monitor
        await monitor.check()
        self.check()
        share = monitor.report(self.dut._log)
        if not monitor.lookups or share < 100.0:
            raise TestFailure("the lookup monitor compared %.1f%% of the DRAM-space sector counts after %d lookups"
                              % (share, monitor.lookups))

    def assert_reset(self):
        self.dut.rst_n.value = 0
        for p in self.ports:
            p.flush()
        self.model.reset()
        self.armed = {}
        if self.dram_monitor is not None:
            self.dram_monitor.reset()

    def release_reset(self):
        """Release rst_n after the coming edge; beats from then on are checked again."""
        self.dut.rst_n.value = 1
        for p in self.ports:
            p.in_reset = False

    async def reset(self, cycles=8):
        self.assert_reset()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.release_reset()
        await RisingEdge(self.dut.clk)

    async def wait_init(self, limit=None):
        """Wait for STATUS.INIT_DONE through APB."""
        limit = limit or 4 * self.build.rows + 1000
        start = self.cycle
        while self.cycle - start < limit:
            status = await self.apb.read_ok(0x008)
            if status & 1:
                return
            for _ in range(32):
                await RisingEdge(self.dut.clk)
        raise TestFailure("INIT_DONE not set within %d cycles" % limit)

    def set_backpressure(self, valid_gap=0.2, ready_low=0.2):
        for p in self.ports:
            p.set_backpressure(valid_gap, ready_low)

    def reseed(self, seed):
        """Stimulus and backpressure of a new seed, with each port's backpressure levels kept."""
        self.seed = seed
        self.rng.seed(seed)
        for p in self.ports:
            p.backpressure_sets = 0
            p.set_backpressure(*p.backpressure)

    def stream_rng(self, *names):
        """A generator seeded from the test's seed, for draws made concurrently with other stimulus or
        a number of times that the design's timing sets. Sharing env.rng with them would let a change
        of timing change the traffic of a seed."""
        return derived_rng(self.seed, *names)

    async def requests_accepted(self, ports=None, limit=20000):
        """Wait until every address and write beat queued on the given ports has been handed over."""
        ports = self.ports if ports is None else ports
        start = self.cycle
        while not all(p.aw.idle() and p.w.idle() and p.ar.idle() for p in ports):
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                raise TestFailure("requests not accepted within %d cycles" % limit)

    async def pulse(self, name):
        """One-cycle pulse of chirp_start or frame_start; returns (cycle, time_now) seen by the block."""
        await RisingEdge(self.dut.clk)
        signal = getattr(self.dut, name)
        signal.value = 1
        await ReadOnly()
        seen = self.cycle, int(self.dut.time_now.value)
        await RisingEdge(self.dut.clk)
        signal.value = 0
        return seen

    async def clocks(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def drain(self, stall_limit=4000):
        """Wait until every port is idle; fail when nothing completes for stall_limit cycles."""
        last_progress, last_cycle = self.progress, self.cycle
        while any(p.outstanding for p in self.ports):
            await RisingEdge(self.dut.clk)
            if self.progress != last_progress:
                last_progress, last_cycle = self.progress, self.cycle
            elif self.cycle - last_cycle > stall_limit:
                busy = ["port %d: %d" % (p.index, p.outstanding) for p in self.ports if p.outstanding]
                raise TestFailure("no progress for %d cycles, outstanding %s" % (stall_limit, ", ".join(busy)))
        self.check()

    async def wait_txn(self, txn, stall_limit=4000):
        last_progress, last_cycle = self.progress, self.cycle
        while not txn.done.is_set():
            await RisingEdge(self.dut.clk)
            if self.progress != last_progress:
                last_progress, last_cycle = self.progress, self.cycle
            elif self.cycle - last_cycle > stall_limit:
                raise TestFailure("transaction at 0x%x made no progress for %d cycles" % (txn.addr, stall_limit))
        return txn

    def check(self):
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise TestFailure("%d errors:\n%s" % (len(self.errors), shown))

    # run-time modes
    async def frame_start(self, settle=32):
        """One frame start pulse; the caller has armed the sets it wants applied."""
        await RisingEdge(self.dut.clk)
        self.dut.frame_start.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.frame_start.value = 0
        for part, (split, cpu_mask, acc_mask) in self.armed.items():
            self.model.frame_start(part, split, cpu_mask, acc_mask)
        self.armed = {}
        await self.clocks(settle)

    async def set_cache_mode(self, part, split, cpu_mask, acc_mask):
        """Program and arm the split and way masks of a partition (applied at the next frame start)."""
        base = 0x2000 + 0x800 * part
        await self.apb.write_ok(base + 0x000, split)
        await self.apb.write_ok(base + 0x024, cpu_mask | acc_mask << 16)
        await self.apb.write_ok(0x00C, 1 << part)
        self.armed[part] = (split, cpu_mask, acc_mask)
        if self.lookup_monitor is not None:
            self.lookup_monitor.arm(part, split, cpu_mask, acc_mask)

    # dram channel registers, index c for channel c (slice c % 2 of partition c // 2)
    async def set_channel_enable(self, chan, enable):
        """CTRL.ENABLE of a channel. A disabled channel holds every request that needs it."""
        await self.apb.write_ok(chan_reg(chan), int(bool(enable)))

    async def read_channel_block(self, chan):
        """CTRL and TIMING0 to TIMING5 of a channel."""
        return [await self.apb.read_ok(chan_reg(chan, 4 * n)) for n in range(len(CHAN_RESET_WORDS))]

    async def write_channel_timing(self, chan, words):
        """TIMING0 to TIMING5 of a channel, written with the channel disabled and enabled again. The
        channel's DRAM model in the testbench must be given the same set."""
        await self.set_channel_enable(chan, False)
        for n, word in enumerate(words):
            await self.apb.write_ok(chan_reg(chan, 4 + 4 * n), word)
        await self.set_channel_enable(chan, True)

    # dram device backdoor, one channel at a time
    def _bd_set(self, name, chan, value, width):
        sig = getattr(self.dut, name)
        mask = ((1 << width) - 1) << (width * chan)
        sig.value = int(sig.value) & ~mask | (value << (width * chan)) & mask

    async def dram_peek(self, chan, dsec):
        """(data, poison, error) held by the DRAM model of a channel, poison and error with bit h
        for half h."""
        b = self.build
        self._bd_set("dram_bd_dsec", chan, dsec, b.dsec_bits)
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        data = int(self.dut.dram_bd_rdata.value) >> (256 * chan) & ((1 << 256) - 1)
        poison = int(self.dut.dram_bd_rpoison.value) >> (2 * chan) & 3
        error = int(self.dut.dram_bd_rerr.value) >> (2 * chan) & 3
        await RisingEdge(self.dut.clk)
        return data, poison, error

    async def dram_backdoor(self, chan, dsec, op, data=0, poison=0, halves=3):
        """op 1 writes data and poison, 2 sets a read error on the halves given, 3 clears it; the
        model follows. poison and halves have bit h for half h."""
        b = self.build
        await RisingEdge(self.dut.clk)
        self._bd_set("dram_bd_dsec", chan, dsec, b.dsec_bits)
        self._bd_set("dram_bd_data", chan, data, 256)
        self._bd_set("dram_bd_poison", chan, poison, 2)
        self._bd_set("dram_bd_halves", chan, halves, 2)
        self._bd_set("dram_bd_op", chan, op, 2)
        await RisingEdge(self.dut.clk)
        self._bd_set("dram_bd_op", chan, 0, 2)
        self.model.dram_backdoor(chan, dsec, op, data, poison, halves)

    async def check_dram_contents(self):
        """Every DRAM sector the model knows must be held by the DRAM device as the model says."""
        wrong = []
        for (chan, dsec), d in sorted(self.model.dram.items()):
            if not d.known:
                continue
            data, poison, error = await self.dram_peek(chan, dsec)
            expect = int.from_bytes(d.data, "little")
            clean = 0
            for h in range(2):
                if not d.poison >> h & 1:
                    clean |= ((1 << 128) - 1) << (128 * h)
            if poison != d.poison or error != d.error or (data ^ expect) & clean:
                wrong.append("channel %d sector 0x%x: data 0x%064x poison %d error %d, expected 0x%064x poison %d error %d"
                             % (chan, dsec, data, poison, error, expect, d.poison, d.error))
        if wrong:
            raise TestFailure("%d DRAM sectors differ from the model:\n%s" % (len(wrong), "\n".join(wrong[:10])))

    async def check_dram_model(self):
        await ReadOnly()
        violations = [int(self.dut.dram_violations.value) >> (32 * c) & 0xFFFFFFFF for c in range(self.build.chans)]
        await Timer(1, unit="ns")
        if any(violations):
            raise TestFailure("DRAM model timing violations per channel: %s" % violations)
