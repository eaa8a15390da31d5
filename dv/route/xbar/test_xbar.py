import os
import random
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from pkg_layout import SAFE_TEST_FIELDS, pack, pack_array
from route_common import build, start

QUADS = 4
SLICES = 2
ID_BITS = 32
# request identity in the dsec and row fields, which reads carry as well
REQ_ID_LSB = 256 + 32
REQ_ID_BITS = 24
REQ_READ = 0
WRITE_KINDS = (1, 2)

# self-test mode, and the crossbar's lockstep groups with the bit of each in xbar_error
TEST_COMPARE = 0
XBAR_GROUPS = {"xreq": 4, "xrrsp": 5, "xwrsp": 6}
# cycles from the test input, or from a wrong main pointer, to xbar_error
TEST_TO_ERROR = 3
MAIN_TO_ERROR = 4

# compared vector widths of the crossbar groups, from the interface specification
BUILD_NAME = os.environ.get("GLG_BUILD", "reduced")
VECTOR_WIDTHS = {
    "reduced": {"xreq": 192, "xrrsp": 96, "xwrsp": 96},
    "full": {"xreq": 1152, "xrrsp": 576, "xwrsp": 576},
}


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(value, lsb, width, x):
    mask = ((1 << width) - 1) << lsb
    return (value & ~mask) | ((x << lsb) & mask)


class Layout:
    """Bit positions of the package structs for this build."""

    def __init__(self, b):
        dsec_w = b.dram_chan_log2 - 5
        self.row_w = b.row_w
        # sreq_t, least significant field first
        lsb = 256 + 32 + dsec_w + b.row_w
        self.req_quad = lsb
        self.req_slice = lsb + 2
        self.req_part = lsb + 3
        self.req_dram = lsb + 7
        self.req_kind = lsb + 13
        self.req_port = lsb + 21
        self.req_internal = lsb + 25
        self.req_w = lsb + 2 + 1 + 2 + 1 + 1 + 1 + 1 + 4 + 2 + 6 + 4 + 1 + 8
        self.rrsp_port = 256 + 2 + 1 + 6
        self.rrsp_w = self.rrsp_port + 4
        self.wrsp_port = 64 + 1 + 6
        self.wrsp_w = self.wrsp_port + 4
        self.rsv_req_w = 256 + 8 + b.row_w + 4 + 1
        self.rsv_rsp_port = 256 + 1
        self.rsv_rsp_w = self.rsv_rsp_port + 4
        self.grant_w = 4 * 4 + 4


def split(value, count, width):
    return [field(value, i * width, width) for i in range(count)]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.b = build()
        self.rng = random.Random(seed)
        self.lay = Layout(self.b)
        assert int(dut.num_ports.value) == self.b.ports
        assert int(dut.num_parts.value) == self.b.parts
        self.ports = self.b.ports
        self.parts = self.b.parts
        # read stream of port p at 2p, write stream at 2p + 1
        self.streams = 2 * self.ports
        # quadrant lanes first, then the DRAM-space lane of channel c, which is slice
        # c % 2 of partition c // 2
        self.sp_lanes = self.parts * QUADS
        self.chans = SLICES * self.parts
        self.lanes = self.sp_lanes + self.chans
        self.next_id = 1
        self.cycle = 0
        self.clear()
        self.stats = defaultdict(int)
        self.delivered = defaultdict(int)
        # comparator flags expected by cycle during the self-test
        self.probe_due = {}
        # response arbiters whose grants are logged
        self.watch = []
        self.grant_log = []
        # traffic knobs
        self.req_rate = 0.7
        self.lane_ready_rate = 0.7
        self.lane_rate = None
        self.rsp_rate = 0.5
        self.rsv_rate = 0.5
        self.target = None
        self.rsp_target = None
        self.issue = True
        # expected xbar_error by cycle, zero elsewhere, unless the check is off
        self.error_due = {}
        self.error_check = True
        # read holds driven in this cycle, bit c x ports + p for the read stream of port p in channel c
        self.rd_hold = 0

    def clear(self):
        n = self.lanes
        self.head = [None] * self.streams
        self.expect_lane = defaultdict(deque)
        self.rrsp_src = [deque() for _ in range(n)]
        self.wrsp_src = [deque() for _ in range(n)]
        self.rrsp_due = defaultdict(lambda: [deque() for _ in range(n)])
        self.wrsp_due = defaultdict(lambda: [deque() for _ in range(n)])
        self.rsv_lane_due = {}
        self.rsv_ret_due = [{}, {}]
        self.grant_due = None
        self.accepted = defaultdict(int)
        self.taken = defaultdict(int)
        # accepted requests of each stream not yet loaded into a lane register, oldest first
        self.waiting = [deque() for _ in range(self.streams)]
        self.lane_shown = [None] * n
        self.lane_kept = [None] * n
        self.hold_prev = 0
        # reads seen waiting at the head of their stream under a hold, until loaded into their lane
        self.held_reads = set()

    def new_id(self):
        self.next_id += 1
        return self.next_id

    def lane_of(self, req):
        lay = self.lay
        part = field(req, lay.req_part, 2)
        if field(req, lay.req_dram, 1):
            return self.sp_lanes + SLICES * part + field(req, lay.req_slice, 1)
        return part * QUADS + field(req, lay.req_quad, 2)

    def new_request(self, stream):
        lay, rng = self.lay, self.rng
        req = rng.getrandbits(lay.req_w)
        req = put(req, lay.req_port, 4, stream // 2)
        req = put(req, lay.req_internal, 1, 0)
        req = put(req, lay.req_kind, 2, REQ_READ if stream % 2 == 0 else rng.choice(WRITE_KINDS))
        if self.target is not None:
            lane = self.target(stream)
        else:
            lane = rng.randrange(self.lanes)
        if lane >= self.sp_lanes:
            chan = lane - self.sp_lanes
            req = put(req, lay.req_dram, 1, 1)
            req = put(req, lay.req_part, 2, chan // SLICES)
            req = put(req, lay.req_slice, 1, chan % SLICES)
        else:
            req = put(req, lay.req_dram, 1, 0)
            req = put(req, lay.req_part, 2, lane // QUADS)
            req = put(req, lay.req_slice, 1, 0)
            req = put(req, lay.req_quad, 2, lane % QUADS)
        if stream % 2 == 0:
            # a port sends reads with zero strobes and data
            req = put(req, 0, 256 + 32, 0)
        req = put(req, REQ_ID_LSB, REQ_ID_BITS, self.new_id())
        assert self.lane_of(req) == lane
        return req

    def new_response(self, port_lsb, width, port=None):
        value = self.rng.getrandbits(width)
        if port is None:
            port = self.rng.randrange(self.ports)
        value = put(value, port_lsb, 4, port)
        return put(value, 0, ID_BITS, self.new_id()), port

    def read(self, name, count, width):
        return split(int(getattr(self.dut, name).value), count, width)

    def check_outputs(self):
        """Outputs of this cycle against what earlier cycles put in."""
        lay, dut = self.lay, self.dut
        # response crossbars: each port gets the oldest popped response of some source
        for name, width, due in (("rrsp", lay.rrsp_w, self.rrsp_due), ("wrsp", lay.wrsp_w, self.wrsp_due)):
            valid = int(getattr(dut, name + "_valid").value)
            data = self.read(name, self.ports, width)
            for p in range(self.ports):
                if not (valid >> p) & 1:
                    continue
                match = [s for s, q in enumerate(due[p]) if q and q[0] == data[p]]
                assert match, f"cycle {self.cycle}: port {p} {name} {data[p]} is no source's oldest for it"
                due[p][match[0]].popleft()
                self.stats[name] += 1
                self.delivered[(name, match[0], p)] += 1
        # reserved lanes: one register stage
        valid = int(dut.rsv_lane_valid.value)
        data = self.read("rsv_lane_req", self.sp_lanes, lay.rsv_req_w)
        for lane in range(self.sp_lanes):
            want = self.rsv_lane_due.get(lane)
            got = data[lane] if (valid >> lane) & 1 else None
            assert got == want, f"cycle {self.cycle}: reserved lane {lane} {got} expected {want}"
            self.stats["rsv_req"] += want is not None
        # reserved returns: two register stages
        due = self.rsv_ret_due.pop(0)
        self.rsv_ret_due.append({})
        valid = int(dut.rsv_ret_valid.value)
        data = self.read("rsv_ret", self.ports, lay.rsv_rsp_w)
        for p in range(self.ports):
            want = due.get(p)
            got = data[p] if (valid >> p) & 1 else None
            assert got == want, f"cycle {self.cycle}: reserved return port {p} {got} expected {want}"
            self.stats["rsv_ret"] += want is not None
        # grant broadcast: one register stage
        grant = (int(dut.port_grant.value), int(dut.port_owns.value))
        if self.grant_due is not None:
            assert grant == self.grant_due, f"cycle {self.cycle}: grant broadcast"
        else:
            assert grant == (0, 0)

    def take_lanes(self):
        """Drive lane ready and score what the lanes hand over this cycle."""
        dut = self.dut
        ready = 0
        for lane in range(self.lanes):
            rate = self.lane_ready_rate if self.lane_rate is None else self.lane_rate(lane)
            if self.rng.random() < rate:
                ready |= 1 << lane
        dut.sp_ready.value = ready & ((1 << self.sp_lanes) - 1)
        dut.dram_ready.value = ready >> self.sp_lanes
        valid = int(dut.sp_valid.value) | (int(dut.dram_valid.value) << self.sp_lanes)
        data = self.read("sp_req", self.sp_lanes, self.lay.req_w) + self.read("dram_req", self.chans, self.lay.req_w)
        for lane in range(self.lanes):
            if (valid >> lane) & 1 and (ready >> lane) & 1:
                req = data[lane]
                ident = field(req, REQ_ID_LSB, REQ_ID_BITS)
                stream = self.id_stream[ident]
                queue = self.expect_lane[(stream, lane)]
                assert queue, f"cycle {self.cycle}: lane {lane} got request {ident:#x} of stream {stream} twice or wrongly"
                want = queue.popleft()
                assert req == want, f"cycle {self.cycle}: lane {lane} request {ident:#x} out of order or changed"
                self.stats["req"] += 1
                self.taken[(stream, lane)] += 1
        self.lane_kept = [self.lane_shown[lane] if not (ready >> lane) & 1 else None for lane in range(self.lanes)]

    def drive_ports(self):
        dut = self.dut
        ready = 0
        for d, name in enumerate(("rd", "wr")):
            word = int(getattr(dut, name + "_req_ready").value)
            for p in range(self.ports):
                ready |= ((word >> p) & 1) << (2 * p + d)
        valid = 0
        for s in range(self.streams):
            if self.head[s] is None and self.issue and self.rng.random() < self.req_rate:
                self.head[s] = self.new_request(s)
                self.id_stream[field(self.head[s], REQ_ID_LSB, REQ_ID_BITS)] = s
            if self.head[s] is not None:
                valid |= 1 << s
        for d, name in enumerate(("rd", "wr")):
            heads = self.head[d::2]
            getattr(dut, name + "_req_valid").value = sum(
                ((valid >> (2 * p + d)) & 1) << p for p in range(self.ports))
            getattr(dut, name + "_req").value = pack_array([h or 0 for h in heads], self.lay.req_w)
        for s in range(self.streams):
            if (valid >> s) & 1 and (ready >> s) & 1:
                req = self.head[s]
                self.expect_lane[(s, self.lane_of(req))].append(req)
                self.waiting[s].append((field(req, REQ_ID_LSB, REQ_ID_BITS), self.lane_of(req)))
                self.accepted[s] += 1
                self.head[s] = None

    def drive_sources(self):
        dut, lay, n = self.dut, self.lay, self.lanes
        for name, srcs, lsb, width in (("rrsp", self.rrsp_src, lay.rrsp_port, lay.rrsp_w),
                                       ("wrsp", self.wrsp_src, lay.wrsp_port, lay.wrsp_w)):
            valid, data = 0, []
            for s in range(n):
                port = self.rsp_target(s) if self.rsp_target else None
                if self.rsp_target and port is None:
                    data.append(0)
                    continue
                if not srcs[s] and self.issue and self.rng.random() < self.rsp_rate:
                    srcs[s].append(self.new_response(lsb, width, port))
                if srcs[s]:
                    valid |= 1 << s
                data.append(srcs[s][0][0] if srcs[s] else 0)
            getattr(dut, f"sp_{name}_valid").value = valid & ((1 << self.sp_lanes) - 1)
            getattr(dut, f"sp_{name}").value = pack_array(data[: self.sp_lanes], width)
            getattr(dut, f"dram_{name}_valid").value = valid >> self.sp_lanes
            getattr(dut, f"dram_{name}").value = pack_array(data[self.sp_lanes:], width)

    def pop_sources(self):
        """After the inputs settle, see which sources the crossbar popped."""
        dut = self.dut
        for name, srcs, due in (("rrsp", self.rrsp_src, self.rrsp_due), ("wrsp", self.wrsp_src, self.wrsp_due)):
            ready = int(getattr(dut, f"sp_{name}_ready").value)
            ready |= int(getattr(dut, f"dram_{name}_ready").value) << self.sp_lanes
            for s in range(self.lanes):
                if (ready >> s) & 1:
                    assert srcs[s], f"cycle {self.cycle}: {name} source {s} popped while empty"
                    value, port = srcs[s].popleft()
                    due[port][s].append(value)

    def drive_reserved(self):
        dut, lay, rng = self.dut, self.lay, self.rng
        free = list(range(self.sp_lanes))
        rng.shuffle(free)
        self.rsv_lane_due = {}
        fields = {}
        for kind in ("rd", "wr"):
            valid, part, quad, reqs = 0, 0, 0, []
            for p in range(self.ports):
                req = 0
                if free and self.issue and rng.random() < self.rsv_rate:
                    lane = free.pop()
                    req = put(rng.getrandbits(lay.rsv_req_w), 0, ID_BITS, self.new_id())
                    # a reserved read has no write flag, granule mask or data
                    write = int(kind == "wr")
                    req = put(req, 0, 256 + 8, 0) if not write else req
                    req = put(req, lay.rsv_req_w - 1, 1, write)
                    valid |= 1 << p
                    part |= (lane // QUADS) << (2 * p)
                    quad |= (lane % QUADS) << (2 * p)
                    self.rsv_lane_due[lane] = req
                reqs.append(req)
            fields[kind] = (valid, part, quad, reqs)
        for kind, (valid, part, quad, reqs) in fields.items():
            getattr(dut, f"rsv_{kind}_valid").value = valid
            getattr(dut, f"rsv_{kind}_part").value = part
            getattr(dut, f"rsv_{kind}_quad").value = quad
            getattr(dut, f"rsv_{kind}_req").value = pack_array(reqs, lay.rsv_req_w)
        # returns from the quadrants, at most one per port
        ports = list(range(self.ports))
        rng.shuffle(ports)
        valid, data = 0, []
        for lane in range(self.sp_lanes):
            value = 0
            if ports and self.issue and rng.random() < self.rsv_rate:
                port = ports.pop()
                value = put(rng.getrandbits(lay.rsv_rsp_w), lay.rsv_rsp_port, 4, port)
                value = put(value, 0, ID_BITS, self.new_id())
                valid |= 1 << lane
                self.rsv_ret_due[1][port] = value
            data.append(value)
        dut.rsv_rsp_valid.value = valid
        dut.rsv_rsp.value = pack_array(data, lay.rsv_rsp_w)
        # grants
        grant = rng.getrandbits(lay.grant_w * self.parts)
        owns = rng.getrandbits(self.ports * self.parts)
        dut.part_grant.value = grant
        dut.part_owns.value = owns
        self.grant_due = (grant, owns)

    def group_width(self, group):
        """Compared bits of a crossbar group: grant and pointer of each round-robin arbiter."""
        if group == XBAR_GROUPS["xreq"]:
            return self.parts * (QUADS + SLICES) * 2 * self.streams
        return self.ports * 2 * self.lanes

    def held(self, word, chan, port):
        return (word >> (chan * self.ports + port)) & 1

    def check_grants(self):
        """Requests loaded into a lane register at the last edge, against their stream's order and the read holds."""
        dut = self.dut
        # a lane register loads at the edge that ends its grant's cycle, so a request first shown in
        # cycle t was granted in cycle t - 1 and under the hold of that cycle
        valid = int(dut.sp_valid.value) | (int(dut.dram_valid.value) << self.sp_lanes)
        data = self.read("sp_req", self.sp_lanes, self.lay.req_w) + self.read("dram_req", self.chans, self.lay.req_w)
        for lane in range(self.lanes):
            ident = field(data[lane], REQ_ID_LSB, REQ_ID_BITS) if (valid >> lane) & 1 else None
            self.lane_shown[lane] = ident
            if ident is None or ident == self.lane_kept[lane]:
                continue
            stream = self.id_stream.get(ident)
            assert stream is not None, f"cycle {self.cycle}: lane {lane} shows request {ident:#x} that no port sent"
            waiting = self.waiting[stream]
            assert waiting and waiting[0] == (ident, lane), \
                f"cycle {self.cycle}: lane {lane} loaded request {ident:#x} of stream {stream} twice or out of order"
            waiting.popleft()
            if stream % 2 == 0 and lane >= self.sp_lanes:
                chan, port = lane - self.sp_lanes, stream // 2
                assert not self.held(self.hold_prev, chan, port), \
                    f"cycle {self.cycle - 1}: read {ident:#x} of port {port} granted into channel {chan} while held"
                self.held_reads.discard(ident)

        # heads that the hold of this cycle keeps out of their lane
        for port in range(self.ports):
            if not self.waiting[2 * port]:
                continue
            ident, lane = self.waiting[2 * port][0]
            if lane >= self.sp_lanes and self.held(self.rd_hold, lane - self.sp_lanes, port):
                self.stats["held_cycles"] += 1
                if ident not in self.held_reads:
                    self.held_reads.add(ident)
                    self.stats["held_reads"] += 1

    def check_error(self):
        if self.error_check:
            got = int(self.dut.xbar_error.value)
            want = self.error_due.pop(self.cycle, 0)
            assert got == want, f"cycle {self.cycle}: xbar_error {got:#x} expected {want:#x}"

    def comparators(self, group):
        """Lockstep wrappers of a group in comparator order."""
        dut = self.dut.u_dut
        if group == XBAR_GROUPS["xreq"]:
            return [dut.u_req.g_part[k].u_part.g_lane[lane].u_lock
                    for k in range(self.parts) for lane in range(QUADS + SLICES)]
        network = dut.u_rrsp if group == XBAR_GROUPS["xrrsp"] else dut.u_wrsp
        return [network.g_port[p].u_lock for p in range(self.ports)]

    def check_probes(self):
        """Flip and mismatch of every comparator of a group against the self-test index."""
        due = self.probe_due.pop(self.cycle, None)
        if due is None:
            return
        kind, group, index, width = due
        for i, lock in enumerate(self.comparators(group)):
            hit = index // width == i
            if kind == "flip":
                want = 1 << (index % width) if hit else 0
                got = int(lock.u_cmp.flip.value)
            else:
                want = int(hit)
                got = int(lock.mismatch.value)
            assert got == want, f"cycle {self.cycle}: index {index} comparator {i} {kind} {got:#x} expected {want:#x}"

    async def step(self):
        self.check_error()
        self.check_probes()
        self.check_outputs()
        self.check_grants()
        self.take_lanes()
        self.dut.dram_rd_hold.value = self.rd_hold
        self.hold_prev = self.rd_hold
        self.drive_ports()
        self.drive_sources()
        self.drive_reserved()
        await ReadOnly()
        self.pop_sources()
        for name, p, lock in self.watch:
            grant = int(lock.gnt.value)
            if grant:
                self.grant_log.append((name, p, grant))
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    def outstanding(self):
        return (sum(len(q) for q in self.expect_lane.values()) + sum(h is not None for h in self.head)
                + sum(len(q) for q in self.rrsp_src) + sum(len(q) for q in self.wrsp_src)
                + sum(len(q) for due in (self.rrsp_due, self.wrsp_due) for lists in due.values() for q in lists))

    async def drain(self, limit=2000):
        self.issue = False
        self.lane_ready_rate = 1.0
        self.lane_rate = None
        for _ in range(limit):
            await self.step()
            if self.outstanding() == 0:
                break
        for _ in range(4):
            await self.step()
        assert self.outstanding() == 0, f"{self.outstanding()} requests or responses never delivered"


async def setup(dut, seed):
    bench = Bench(dut, seed)
    bench.id_stream = {}
    dut.rd_req_valid.value = 0
    dut.wr_req_valid.value = 0
    dut.sp_ready.value = 0
    dut.dram_ready.value = 0
    dut.safety_test.value = 0
    dut.dram_rd_hold.value = 0
    for name in ("sp_rrsp_valid", "sp_wrsp_valid", "dram_rrsp_valid", "dram_wrsp_valid",
                 "rsv_rd_valid", "rsv_wr_valid", "rsv_rsp_valid", "part_grant", "part_owns"):
        getattr(dut, name).value = 0
    await start(dut)
    return bench


@cocotb.test()
async def random_traffic(dut):
    """All ports to all lanes under random lane backpressure, in light and heavy phases."""
    bench = await setup(dut, 31)
    for ready_rate, req_rate, cycles in ((0.9, 0.9, 1500), (0.2, 0.9, 1500), (0.6, 0.5, 1500),
                                         (0.0, 1.0, 100), (1.0, 1.0, 1500)):
        bench.lane_ready_rate = ready_rate
        bench.req_rate = req_rate
        for _ in range(cycles):
            await bench.step()
    await bench.drain()
    dut._log.info(f"delivered {dict(bench.stats)}")
    assert bench.stats["req"] > 2000 and bench.stats["rrsp"] > 2000 and bench.stats["rsv_ret"] > 2000


@cocotb.test()
async def full_rate(dut):
    """Every read and write stream moves one request a cycle, or an even share of a lane it shares."""
    bench = await setup(dut, 32)
    bench.lane_ready_rate = 1.0
    bench.req_rate = 1.0
    bench.target = lambda s: s % bench.lanes
    sharers = defaultdict(int)
    for s in range(bench.streams):
        sharers[s % bench.lanes] += 1
    cycles = 400
    for _ in range(cycles):
        await bench.step()
    for s in range(bench.streams):
        share = cycles // sharers[s % bench.lanes]
        assert bench.accepted[s] >= share - 4, f"stream {s} moved {bench.accepted[s]} in {cycles} cycles, share {share}"
    for p in range(bench.ports):
        both = bench.accepted[2 * p] + bench.accepted[2 * p + 1]
        dut._log.info(f"port {p}: {bench.accepted[2 * p]} reads and {bench.accepted[2 * p + 1]} writes in {cycles} cycles")
        if sharers[(2 * p) % bench.lanes] == 1 and sharers[(2 * p + 1) % bench.lanes] == 1:
            assert both >= 2 * cycles - 8, f"port {p} moved {both} requests in {cycles} cycles"
    await bench.drain()


@cocotb.test()
async def hot_lane(dut):
    """Every stream on one lane: the lane stays busy and round robin shares it evenly."""
    bench = await setup(dut, 33)
    bench.lane_ready_rate = 1.0
    bench.req_rate = 1.0
    hot = bench.rng.randrange(bench.lanes)
    bench.target = lambda s: hot
    cycles = 40 * bench.streams
    for _ in range(cycles):
        await bench.step()
    counts = [bench.accepted[s] for s in range(bench.streams)]
    dut._log.info(f"lane {hot} shares {counts}")
    assert max(counts) - min(counts) <= 2, f"unfair shares {counts}"
    assert sum(counts) >= cycles - 8, "lane idle while requests wait"
    await bench.drain()


@cocotb.test()
async def shared_lane_mix(dut):
    """A read and a write stream of one port and another port's writes share a lane under backpressure."""
    bench = await setup(dut, 36)
    bench.lane_ready_rate = 0.8
    bench.req_rate = 1.0
    hot = bench.rng.randrange(bench.lanes)
    others = [lane for lane in range(bench.lanes) if lane != hot]
    # both streams of port 0 and the write stream of port 1 contend, the rest use other lanes
    contenders = (0, 1, 3)
    bench.target = lambda s: hot if s in contenders else bench.rng.choice(others)
    cycles = 1200
    for _ in range(cycles):
        await bench.step()
    counts = [bench.accepted[s] for s in contenders]
    dut._log.info(f"lane {hot} shares {counts} among streams {contenders}")
    assert max(counts) - min(counts) <= 2, f"unfair shares {counts}"
    assert sum(counts) >= cycles * 0.7, f"shared lane moved only {sum(counts)} in {cycles} cycles"
    await bench.drain()


async def reset_bench(bench):
    """Two reset cycles with every input idle, checking that nothing is valid, and a clean bench after."""
    dut = bench.dut
    dut.rst_n.value = 0
    dut.rd_req_valid.value = 0
    dut.wr_req_valid.value = 0
    for name in ("sp_rrsp_valid", "sp_wrsp_valid", "dram_rrsp_valid", "dram_wrsp_valid",
                 "rsv_rd_valid", "rsv_wr_valid", "rsv_rsp_valid"):
        getattr(dut, name).value = 0
    await FallingEdge(dut.clk)
    for _ in range(2):
        await FallingEdge(dut.clk)
        for name in ("sp_valid", "dram_valid", "rrsp_valid", "wrsp_valid", "rsv_lane_valid", "rsv_ret_valid",
                     "port_grant", "port_owns"):
            assert int(getattr(dut, name).value) == 0, f"{name} valid in reset"
        assert int(dut.rd_req_ready.value) == (1 << bench.ports) - 1
        assert int(dut.wr_req_ready.value) == (1 << bench.ports) - 1
    dut.rst_n.value = 1
    bench.clear()
    bench.rsv_ret_due = [{}, {}]


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset under load drops everything in flight, and traffic restarts in the first cycle after it."""
    bench = await setup(dut, 34)
    bench.lane_ready_rate = 0.3
    for _ in range(300):
        await bench.step()
    await reset_bench(bench)
    bench.lane_ready_rate = 0.7
    for _ in range(1000):
        await bench.step()
    await bench.drain()


@cocotb.test()
async def stalled_lane_loads(dut):
    """A lane output register fills while the partition holds ready low."""
    bench = await setup(dut, 35)
    bench.lane_ready_rate = 0.0
    bench.req_rate = 1.0
    bench.rsp_rate = 0.0
    bench.target = lambda s: s % bench.lanes
    for _ in range(4):
        await bench.step()
    valid = int(dut.sp_valid.value) | (int(dut.dram_valid.value) << bench.sp_lanes)
    for lane in range(min(bench.streams, bench.lanes)):
        assert (valid >> lane) & 1, f"lane {lane} empty after four stalled cycles"
    await bench.drain()


@cocotb.test()
async def response_full_rate(dut):
    """A response source with a port of its own moves one response a cycle."""
    bench = await setup(dut, 36)
    bench.req_rate = 0.0
    bench.rsv_rate = 0.0
    bench.rsp_rate = 1.0
    # source s answers port s, every source above the port count is idle
    bench.rsp_target = lambda s: s if s < bench.ports else None
    cycles = 400
    for _ in range(cycles):
        await bench.step()
    for name in ("rrsp", "wrsp"):
        dut._log.info(f"{bench.stats[name]} {name} responses in {cycles} cycles")
        assert bench.stats[name] >= bench.ports * (cycles - 4), f"{name}: {bench.stats[name]} in {cycles} cycles"
    bench.rsp_target = None
    await bench.drain()


@cocotb.test()
async def lockstep_self_test(dut):
    """Each compared bit of every crossbar group, flipped once by the self-test under traffic, is reported by its own comparator and group alone."""
    bench = await setup(dut, 37)
    for name, group in XBAR_GROUPS.items():
        assert bench.group_width(group) == VECTOR_WIDTHS[BUILD_NAME][name]
    # the comparators start three cycles after reset
    for _ in range(4):
        await bench.step()
    for group in XBAR_GROUPS.values():
        width = bench.group_width(group)
        comparator = width // len(bench.comparators(group))
        # one index past the vector flips nothing
        for index in range(width + 1):
            dut.safety_test.value = pack(SAFE_TEST_FIELDS, {"valid": 1, "mode": TEST_COMPARE, "group": group,
                                                            "part": index % bench.parts, "index": index})
            if index < width:
                bench.error_due[bench.cycle + TEST_TO_ERROR] = 1 << (group - XBAR_GROUPS["xreq"])
            bench.probe_due[bench.cycle + 1] = ("flip", group, index, comparator)
            bench.probe_due[bench.cycle + 2] = ("mismatch", group, index, comparator)
            await bench.step()
            dut.safety_test.value = 0
            await bench.step()
    await bench.drain()
    assert not bench.error_due, f"errors never seen: {bench.error_due}"
    assert not bench.probe_due, f"probes never made: {bench.probe_due}"


async def upset_pointer(bench, arbiter, value, group_bit, delay, flip=0):
    """Deposit a wrong pointer mask for one cycle, or flip the bits of `flip` in it, and expect
    its group from `delay` cycles later on."""
    await bench.step()
    right = int(arbiter.mask.value)
    if flip:
        value = right ^ flip
    arbiter.mask.value = value if value != right else right ^ 1
    first = bench.cycle + delay
    bench.error_check = False
    while bench.cycle < first + 8:
        got = int(bench.dut.xbar_error.value)
        if bench.cycle < first:
            assert got == 0, f"cycle {bench.cycle}: xbar_error {got:#x} before the upset reached the comparator"
        elif bench.cycle == first:
            assert got == group_bit, f"cycle {bench.cycle}: xbar_error {got:#x} expected {group_bit:#x}"
        else:
            assert got & ~group_bit == 0, f"cycle {bench.cycle}: xbar_error {got:#x} outside the upset group"
        await bench.step()


@cocotb.test()
async def lockstep_upset(dut):
    """A one-cycle upset of a pointer in a main arbiter and in a copy is reported, and every request and response still arrives."""
    bench = await setup(dut, 38)
    lane = dut.u_dut.u_req.g_part[0].u_part.g_lane[1].u_lock
    port = dut.u_dut.u_rrsp.g_port[bench.ports - 1].u_lock
    for _ in range(200):
        await bench.step()
    cases = ((lane.u_arb, 1, MAIN_TO_ERROR), (lane.u_arb_copy, 1, MAIN_TO_ERROR - 2),
             (port.u_arb, 2, MAIN_TO_ERROR), (dut.u_dut.u_wrsp.g_port[0].u_lock.u_arb_copy, 4, MAIN_TO_ERROR - 2))
    for arbiter, group_bit, delay in cases:
        await upset_pointer(bench, arbiter, 0, group_bit, delay)
        # the copies may stay apart, so only a reset brings the groups back to zero
        await reset_bench(bench)
        bench.error_check = True
        for _ in range(300):
            await bench.step()
    await bench.drain()


@cocotb.test()
async def lockstep_upset_dram_bits(dut):
    """An upset of each pointer bit of the second slice's lane arbiters and of every DRAM-side source
    in the response arbiters, in the main arbiter and in its copy, is reported by its own group."""
    bench = await setup(dut, 41)
    for _ in range(50):
        await bench.step()
    cases = []
    for k in range(bench.parts):
        lock = dut.u_dut.u_req.g_part[k].u_part.g_lane[QUADS + 1].u_lock
        for bit in range(bench.streams):
            cases += [(lock.u_arb, 1, MAIN_TO_ERROR, bit), (lock.u_arb_copy, 1, MAIN_TO_ERROR - 2, bit)]
    for network, group_bit in ((dut.u_dut.u_rrsp, 2), (dut.u_dut.u_wrsp, 4)):
        for p in range(bench.ports):
            lock = network.g_port[p].u_lock
            for src in range(bench.sp_lanes, bench.lanes):
                cases += [(lock.u_arb, group_bit, MAIN_TO_ERROR, src),
                          (lock.u_arb_copy, group_bit, MAIN_TO_ERROR - 2, src)]
    for arbiter, group_bit, delay, bit in cases:
        await upset_pointer(bench, arbiter, 0, group_bit, delay, flip=1 << bit)
        await reset_bench(bench)
        bench.error_check = True
        for _ in range(8):
            await bench.step()
    dut._log.info(f"{len(cases)} pointer upsets reported")
    await bench.drain()


@cocotb.test()
async def slice_lane_backpressure(dut):
    """Each slice's requests leave on the lane of their channel, and a stalled DRAM-space lane holds up
    only the streams bound for it, the other slice of its partition included."""
    bench = await setup(dut, 39)
    bench.req_rate = 1.0
    dram = [bench.sp_lanes + c for c in range(bench.chans)]
    bench.target = lambda s: dram[s % bench.chans]
    sharers = defaultdict(int)
    for s in range(bench.streams):
        sharers[s % bench.chans] += 1
    cycles = 200
    for stalled in range(bench.chans):
        bench.lane_rate = lambda lane: 0.0 if lane == dram[stalled] else 1.0
        before = dict(bench.accepted)
        for _ in range(cycles):
            await bench.step()
            assert (int(dut.dram_valid.value) >> stalled) & 1 or bench.cycle < 8
        moved = {s: bench.accepted[s] - before.get(s, 0) for s in range(bench.streams)}
        held = [s for s in range(bench.streams) if s % bench.chans == stalled]
        for s in range(bench.streams):
            if s in held:
                # two skid entries, and one request in the lane register for all of them
                assert moved[s] <= 3, f"channel {stalled} stalled: stream {s} moved {moved[s]}"
            else:
                share = cycles // sharers[s % bench.chans]
                assert moved[s] >= share - 4, f"channel {stalled} stalled: stream {s} moved {moved[s]}, share {share}"
        assert sum(moved[s] for s in held) <= 2 * len(held) + 1
        dut._log.info(f"channel {stalled} stalled: {moved}")
        bench.lane_rate = None
        bench.lane_ready_rate = 1.0
        for _ in range(20):
            await bench.step()
    await bench.drain()
    for c in range(bench.chans):
        assert sum(len(q) for (s, lane), q in bench.expect_lane.items() if lane == dram[c]) == 0


@cocotb.test()
async def slice_responses_every_port(dut):
    """Read and write responses of the DRAM side of both slices of every partition reach every port."""
    bench = await setup(dut, 40)
    bench.req_rate = 0.0
    bench.rsv_rate = 0.0
    bench.rsp_rate = 0.8
    bench.rsp_target = lambda s: None if s < bench.sp_lanes else bench.rng.randrange(bench.ports)
    cycles = 60 * bench.ports * bench.chans // 4
    for _ in range(cycles):
        await bench.step()
    bench.rsp_target = None
    await bench.drain()

    # one channel and one port at a time: the port's arbiter grants exactly requester 4 x parts + c
    bench.rsp_rate = 1.0
    for chan in range(bench.chans):
        src = bench.sp_lanes + chan
        for p in range(bench.ports):
            bench.issue = True
            bench.rsp_target = lambda s, src=src, p=p: p if s == src else None
            bench.watch = [(name, p, getattr(dut.u_dut, "u_" + name).g_port[p].u_lock) for name in ("rrsp", "wrsp")]
            bench.grant_log = []
            for _ in range(4):
                await bench.step()
            bench.rsp_target = None
            await bench.drain()
            grants = {(name, grant) for name, _, grant in bench.grant_log}
            assert grants == {("rrsp", 1 << src), ("wrsp", 1 << src)}, f"channel {chan} to port {p}: grants {grants}"
    bench.watch = []

    for name in ("rrsp", "wrsp"):
        for src in range(bench.sp_lanes, bench.lanes):
            counts = [bench.delivered[(name, src, p)] for p in range(bench.ports)]
            dut._log.info(f"{name} channel {src - bench.sp_lanes}: {counts}")
            assert min(counts) > 0, f"{name} source {src} never reached some port: {counts}"
        for src in range(bench.sp_lanes):
            assert all(bench.delivered[(name, src, p)] == 0 for p in range(bench.ports))


class HoldPattern:
    """Random stretches of read hold on a chosen subset of (channel, port) pairs."""

    def __init__(self, bench, share):
        self.bench = bench
        rng = bench.rng
        pairs = [(c, p) for c in range(bench.chans) for p in range(bench.ports)]
        self.pairs = [pair for pair in pairs if rng.random() < share] or [rng.choice(pairs)]
        self.high = {pair: False for pair in self.pairs}
        self.left = {pair: rng.randint(1, 40) for pair in self.pairs}

    def stretch(self, high):
        rng = self.bench.rng
        if not high:
            return rng.randint(1, 60)
        # single-cycle pulses as well as holds long enough to fill the stream behind them
        return rng.choice((1, 2, rng.randint(3, 20), rng.randint(20, 150)))

    def next(self):
        word = 0
        for pair in self.pairs:
            self.left[pair] -= 1
            if self.left[pair] == 0:
                self.high[pair] = not self.high[pair]
                self.left[pair] = self.stretch(self.high[pair])
            if self.high[pair]:
                chan, port = pair
                word |= 1 << (chan * self.bench.ports + port)
        return word


@cocotb.test()
async def held_read_waits(dut):
    """Reads of every port to the DRAM lanes under random holds: a held read enters no held lane, waits at the
    head of its stream with the reads behind it, and is delivered once after the release."""
    bench = await setup(dut, 42)
    rng = bench.rng
    dram = list(range(bench.sp_lanes, bench.lanes))
    # a few reads go to quadrant lanes, to be seen waiting behind a held head
    bench.target = lambda s: rng.choice(dram) if s % 2 == 0 and rng.random() < 0.85 else rng.randrange(bench.lanes)
    everything = (1 << (bench.chans * bench.ports)) - 1
    for ready_rate, req_rate, share, cycles in ((0.9, 0.9, 0.5, 1500), (0.4, 1.0, 0.3, 1500),
                                                (1.0, 1.0, 0.7, 1500), (0.7, 0.6, 0.5, 1500)):
        bench.lane_ready_rate = ready_rate
        bench.req_rate = req_rate
        pattern = HoldPattern(bench, share)
        for _ in range(cycles):
            bench.rd_hold = pattern.next()
            await bench.step()

        # every read held at once, then all released together
        bench.rd_hold = everything
        for _ in range(100):
            await bench.step()
        bench.rd_hold = 0
        for _ in range(50):
            await bench.step()

    await bench.drain()
    dut._log.info(f"delivered {dict(bench.stats)}")
    assert not bench.held_reads, f"held reads never loaded into their lane: {sorted(bench.held_reads)}"
    assert bench.stats["held_reads"] > 200 and bench.stats["held_cycles"] > 2000, "holds seldom met a waiting read"
    for c in range(bench.chans):
        for p in range(bench.ports):
            assert bench.taken[(2 * p, bench.sp_lanes + c)] > 0, f"no read of port {p} reached channel {c}"


async def measure_lane(bench, chan, cycles):
    """Deliveries by stream and lane over a stretch, with the lane of channel chan valid in every cycle."""
    before = dict(bench.taken)
    for _ in range(cycles):
        await bench.step()
        assert (int(bench.dut.dram_valid.value) >> chan) & 1, f"cycle {bench.cycle}: channel {chan} lane idle"
    return {key: count - before.get(key, 0) for key, count in bench.taken.items() if count > before.get(key, 0)}


@cocotb.test()
async def hold_spares_others(dut):
    """While one port's reads are held in one channel, its writes to that lane, its reads elsewhere and the
    other ports' reads to that lane keep their full rate, and the lane never idles, also with a held read
    waiting for it."""
    bench = await setup(dut, 43)
    rng = bench.rng
    bench.req_rate = 1.0
    cycles = 50 * bench.ports
    share = cycles // bench.ports
    for _ in range(4):
        chan = rng.randrange(bench.chans)
        port = rng.randrange(bench.ports)
        hot = bench.sp_lanes + chan
        quad = rng.randrange(bench.sp_lanes)
        other = bench.sp_lanes + rng.choice([c for c in range(bench.chans) if c != chan])
        spare = [lane for lane in range(bench.sp_lanes) if lane != quad]
        rng.shuffle(spare)
        write_lane = {p: spare.pop() for p in range(bench.ports) if p != port}
        reads_of_port = [quad, other]

        # the held port writes to the hot lane and reads alone elsewhere, and every other port reads
        # from the hot lane and writes alone to a quadrant
        def target(s, port=port, hot=hot, reads_of_port=reads_of_port, write_lane=write_lane):
            p, write = divmod(s, 2)
            if p == port:
                return hot if write else rng.choice(reads_of_port)
            return write_lane[p] if write else hot

        # every pair that no read stream uses is held as well
        hold = 0
        for c in range(bench.chans):
            for p in range(bench.ports):
                used = (p == port and c == other - bench.sp_lanes) or (p != port and c == chan)
                if not used:
                    hold |= 1 << (c * bench.ports + p)

        bench.issue = True
        bench.lane_ready_rate = 1.0
        bench.target = target
        bench.rd_hold = hold
        for _ in range(20):
            await bench.step()
        moved = await measure_lane(bench, chan, cycles)
        dut._log.info(f"port {port} held in channel {chan}, reading elsewhere: {moved}")
        hot_total = sum(count for (s, lane), count in moved.items() if lane == hot)
        assert hot_total >= cycles - 2, f"channel {chan} lane moved {hot_total} in {cycles} cycles"
        reads = moved.get((2 * port, quad), 0) + moved.get((2 * port, other), 0)
        assert reads >= cycles - 8, f"port {port} reads elsewhere moved {reads} in {cycles} cycles"
        for p in write_lane:
            assert moved.get((2 * p + 1, write_lane[p]), 0) >= cycles - 8, f"port {p} writes: {moved}"
        sharers = [2 * port + 1] + [2 * p for p in write_lane]
        for s in sharers:
            assert moved.get((s, hot), 0) >= share - 4, f"stream {s} to channel {chan}: {moved}"

        # a read of the held port now waits for the hot lane, with the rest of its stream behind it
        reads_of_port[:] = [hot]
        for _ in range(20):
            await bench.step()
        assert bench.held_reads, f"no read of port {port} waits for channel {chan}"
        moved = await measure_lane(bench, chan, cycles)
        dut._log.info(f"port {port} held in channel {chan}, reading from it: {moved}")
        for s in sharers:
            assert moved.get((s, hot), 0) >= cycles // len(sharers) - 4, f"stream {s} to channel {chan}: {moved}"
        assert sum(moved.get((s, hot), 0) for s in sharers) >= cycles - 2, f"channel {chan} lane: {moved}"

        bench.rd_hold = 0
        await bench.drain()
        assert not bench.held_reads, f"held reads never loaded into their lane: {sorted(bench.held_reads)}"
