import os
import random
import sys
from collections import deque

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

CLOCK_NS = 10
RESP_NAMES = {OKAY: "OKAY", 1: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}


class TestFailure(AssertionError):
    pass


def pause_generator(rng, probability):
    while True:
        yield rng.random() < probability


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
        cocotb.start_soon(self._r_loop())
        cocotb.start_soon(self._b_loop())

    def set_backpressure(self, rng, valid_gap=0.0, ready_low=0.0):
        for source in (self.aw, self.w, self.ar):
            if valid_gap:
                source.set_pause_generator(pause_generator(rng, valid_gap))
            else:
                source.clear_pause_generator()
        for sink in (self.b, self.r):
            if ready_low:
                sink.set_pause_generator(pause_generator(rng, ready_low))
            else:
                sink.clear_pause_generator()

    def flush(self):
        """Forget everything in flight (reset)."""
        for q in list(self.reads.values()) + list(self.writes.values()):
            for t in q:
                t.done.set()
        self.reads.clear()
        self.writes.clear()
        self.current_read = None
        self.outstanding = 0

    def error(self, text):
        self.errors.append("port %d: %s" % (self.index, text))

    # reads
    def read(self, addr, length=0, size=5, burst=1, txid=0, cache=0b0011):
        model = self.env.model
        expected = []
        for beat in burst_beats(addr, length, size, burst):
            expected.append((beat, model.read(self.index, beat.addr)))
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
            return
        if poison:
            self.error("%s: poison flag without poison" % where)
        if resp != exp.resp:
            self.error("%s: RRESP %s, expected %s" % (where, RESP_NAMES[resp], RESP_NAMES[exp.resp]))
            return
        if exp.checkable:
            mask = 0
            for j in range(32):
                if beat.lanes >> j & 1:
                    mask |= 0xFF << (8 * j)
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
        if user:
            resp, expected_old = model.atomic(self.index, addr, user, length, size, beats_data[0])
            resps = [resp]
        else:
            resps = [model.write(self.index, b.addr, beats_data[k], strbs[k]) for k, b in enumerate(beats)]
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


class GlgEnv:
    def __init__(self, dut, seed=1, full=None):
        self.dut = dut
        if full is None:
            full = hasattr(dut, "s4_axi_awvalid")
        self.build = FULL if full else REDUCED
        self.rng = random.Random(seed)
        self.model = GlgModel(self.build)
        self.errors = []
        self.progress = 0
        self.cycle = 0
        self.ports = []
        self.apb = None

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
        dut.dram_bd_clear.value = 0
        self.apb = ApbMaster(dut, dut.clk)
        self.ports = [AxiPort(self, p) for p in range(self.build.ports)]
        await self.reset(reset_cycles)

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.dut.time_now.value = self.cycle

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        for p in self.ports:
            p.flush()
        self.model.reset()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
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
            p.set_backpressure(self.rng, valid_gap, ready_low)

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

    async def check_dram_model(self):
        await ReadOnly()
        violations = [int(self.dut.dram_violations.value) >> (32 * c) & 0xFFFFFFFF for c in range(self.build.parts)]
        await Timer(1, unit="ns")
        if any(violations):
            raise TestFailure("DRAM model timing violations per channel: %s" % violations)
