"""Cycle driver, monitor and scoreboard for the quadrant pipeline testbench."""

import random
from collections import Counter, deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from glg_model.atomics import AMO_NONE
from glg_model.bank import GRANULES, ArrayModel, operand_granules, reserved_after_atomic
from glg_model.ecc import codeword
from pkg_layout import EVENT_FIELDS, bank_cmd_fields, pack, rsv_req_fields, unpack, width

QUADS = 4
SLICES = 2
HALVES = 2
PART = 1
REQ_READ, REQ_WRITE, REQ_ATOMIC = 0, 1, 2
BANK_READ, BANK_WRITE, BANK_RMW, BANK_RMW_WRITE = 0, 1, 2, 3
BANK_W = 78
CODE_W = 39
RSP_LAG = 3
RMW_GAP = 3
RMW_GAP_ATOMIC = 4
# an internal access of slice s carries s in its port field, and the scrub carries all ones
SCRUB_PORT = 15
# a quadrant's ecc event reaches the partition event bus four cycles after its bank command
EVT_LAG = 4


class Field:
    """Packed struct layout, most significant field first."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        out = 0
        for name, width in self.fields:
            out = (out << width) | (values.get(name, 0) & ((1 << width) - 1))
        return out

    def unpack(self, value):
        out = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            out[name] = (value >> shift) & ((1 << width) - 1)
        return out


def layouts(row_w, dsec_w):
    src = [("internal", 1), ("port", 4), ("tag", 6)]
    return {
        "sreq": Field([("poison", GRANULES)] + src + [("kind", 2), ("amo", 4), ("amo_dword", 1), ("dram", 1),
                             ("alloc", 1), ("accel", 1), ("part", 2), ("slice", 1), ("quad", 2),
                             ("row", row_w), ("dsec", dsec_w), ("strb", 32), ("data", 256)]),
        "rrsp": Field([("port", 4), ("tag", 6), ("err", 1), ("poison", HALVES), ("data", 256)]),
        "wrsp": Field([("port", 4), ("tag", 6), ("err", 1), ("old", 64)]),
        "rsv_rsp": Field([("port", 4), ("poison", 1), ("data", 256)]),
        "rd": Field(src + [("poison", HALVES), ("data", 256)]),
        "ack": Field(src + [("err", 1), ("old", 64)]),
        "evt": Field(EVENT_FIELDS),
    }


def split(value, width, count):
    mask = (1 << width) - 1
    return [(value >> (width * i)) & mask for i in range(count)]


def join(values, width):
    return sum(v << (width * i) for i, v in enumerate(values))


class BankEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.row_w = len(dut.rsv_req) // QUADS - width(rsv_req_fields(0))
        self.rows = 1 << self.row_w
        # rows are {way, set}, and the top bit of the set is the slice
        self.set_w = self.row_w - (len(dut.handover_ways) - 1).bit_length()
        dsec_w = len(dut.lane_req) // QUADS - (26 + GRANULES + self.row_w + 288)
        self.lay = layouts(self.row_w, dsec_w)
        self.cmd_fields = bank_cmd_fields(self.row_w)
        self.rsv_fields = rsv_req_fields(self.row_w)
        self.model = ArrayModel(QUADS, self.rows, PART)
        self.errors = []
        self.flipped = {}
        self.cycle = 0
        self.tag = 0
        # owner schedule: function of (quad, bank cycle)
        self.owned = lambda q, b: False
        self.open_responses()
        self.clear()

    def clear(self):
        self.lane = [deque() for _ in range(QUADS)]
        self.cache = [[deque() for _ in range(QUADS)] for _ in range(SLICES)]
        # requests each source has handed over and the arbiter has not yet issued, with the
        # cycle of their handshake
        self.sent = [{source: deque() for source in ("lane",) + tuple(range(SLICES))}
                     for _ in range(QUADS)]
        self.issues = [[] for _ in range(QUADS)]
        self.slice_turn = [0] * QUADS
        self.cache_first = [False] * QUADS
        self.turn_check = False
        self.issued = Counter()
        self.returned = Counter()
        self.requested = Counter()
        # port responses matched by port and tag, where the test leaves their order free
        self.unordered = False
        self.rsv_ops = [deque() for _ in range(QUADS)]
        self.exp_rrsp = [deque() for _ in range(QUADS)]
        self.exp_wrsp = [deque() for _ in range(QUADS)]
        self.exp_int_rd = [[deque() for _ in range(QUADS)] for _ in range(SLICES)]
        self.exp_int_ack = [[deque() for _ in range(QUADS)] for _ in range(SLICES)]
        self.exp_rsv = {}
        self.exp_bank_rd = {}
        self.pending = [None] * QUADS
        self.rmw_read_cycle = [None] * QUADS
        self.rmw_spans = []
        self.rsv_writes = [{} for _ in range(QUADS)]
        self.late_operand_writes = 0
        self.scrubs = [0] * QUADS
        self.exp_events = {}
        self.seen_events = []
        self.bank_ops = 0
        self.rsv_done = 0
        self.gate_wait = [0] * QUADS
        self.drive_lane = [None] * QUADS
        self.drive_cache = [[None] * QUADS for _ in range(SLICES)]

    def set_owned(self, fn):
        # grants already broadcast stay as they were
        old = self.owned
        switch = self.cycle + 4
        self.owned = lambda q, b: old(q, b) if b < switch else fn(q, b)

    def set_scrub(self, interval):
        self.scrub_interval = interval
        self.dut.scrub_interval.value = interval

    def random_owners(self, share, period):
        """Owned bank cycles drawn at random for each quadrant, repeating every period."""
        table = [[self.rng.random() < share for _ in range(period)] for _ in range(QUADS)]
        self.set_owned(lambda q, b: table[q][b % period])

    def throttle(self, rrsp_cycles, wrsp_cycles):
        """Response queues ready in a fixed rrsp_cycles of every 10 and wrsp_cycles of every 9."""
        self.rrsp_ready = lambda q, t: (t * 7 + q * 3) % 10 < rrsp_cycles
        self.wrsp_ready = lambda q, t: (t * 5 + q) % 9 < wrsp_cycles

    def open_responses(self):
        self.rrsp_ready = lambda q, t: True
        self.wrsp_ready = lambda q, t: True

    def quiesce(self):
        # scrub off, no owners, every response taken
        self.set_scrub(0)
        self.set_owned(lambda q, b: False)
        self.open_responses()

    def check(self, cond, msg):
        if not cond:
            self.errors.append(f"cycle {self.cycle}: {msg}")
            self.dut._log.error("cycle %d: %s", self.cycle, msg)

    # stimulus
    def next_tag(self):
        self.tag = (self.tag + 1) % 64
        return self.tag

    def request(self, quad, kind, row, strb=0, data=0, amo=AMO_NONE, dword=0, port=None,
                internal=0, cache=False, slice=0):
        req = dict(internal=internal, port=self.rng.randrange(16) if port is None else port,
                   tag=self.next_tag(), kind=kind, amo=amo, amo_dword=dword, quad=quad,
                   part=PART, slice=slice if cache else 0, row=row, strb=strb, data=data)
        (self.cache[slice] if cache else self.lane)[quad].append(req)
        if cache and internal:
            self.requested[("int_rd" if kind == REQ_READ else "int_ack", slice)] += 1
        return req

    def read(self, quad, row, **kw):
        return self.request(quad, REQ_READ, row, **kw)

    def write(self, quad, row, strb, data, **kw):
        return self.request(quad, REQ_WRITE, row, strb=strb, data=data, **kw)

    def atomic(self, quad, row, amo, dword, offset, data, **kw):
        size = 8 if dword else 4
        strb = ((1 << size) - 1) << offset
        return self.request(quad, REQ_ATOMIC, row, strb=strb & 0xFFFFFFFF, data=data, amo=amo,
                            dword=dword, **kw)

    def reserved(self, quad, row, write, gmask=0, data=0, port=3, after_rmw=False, when=None):
        # after_rmw holds the access until an rmw of this quadrant has read its row, and when
        # limits it to the bank cycles it accepts
        self.rsv_ops[quad].append(dict(write=write, port=port, row=row, gmask=gmask, data=data,
                                       after_rmw=after_rmw, when=when))

    # reset and initialization
    async def start(self, scrub_interval=0):
        dut = self.dut
        cocotb_clock = Clock(dut.clk, 2, unit="ns")
        import cocotb
        cocotb.start_soon(cocotb_clock.start())
        self.scrub_interval = scrub_interval
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        dut.scrub_interval.value = self.scrub_interval
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        self.clear()
        self.model.reset()
        self.owned = lambda q, b: False
        dut.rst_n.value = 1
        self.init_cycles = 0
        while True:
            await FallingEdge(dut.clk)
            self.init_cycles += 1
            self.check(int(dut.evt.value) == 0, "event during zero-fill")
            if int(dut.init_done.value):
                break
            self.check(self.init_cycles < self.rows + 16, "zero-fill does not finish")
            if self.init_cycles >= self.rows + 16:
                break
        await RisingEdge(dut.clk)

    def idle_inputs(self):
        dut = self.dut
        dut.lane_valid.value = 0
        dut.cache_valid.value = 0
        dut.rsv_valid.value = 0
        dut.local_grant.value = 0
        dut.handover_ways.value = 0
        dut.bank_test.value = 0
        dut.rrsp_ready.value = 0xF
        dut.wrsp_ready.value = 0xF
        dut.lane_req.value = 0
        dut.cache_req.value = 0
        dut.rsv_req.value = 0
        dut.test.value = 0

    # one cycle: sample at the falling edge, drive after the rising edge
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.flipped = {}
        t = self.cycle
        self.sample(t)
        await RisingEdge(dut.clk)
        self.cycle += 1
        self.drive(self.cycle)

    def sample(self, t):
        dut = self.dut
        lay = self.lay
        lane_ready = int(dut.lane_ready.value)
        cache_ready = int(dut.cache_ready.value)
        handover = int(dut.handover_ways.value)
        for q in range(QUADS):
            if self.drive_lane[q] is not None and lane_ready >> q & 1:
                self.sent[q]["lane"].append((self.lane[q].popleft(), t))
            for s in range(SLICES):
                if self.drive_cache[s][q] is not None and cache_ready >> (s * QUADS + q) & 1:
                    self.sent[q][s].append((self.cache[s][q].popleft(), t))
            # lane heads in rows of ways in hand-over are refused and never reach the bank
            lane_sent = self.sent[q]["lane"]
            while lane_sent and handover >> (lane_sent[0][0]["row"] >> self.set_w) & 1:
                lane_sent.popleft()

        # bank interface
        cmd_valid = int(dut.mon_cmd_valid.value)
        rsv_valid = int(dut.mon_rsv_valid.value)
        cmds = split(int(dut.mon_cmd.value), width(self.cmd_fields), QUADS)
        rsvs = split(int(dut.rsv_req.value), width(self.rsv_fields), QUADS)
        for q in range(QUADS):
            if rsv_valid >> q & 1:
                self.check(self.owned(q, t + 1), f"q{q} reserved access on unowned cycle")
                self.apply_rsv(q, t, unpack(self.rsv_fields, rsvs[q]))
            if cmd_valid >> q & 1:
                self.check(not self.owned(q, t + 1), f"q{q} best-effort access on owned cycle")
                self.apply_cmd(q, t, self.bank_command(cmds[q]))

        # bank results at b + 2
        rd_valid = int(dut.mon_rd_valid.value)
        for q in range(QUADS):
            want = self.exp_bank_rd.pop((q, t), False)
            self.check(bool(rd_valid >> q & 1) == want,
                       f"q{q} bank read result valid={rd_valid >> q & 1}, expected {want}")

        rsv_rsp_valid = int(dut.rsv_rsp_valid.value)
        rsv_rsps = split(int(dut.rsv_rsp.value), lay["rsv_rsp"].width, QUADS)
        for q in range(QUADS):
            want = self.exp_rsv.pop((q, t), None)
            got = rsv_rsp_valid >> q & 1
            self.check(bool(got) == (want is not None), f"q{q} reserved return valid={got}")
            if got and want is not None:
                self.compare(f"q{q} reserved read", lay["rsv_rsp"].unpack(rsv_rsps[q]), want)

        # port responses
        for name, valid, ready_sig, exp, key in (
                ("rrsp", dut.rrsp_valid, dut.rrsp_ready, self.exp_rrsp, "rrsp"),
                ("wrsp", dut.wrsp_valid, dut.wrsp_ready, self.exp_wrsp, "wrsp")):
            valid_v = int(valid.value)
            ready_v = int(ready_sig.value)
            values = split(int(getattr(dut, name).value), lay[key].width, QUADS)
            for q in range(QUADS):
                if valid_v >> q & 1 and ready_v >> q & 1:
                    got = lay[key].unpack(values[q])
                    index = 0
                    if self.unordered:
                        index = next((i for i, e in enumerate(exp[q])
                                      if (e["port"], e["tag"]) == (got["port"], got["tag"])), None)
                    if not exp[q] or index is None:
                        self.check(False, f"q{q} unexpected {name} {got}")
                    else:
                        want = exp[q][index]
                        del exp[q][index]
                        self.compare(f"q{q} {name}", got, want)
        for name, valid, exp, key in (("int_rd", dut.int_rd_valid, self.exp_int_rd, "rd"),
                                      ("int_ack", dut.int_ack_valid, self.exp_int_ack, "ack")):
            valid_v = int(valid.value)
            values = split(int(getattr(dut, name).value), lay[key].width, QUADS)
            for s in range(SLICES):
                for q in range(QUADS):
                    if valid_v >> (s * QUADS + q) & 1:
                        got = lay[key].unpack(values[q])
                        if not exp[s][q]:
                            self.check(False, f"q{q} unexpected {name} of slice {s} {got}")
                        else:
                            self.returned[(name, s)] += 1
                            self.compare(f"q{q} {name} of slice {s}", got, exp[s][q].popleft())

        evt = lay["evt"].unpack(int(dut.evt.value))
        want = sorted(self.exp_events.pop(t, []))
        singles = sum(e[1] for e in want)
        doubles = sum(e[2] for e in want)
        addr = want[0][3] if want else 0
        got = (evt["ecc_single"], evt["ecc_double"], evt["addr"])
        self.check(got == (singles, doubles, addr),
                   f"ecc event counts and address {got}, expected {(singles, doubles, addr)}")
        if evt["ecc_single"] or evt["ecc_double"]:
            self.seen_events.append(got)
        for field in ("decerr", "slverr", "dram_err", "rsv_conflict", "rsv_late", "rsv_nogrant"):
            self.check(evt[field] == 0, f"bank raised {field}")

    def compare(self, what, got, want):
        for k, v in want.items():
            if got.get(k) != v:
                self.check(False, f"{what}: {k} = {got.get(k):#x}, expected {v:#x}")
                return

    def expect_event(self, q, t, event):
        if event:
            single, double, addr = event
            self.exp_events.setdefault(t + EVT_LAG, []).append((q, int(single), int(double), addr))

    def bank_command(self, word):
        # source fields flattened, as the requests carry them
        cmd = unpack(self.cmd_fields, word)
        cmd.update(cmd.pop("src"))
        return cmd

    def apply_rsv(self, q, t, rsv):
        self.rsv_done += 1
        if rsv["write"]:
            # the granules it replaced, for an atomic ordered before it
            row = self.model.mem[q][rsv["row"]]
            before = {g: row[g] for g in range(GRANULES) if rsv["gmask"] >> g & 1}
            self.rsv_writes[q][t + 1] = (rsv["row"], rsv["gmask"], rsv["data"], before)
            self.model.write_granules(q, rsv["row"], rsv["gmask"], rsv["data"])
        else:
            data, poison, event = self.model.read(q, rsv["row"])
            self.exp_rsv[(q, t + RSP_LAG)] = dict(port=rsv["port"], poison=int(poison), data=data)
            self.expect_event(q, t, event)

    def half_poison(self, q, row):
        """Poison flag of each 16-byte half: any of its four granules reads as poisoned."""
        granules = self.model.mem[q][row]
        return sum(1 << h for h in range(HALVES)
                   if any(gran.state()[1] for gran in granules[h * 4:h * 4 + 4]))

    def slice_of(self, row):
        return (row >> (self.set_w - 1)) & 1

    def slice_rows(self, s):
        """Rows of the sets of slice s."""
        return [row for row in range(self.rows) if self.slice_of(row) == s]

    @staticmethod
    def bank_op(req):
        if req["kind"] == REQ_READ:
            return BANK_READ
        nibbles = [req["strb"] >> (4 * g) & 0xF for g in range(GRANULES)]
        if req["kind"] == REQ_WRITE and all(n in (0, 0xF) for n in nibbles):
            return BANK_WRITE
        return BANK_RMW

    def source_port(self, source, req):
        return source if req["internal"] and source != "lane" else req["port"]

    def match(self, q, t, cmd):
        """The source whose oldest request this command is. Each source issues in its own order,
        so only the heads can match."""
        found = None
        for source, queue in self.sent[q].items():
            if not queue:
                continue
            req = queue[0][0]
            if (cmd["internal"] == req["internal"] and cmd["tag"] == req["tag"]
                    and cmd["row"] == req["row"] and cmd["op"] == self.bank_op(req)
                    and cmd["port"] == self.source_port(source, req)):
                found = source
                break
        if found is None:
            self.check(False, f"q{q} bank command {cmd['op']} row {cmd['row']} tag {cmd['tag']} "
                       f"port {cmd['port']} is not the oldest request of any source")
            return None, None
        # the pick was made in t - 1, where requests handed over up to t - 2 were waiting
        waiting = {source for source, queue in self.sent[q].items() if queue and queue[0][1] <= t - 2}
        req = self.sent[q][found].popleft()[0]
        self.issued[(found, cmd["op"], cmd["internal"])] += 1
        self.turn(q, t, found, waiting)
        return found, req

    def turn(self, q, t, source, waiting):
        """Round robin of the cache heads against the lane head, and of the two slices when
        both cache heads wait, checked where the test keeps every head eligible."""
        caches = [s for s in range(SLICES) if s in waiting]
        self.issues[q].append((t, source, frozenset(waiting)))
        if self.turn_check:
            if "lane" in waiting and caches:
                want = "cache" if self.cache_first[q] else "lane"
                got = "lane" if source == "lane" else "cache"
                self.check(got == want, f"q{q} picked the {got} head, the {want} head had its turn")
            if source != "lane" and len(caches) == SLICES:
                self.check(source == self.slice_turn[q],
                           f"q{q} picked slice {source}, slice {self.slice_turn[q]} had its turn")
        if source == "lane":
            self.cache_first[q] = True
        else:
            self.cache_first[q] = False
            self.slice_turn[q] = 1 - source

    def apply_cmd(self, q, t, cmd):
        self.bank_ops += 1
        internal = cmd["internal"]
        op = cmd["op"]
        pend = self.pending[q]
        if op != BANK_RMW_WRITE and pend is not None:
            self.check(cmd["row"] != pend["row"], f"q{q} access to row {cmd['row']} of an open rmw")
        scrub = op == BANK_RMW and internal and cmd["port"] == SCRUB_PORT
        source = None
        if op != BANK_RMW_WRITE and not scrub:
            source, req = self.match(q, t, cmd)
            if source is None:
                return
            if internal and source == "lane":
                self.check(False, f"q{q} internal request on the lane")
                return
        src = dict(port=cmd["port"], tag=cmd["tag"])
        cmd = dict(cmd, slice=source)
        if op == BANK_READ:
            data, _, event = self.model.read(q, cmd["row"])
            halves = self.half_poison(q, cmd["row"])
            self.expect_event(q, t, event)
            self.exp_bank_rd[(q, t + RSP_LAG)] = True
            if internal:
                self.exp_int_rd[source][q].append(dict(internal=1, port=source, tag=cmd["tag"],
                                                       poison=halves, data=data))
            else:
                self.exp_rrsp[q].append(dict(**src, err=0, poison=halves, data=data))
        elif op == BANK_WRITE:
            self.model.write_full(q, cmd["row"], cmd["strb"], cmd["data"])
            self.expect_ack(q, source, internal, src, 0, 0)
        elif op == BANK_RMW:
            self.check(self.pending[q] is None, f"q{q} second rmw in flight")
            _, _, event = self.model.read(q, cmd["row"])
            self.expect_event(q, t, event)
            self.pending[q] = cmd
            self.rmw_read_cycle[q] = t
        else:
            pend = self.pending[q]
            self.check(pend is not None, f"q{q} rmw write without rmw")
            if pend is None:
                return
            self.pending[q] = None
            self.rmw_spans.append(t - self.rmw_read_cycle[q])
            self.check_write_cycle(q, pend, self.rmw_read_cycle[q] + 1, t + 1)
            late = self.late_operand_write(q, pend, t + 1)
            if late:
                # the atomic takes effect first, then the reserved write of the cycle before
                row, gmask, data, before = late
                for g, gran in before.items():
                    self.model.mem[q][row][g] = gran
            err, old = self.model.rmw(q, pend["row"], pend["amo"], pend["amo_dword"], pend["strb"],
                                      pend["data"])
            if late:
                self.model.write_granules(q, row, gmask, data)
            scrub = pend["amo"] == AMO_NONE and pend["strb"] == 0
            if scrub:
                self.scrubs[q] += 1
            else:
                self.expect_ack(q, pend["slice"], pend["internal"],
                                dict(port=pend["port"], tag=pend["tag"]), int(err), old)

    def check_write_cycle(self, q, pend, read, write):
        """The write takes the first free bank cycle at least G after the read, whatever the
        reserved ports write."""
        atomic = pend["amo"] != AMO_NONE
        cycle = read + (RMW_GAP_ATOMIC if atomic else RMW_GAP)
        while self.owned(q, cycle):
            cycle += 1
        self.check(write == cycle, f"q{q} rmw read at bank cycle {read} writes at {write}, "
                   f"expected {cycle}")
        for c in [c for c in self.rsv_writes[q] if c < read]:
            del self.rsv_writes[q][c]

    def late_operand_write(self, q, pend, write):
        """The reserved write that is ordered after the atomic, if any."""
        if pend["amo"] == AMO_NONE:
            return None
        operand = operand_granules(pend["strb"], pend["amo_dword"])
        late = [(cycle, w) for cycle, w in self.rsv_writes[q].items()
                if w[0] == pend["row"] and reserved_after_atomic(write, operand, cycle, w[1])]
        if late:
            self.late_operand_writes += 1
            return late[0][1]
        return None

    def expect_ack(self, q, source, internal, src, err, old):
        if internal:
            self.exp_int_ack[source][q].append(dict(internal=1, port=source, tag=src["tag"],
                                                    err=err, old=old))
        else:
            self.exp_wrsp[q].append(dict(**src, err=err, old=old))

    def drive(self, t):
        dut = self.dut
        lay = self.lay
        lane_valid = cache_valid = rsv_valid = grant = 0
        lane_words = [0] * QUADS
        cache_words = [0] * (SLICES * QUADS)
        rsv_words = [0] * QUADS
        for q in range(QUADS):
            self.drive_lane[q] = self.lane[q][0] if self.lane[q] else None
            if self.drive_lane[q] is not None:
                lane_valid |= 1 << q
                lane_words[q] = lay["sreq"].pack(**self.drive_lane[q])
            for s in range(SLICES):
                head = self.cache[s][q][0] if self.cache[s][q] else None
                self.drive_cache[s][q] = head
                if head is not None:
                    cache_valid |= 1 << (s * QUADS + q)
                    cache_words[s * QUADS + q] = lay["sreq"].pack(**head)
            if self.owned(q, t + 2):
                grant |= 1 << q
            if self.rsv_ops[q] and self.rsv_ops[q][0]["after_rmw"]:
                self.gate_wait[q] += 1
            head = self.rsv_ops[q][0] if self.rsv_ops[q] else None
            if (head and self.owned(q, t + 1) and (head["when"] is None or head["when"](t + 1))
                    and (not head["after_rmw"] or self.pending[q] is not None
                         or self.gate_wait[q] > 64)):
                self.gate_wait[q] = 0
                rsv_valid |= 1 << q
                op = dict(self.rsv_ops[q].popleft())
                del op["after_rmw"]
                del op["when"]
                rsv_words[q] = pack(self.rsv_fields, op)
        dut.lane_valid.value = lane_valid
        dut.lane_req.value = join(lane_words, lay["sreq"].width)
        dut.cache_valid.value = cache_valid
        dut.cache_req.value = join(cache_words, lay["sreq"].width)
        dut.rsv_valid.value = rsv_valid
        dut.rsv_req.value = join(rsv_words, width(self.rsv_fields))
        dut.local_grant.value = grant << 16
        dut.rrsp_ready.value = sum(int(bool(self.rrsp_ready(q, t))) << q for q in range(QUADS))
        dut.wrsp_ready.value = sum(int(bool(self.wrsp_ready(q, t))) << q for q in range(QUADS))

    def busy(self):
        return (any(self.lane) or any(any(c) for c in self.cache) or any(self.rsv_ops)
                or any(any(queue for queue in sent.values()) for sent in self.sent)
                or any(self.exp_rrsp) or any(self.exp_wrsp)
                or any(any(e) for e in self.exp_int_rd) or any(any(e) for e in self.exp_int_ack)
                or self.exp_rsv
                or any(p is not None and not (p["amo"] == AMO_NONE and p["strb"] == 0)
                       for p in self.pending))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        start = self.cycle
        while self.busy():
            await self.step()
            if self.cycle - start > limit:
                self.check(False, "traffic did not drain: lanes %s rrsp %s wrsp %s rsv %s pending %s busy %s scrub %s" % (
                    [len(x) for x in self.lane], [len(x) for x in self.exp_rrsp],
                    [len(x) for x in self.exp_wrsp], [len(x) for x in self.rsv_ops],
                    [p is not None for p in self.pending], int(self.dut.mon_rmw_busy.value),
                    int(self.dut.mon_scrub_valid.value)))
                break
        await self.run(8)

    def check_events(self):
        self.check(not self.exp_events, f"ecc events never reported: {self.exp_events}")

    # backdoor
    def sram(self, quad, bank):
        return self.dut.u_bank.g_quad[quad].u_quad.g_bank[bank].u_sram.mem

    def stored(self, quad, row, granule):
        word = int(self.sram(quad, granule // 2)[row].value)
        return (word >> (CODE_W * (granule % 2))) & ((1 << CODE_W) - 1)

    def flip(self, quad, row, granule, bits):
        # writes land later in the time step, so two flips in one word must see each other
        key = (quad, granule // 2, row)
        handle = self.sram(quad, granule // 2)[row]
        word = self.flipped.get(key, int(handle.value))
        for b in bits:
            word ^= 1 << (CODE_W * (granule % 2) + b)
        handle.value = word
        self.flipped[key] = word
        gran = self.model.mem[quad][row][granule]
        gran.flips += len(bits)

    def expected_code(self, quad, row, granule):
        gran = self.model.mem[quad][row][granule]
        return codeword(gran.value, gran.pcode)

    def finish(self):
        self.check_events()
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def granule_mask_strb(gmask):
    return sum(0xF << (4 * g) for g in range(GRANULES) if gmask >> g & 1)
