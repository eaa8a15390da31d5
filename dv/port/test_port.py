import hashlib
import itertools
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBurstType, AxiBus, AxiMaster

from glg_model import REDUCED, AddressMap, PartitionMode, amo_compute, amo_malformed, burst_beats
from glg_model.addrmap import DECODE_ERROR, Target
from glg_model.cache_data import strb_bits
from glg_model.regs import beat_bytes

# reduced build
NUM_PARTS = 2
SETS = 16
DRAM_CHAN_LOG2 = 26
# two DRAM channels per partition, one per cache slice
NUM_CHANS = 2 * NUM_PARTS
CHAN_LOG2 = 2
DRAM_LINEAR_LOG2 = DRAM_CHAN_LOG2 + CHAN_LOG2
PORT = 1
OUTSTANDING = 64

SCRATCH_BASE = 0x10_0000_0000
SCRATCH_WINDOW = 0x20_0000
SPLIT = 8

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
REQ_READ, REQ_WRITE, REQ_ATOMIC = 0, 1, 2
FIXED, INCR, WRAP = 0, 1, 2
MASK256 = (1 << 256) - 1


class ChannelMap(AddressMap):
    """The model's decode, with DRAM linear spread over every channel. A DRAM target names its
    channel c, which is slice c % 2 of partition c // 2."""

    def dram_linear(self, addr, window="dram"):
        if addr >> DRAM_LINEAR_LOG2:
            return DECODE_ERROR
        chunk = addr >> 11
        channel, rest = 0, chunk
        while rest:
            channel ^= rest & (NUM_CHANS - 1)
            rest >>= CHAN_LOG2
        dsec = ((chunk >> CHAN_LOG2) << 6) | ((addr >> 5) & 0x3F)
        return Target(OKAY, dram=True, part=channel, dsec=dsec, window=window)


def request_channel(part, slice_):
    return 2 * part + slice_


def cube_fields(layout, compress):
    """The bench's cube layout inputs, which every partition shares."""
    return {"bins_log2": layout.bins.bit_length() - 1,
            "chirps_log2": layout.chirps.bit_length() - 1, "chans": layout.chans,
            "elem8": int(layout.elem == 8), "compress": int(compress),
            "dram_base": layout.dram_base >> 11, "tile_r_log2": layout.tile_r_log2,
            "tile_c_log2": layout.tile_c_log2, "tile_v_log2": layout.tile_v_log2}


AMAP = ChannelMap(REDUCED)


def decode(addr, split):
    """(0, channel, dsec) for DRAM space, (1, part, row, quad) for SRAM, None for DECERR."""
    target = AMAP.decode(addr, [PartitionMode(split=s) for s in split])
    if not target.ok:
        return None
    if target.dram:
        return (0, target.part, target.dsec)
    return (1, target.part, target.row, target.quad)


def beat_addrs(addr, beats, size, burst):
    return [beat.addr for beat in burst_beats(addr, beats - 1, size, burst)]


def pattern(loc):
    return int.from_bytes(hashlib.sha256(repr(loc).encode()).digest(), "little")


def merge(old, data, strb):
    bits = strb_bits(strb)
    return (old & ~bits) | (data & bits)


def amo_apply(sector, wdata, offset, dword, op):
    nbytes = 8 if dword else 4
    mask = (1 << (8 * nbytes)) - 1
    shift = 8 * offset
    old = (sector >> shift) & mask
    operand = (wdata >> shift) & mask
    swap = (wdata >> (8 * ((offset + 16) % 32))) & mask
    new = amo_compute(op, nbytes, old, operand, swap)
    sector = (sector & ~(mask << shift)) | (new << shift)
    return sector, old


def malformed_atomic(user, length, size, addr):
    return user != 0 and amo_malformed(user, length, size, addr)


class Beat:
    def __init__(self, addr, loc):
        self.addr = addr
        self.loc = loc
        self.data = 0
        self.resp = DECERR if loc is None else None
        self.user = 0


class Burst:
    def __init__(self, txn_id, addr, length, size, burst, cache, user, split):
        self.id = txn_id
        self.addr = addr
        self.len = length
        self.size = size
        self.burst = burst
        self.cache = cache
        self.user = user
        self.bad = malformed_atomic(user, length, size, addr)
        self.atomic = user != 0 and not self.bad
        addrs = beat_addrs(addr, length + 1, size, burst)
        self.beats = [Beat(a, decode(a, split)) for a in addrs]
        self.acked = 0
        self.issued = 0
        self.local = 0
        self.err = False
        self.old = 0
        self.seq = 0


class PortBench:
    def __init__(self, dut, seed, req_ready_rate=0.8, max_delay=24, err_rate=0.0, min_delay=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.split = [SPLIT] * NUM_PARTS
        self.req_ready_rate = req_ready_rate
        self.max_delay = max_delay
        self.min_delay = min_delay
        self.err_rate = err_rate
        # when set, draws the (err, poison halves) of each read response instead of err_rate
        self.rd_fault = None
        self.hold = False
        # fixed read latency of the ids listed, in cycles
        self.late = {}
        self.mem = {}
        self.reset_state()

    def reset_state(self):
        self.rd_expect = deque()
        self.wr_expect = deque()
        self.aw_pending = deque()
        self.rd_by_id = {}
        self.b_by_id = {}
        self.r_cur = None
        self.r_beat = 0
        self.pending_rsp = []
        self.rd_tags = set()
        self.wr_tags = set()
        self.ar_seq = 0
        self.r_done_seq = []
        self.passing = 0
        self.evt_expect = []
        self.evt_seen = []
        self.rd_bytes_expect = 0
        self.rd_bytes_seen = 0
        self.wr_bytes_expect = 0
        self.wr_bytes_seen = 0
        self.r_beats = 0
        self.b_count = 0
        self.req_count = {REQ_READ: 0, REQ_WRITE: 0, REQ_ATOMIC: 0}
        self.req_cycles = []
        self.stream_cycles = {"rd": [], "wr": []}
        self.r_cycles = []
        self.b_cycles = []
        self.errors = []
        # (stream, decoded sector) of every sector request, in issue order
        self.loc_log = []
        self.cycle = 0
        self.max_rd_out = 0
        self.max_wr_out = 0

    def fail(self, msg):
        self.errors.append(msg)
        self.dut._log.error(msg)

    def sector(self, loc):
        if loc not in self.mem:
            self.mem[loc] = pattern(loc)
        return self.mem[loc]

    @classmethod
    async def started(cls, dut, seed, *args, **kwargs):
        """A bench out of reset, with init_done set."""
        bench = cls(dut, seed, *args, **kwargs)
        await bench.start()
        await bench.reset()
        return bench

    def drive_reset_config(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.init_done.value = 0
        dut.cfg_reserved.value = 0
        dut.cfg_accel.value = 0
        dut.cfg_frame_parity.value = 0
        dut.cfg_split.value = sum(s << (5 * k) for k, s in enumerate(self.split))

    def drive_cube(self, layout, compress):
        """Cube layout inputs, with the previous set equal to the new one."""
        for name, value in cube_fields(layout, compress).items():
            getattr(self.dut, "cfg_cube_" + name).value = value
        self.dut.cfg_cube_elem8_prev.value = int(layout.elem == 8)
        self.dut.cfg_cube_compress_prev.value = int(compress)

    def toggle_frame(self, elem8_prev, compress_prev):
        """A frame start, with the element size and COMPRESS of the previous set."""
        dut = self.dut
        dut.cfg_cube_elem8_prev.value = int(elem8_prev)
        dut.cfg_cube_compress_prev.value = int(compress_prev)
        dut.cfg_frame_parity.value = 1 - int(dut.cfg_frame_parity.value)

    async def start(self):
        dut = self.dut
        self.drive_reset_config()
        for name in ("elem8", "compress", "elem8_prev", "compress_prev"):
            getattr(dut, "cfg_cube_" + name).value = 0
        dut.rd_req_ready.value = 0
        dut.wr_req_ready.value = 0
        dut.rrsp_valid.value = 0
        dut.wrsp_valid.value = 0
        dut.rrsp_tag.value = 0
        dut.rrsp_err.value = 0
        dut.rrsp_poison.value = 0
        dut.rrsp_data.value = 0
        dut.wrsp_tag.value = 0
        dut.wrsp_err.value = 0
        dut.wrsp_old.value = 0
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n,
                             reset_active_level=False)
        self.axi.write_if.log.setLevel("WARNING")
        self.axi.read_if.log.setLevel("WARNING")
        cocotb.start_soon(self.monitor())

    def backpressure(self, valid_gap=0.2, ready_gap=0.3):
        rng = random.Random(self.rng.random())

        def gen(rate):
            while True:
                yield rng.random() < rate

        for ch in (self.axi.write_if.aw_channel, self.axi.write_if.w_channel,
                   self.axi.read_if.ar_channel):
            ch.set_pause_generator(gen(valid_gap))
        for ch in (self.axi.read_if.r_channel, self.axi.write_if.b_channel):
            ch.set_pause_generator(gen(ready_gap))

    def no_backpressure(self):
        # a pause generator is replaced rather than cleared, which can leave a channel paused
        for ch in (self.axi.write_if.aw_channel, self.axi.write_if.w_channel,
                   self.axi.read_if.ar_channel, self.axi.read_if.r_channel,
                   self.axi.write_if.b_channel):
            ch.set_pause_generator(itertools.repeat(False))

    async def reset(self, cycles=5, init_delay=10):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.init_done.value = 0
        self.drop_stimulus()
        await ClockCycles(dut.clk, cycles)
        dut.rst_n.value = 1
        self.reset_state()
        await ClockCycles(dut.clk, init_delay)
        dut.init_done.value = 1

    def drop_stimulus(self):
        """Drops what the bench drives itself, in the cycle reset is asserted. The AXI manager
        of this bench drops its own transfers."""

    # channel monitors and the partition model, sampled at each rising edge
    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                dut.rd_req_ready.value = 0
                dut.wr_req_ready.value = 0
                dut.rrsp_valid.value = 0
                dut.wrsp_valid.value = 0
                self.pending_rsp = []
                continue
            self.sample()
            self.drive()

    def accept_read(self, burst):
        burst.seq = self.ar_seq
        self.ar_seq += 1
        self.rd_by_id.setdefault(burst.id, deque()).append(burst)

    def accept_write(self, burst):
        self.b_by_id.setdefault(burst.id, deque()).append(burst)
        for i in range(burst.len + 1):
            self.aw_pending.append((burst, i))

    def sample_events(self):
        dut = self.dut
        if int(dut.evt_decerr.value) or int(dut.evt_slverr.value):
            self.evt_seen.append((int(dut.evt_decerr.value), int(dut.evt_slverr.value),
                                  int(dut.evt_addr.value)))

    def sample(self):
        dut = self.dut
        init = int(dut.init_done.value)
        if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            burst = Burst(int(dut.s_axi_arid.value), int(dut.s_axi_araddr.value),
                          int(dut.s_axi_arlen.value), int(dut.s_axi_arsize.value),
                          int(dut.s_axi_arburst.value), int(dut.s_axi_arcache.value), 0,
                          self.split)
            self.accept_read(burst)
            for i, beat in enumerate(burst.beats):
                if beat.loc is None:
                    self.evt_expect.append((1, 0, beat.addr))
                else:
                    self.rd_expect.append((burst, i))
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            burst = Burst(int(dut.s_axi_awid.value), int(dut.s_axi_awaddr.value),
                          int(dut.s_axi_awlen.value), int(dut.s_axi_awsize.value),
                          int(dut.s_axi_awburst.value), int(dut.s_axi_awcache.value),
                          int(dut.s_axi_awuser.value), self.split)
            self.accept_write(burst)
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            if not self.aw_pending:
                self.fail("W beat taken with no write address")
            else:
                burst, i = self.aw_pending.popleft()
                self.w_beat(burst, i, int(dut.s_axi_wdata.value), int(dut.s_axi_wstrb.value))
        if not init and (int(dut.s_axi_arready.value) or int(dut.s_axi_awready.value)
                         or int(dut.s_axi_wready.value)):
            self.fail("ready before init_done")
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            self.r_beat_seen()
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            self.b_seen()
        for stream in ("rd", "wr"):
            if int(getattr(dut, stream + "_req_valid").value) and \
                    int(getattr(dut, stream + "_req_ready").value):
                self.request(stream)
        self.sample_events()
        self.rd_bytes_seen += int(dut.rd_bytes.value)
        self.wr_bytes_seen += int(dut.wr_bytes.value)
        self.max_rd_out = max(self.max_rd_out, len(self.rd_tags))
        self.max_wr_out = max(self.max_wr_out, len(self.wr_tags))

    def w_beat(self, burst, i, data, strb):
        beat = burst.beats[i]
        self.wr_bytes_expect += bin(strb).count("1")
        if beat.loc is None:
            self.evt_expect.append((1, 0, beat.addr))
            burst.local += 1
        elif burst.bad:
            self.evt_expect.append((0, 1, beat.addr))
            burst.local += 1
        else:
            if burst.atomic:
                nbytes = 1 << burst.size
                strb = ((1 << nbytes) - 1) << (beat.addr % 32)
            self.wr_expect.append((burst, i, data, strb))

    def request(self, stream):
        dut = self.dut

        def field(name):
            return int(getattr(dut, f"{stream}_req_{name}").value)

        kind = field("kind")
        tag = field("tag")
        self.req_count[kind] = self.req_count.get(kind, 0) + 1
        self.req_cycles.append(self.cycle)
        self.stream_cycles[stream].append(self.cycle)
        if field("port") != PORT or field("internal"):
            self.fail("request port or internal flag wrong")
        if field("accel") != int(dut.cfg_accel.value):
            self.fail("accel flag wrong")
        if (kind == REQ_READ) != (stream == "rd"):
            self.fail(f"sector of kind {kind} on the {stream} stream")
            return
        if kind == REQ_READ:
            if not self.rd_expect:
                self.fail("unexpected read sector")
                return
            burst, i = self.rd_expect.popleft()
            beat = burst.beats[i]
            self.check_loc(beat, "read", field)
            if field("alloc") != int((burst.cache >> 2) != 0):
                self.fail("read alloc bit wrong")
            if tag in self.rd_tags:
                self.fail(f"read tag {tag} reused while in flight")
            self.rd_tags.add(tag)
            beat.data = self.sector(beat.loc)
            if self.rd_fault is None:
                err = self.rng.random() < self.err_rate
                poison = int(err and self.rng.random() < 0.5)
            else:
                err, poison = self.rd_fault(self.rng)
            beat.resp = SLVERR if err or poison else OKAY
            beat.user = int(poison != 0)
            if beat.resp == SLVERR:
                self.evt_expect.append((0, 1, beat.addr))
            self.schedule(("r", tag, err, poison, beat.data), burst.id)
        else:
            if not self.wr_expect:
                self.fail("unexpected write sector")
                return
            burst, i, data, strb = self.wr_expect.popleft()
            beat = burst.beats[i]
            self.check_loc(beat, "write", field)
            want_kind = REQ_ATOMIC if burst.atomic else REQ_WRITE
            if kind != want_kind:
                self.fail(f"write kind {kind}, expected {want_kind}")
            if field("strb") != strb or field("data") != data:
                self.fail(f"write beat {i} of 0x{burst.addr:x} has wrong data or strobes")
            if field("alloc") != int((burst.cache >> 2) != 0):
                self.fail("write alloc bit wrong")
            if burst.atomic:
                if field("amo") != burst.user or field("amo_dword") != int(burst.size == 3):
                    self.fail("atomic opcode or size wrong")
            elif field("amo") != 0:
                self.fail("plain write carries an opcode")
            if tag in self.wr_tags:
                self.fail(f"write tag {tag} reused while in flight")
            self.wr_tags.add(tag)
            old = 0
            if burst.atomic:
                sector, old = amo_apply(self.sector(beat.loc), data, beat.addr % 32,
                                        burst.size == 3, burst.user)
                self.mem[beat.loc] = sector
            else:
                self.mem[beat.loc] = merge(self.sector(beat.loc), data, strb)
            err = self.rng.random() < self.err_rate
            burst.issued += 1
            self.schedule(("w", tag, err, old, burst, beat.addr))

    def check_loc(self, beat, what, field):
        loc = beat.loc
        dram = field("dram")
        part = field("part")
        if loc[0] == 0:
            got = (0, request_channel(part, field("slice")), field("dsec")) if dram else None
        else:
            got = (1, part, field("row"), field("quad")) if not dram and field("slice") == 0 else None
        if got != loc:
            self.fail(f"{what} 0x{beat.addr:x} decoded to {got}, expected {loc}")
        self.loc_log.append((what, got))

    def schedule(self, rsp, read_id=None):
        delay = self.rng.randint(self.min_delay, self.max_delay)
        delay = self.late.get(read_id, delay)
        self.pending_rsp.append((self.cycle + delay, rsp))

    def drive(self):
        dut = self.dut
        dut.rd_req_ready.value = int(self.rng.random() < self.req_ready_rate)
        dut.wr_req_ready.value = int(self.rng.random() < self.req_ready_rate)
        dut.rrsp_valid.value = 0
        dut.wrsp_valid.value = 0
        if self.hold:
            return
        due = [p for p in self.pending_rsp if p[0] <= self.cycle]
        self.rng.shuffle(due)
        sent_r = sent_w = False
        for entry in due:
            rsp = entry[1]
            if rsp[0] == "r" and not sent_r:
                _, tag, err, poison, data = rsp
                dut.rrsp_valid.value = 1
                dut.rrsp_tag.value = tag
                dut.rrsp_err.value = int(err)
                dut.rrsp_poison.value = poison
                dut.rrsp_data.value = data
                self.rd_tags.discard(tag)
                self.pending_rsp.remove(entry)
                sent_r = True
            elif rsp[0] == "w" and not sent_w:
                _, tag, err, old, burst, addr = rsp
                if err:
                    # an error acknowledgement reports the sector address as a slave error
                    self.evt_expect.append((0, 1, addr))
                dut.wrsp_valid.value = 1
                dut.wrsp_tag.value = tag
                dut.wrsp_err.value = int(err)
                dut.wrsp_old.value = old
                burst.err |= err
                burst.old = old
                burst.acked += 1
                self.wr_tags.discard(tag)
                self.pending_rsp.remove(entry)
                sent_w = True

    def r_beat_seen(self):
        dut = self.dut
        rid = int(dut.s_axi_rid.value)
        self.r_cycles.append(self.cycle)
        self.r_beats += 1
        if self.r_cur is None:
            queue = self.rd_by_id.get(rid)
            if not queue:
                self.fail(f"R beat for id {rid} with no read outstanding")
                return
            self.r_cur = queue.popleft()
            self.r_beat = 0
        burst = self.r_cur
        if rid != burst.id:
            self.fail(f"R beat id {rid} inside a burst of id {burst.id}")
        beat = burst.beats[self.r_beat]
        last = self.r_beat == burst.len
        if int(dut.s_axi_rlast.value) != int(last):
            self.fail(f"RLAST wrong on beat {self.r_beat} of id {rid}")
        self.check_r_beat(beat, rid)
        self.rd_bytes_expect += beat_bytes(beat.addr, burst.size)
        self.r_beat += 1
        if last:
            older = [b for q in self.rd_by_id.values() for b in q if b.seq < burst.seq]
            if older:
                self.passing += 1
            self.r_done_seq.append(burst.seq)
            self.r_cur = None

    def check_r_beat(self, beat, rid):
        dut = self.dut
        resp = int(dut.s_axi_rresp.value)
        data = int(dut.s_axi_rdata.value)
        if beat.resp is None:
            self.fail(f"R beat of 0x{beat.addr:x} returned before its sector was read")
        elif resp != beat.resp or data != (beat.data if beat.resp != DECERR else 0) or \
                int(dut.s_axi_ruser.value) != beat.user:
            self.fail(f"R beat 0x{beat.addr:x} id {rid}: resp {resp} user "
                      f"{int(dut.s_axi_ruser.value)}, expected {beat.resp} {beat.user}, "
                      f"data match {data == beat.data}")

    def b_burst(self):
        """The burst that this cycle's B handshake answers, None if none is outstanding."""
        bid = int(self.dut.s_axi_bid.value)
        self.b_count += 1
        self.b_cycles.append(self.cycle)
        queue = self.b_by_id.get(bid)
        if not queue:
            self.fail(f"B for id {bid} with no write outstanding")
            return None
        return queue.popleft()

    def check_bresp(self, burst, want):
        bresp = int(self.dut.s_axi_bresp.value)
        if bresp != want:
            self.fail(f"BRESP {bresp} for 0x{burst.addr:x}, expected {want}")

    def b_seen(self):
        dut = self.dut
        burst = self.b_burst()
        if burst is None:
            return
        if burst.acked + burst.local != burst.len + 1:
            self.fail(f"B for id {burst.id} before every sector was acknowledged")
        if any(b.loc is None for b in burst.beats):
            want = DECERR
        elif burst.bad or burst.err:
            want = SLVERR
        else:
            want = OKAY
        self.check_bresp(burst, want)
        want_user = burst.old if burst.atomic else 0
        if int(dut.s_axi_buser.value) != want_user:
            self.fail(f"BUSER 0x{int(dut.s_axi_buser.value):x} for 0x{burst.addr:x}, "
                      f"expected 0x{want_user:x}")

    def outstanding(self):
        return (any(self.rd_by_id.values()) or any(self.b_by_id.values())
                or self.rd_expect or self.wr_expect or self.pending_rsp or self.aw_pending)

    async def drain(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.outstanding() and self.r_cur is None:
                break
        else:
            self.fail("traffic did not drain")
        await ClockCycles(self.dut.clk, 10)

    def check_events(self):
        """Every error beat counted once under its class. The port counts the beats of one
        cycle together and gives one of their addresses, which must be an expected beat's."""
        seen = [sum(e[k] for e in self.evt_seen) for k in (0, 1)]
        want = [sum(e[k] for e in self.evt_expect) for k in (0, 1)]
        if seen != want:
            self.fail(f"events {seen[0]} DECERR and {seen[1]} SLVERR seen, "
                      f"{want[0]} and {want[1]} expected")
        left = list(self.evt_expect)
        for decerr, slverr, addr in self.evt_seen:
            match = [e for e in left if e[2] == addr and (e[0] and decerr or e[1] and slverr)]
            if not match:
                self.fail(f"event address 0x{addr:x} is no expected error beat")
                return
            left.remove(match[0])

    def finish(self, check_events=True):
        if check_events:
            self.check_events()
            if self.rd_bytes_seen != self.rd_bytes_expect:
                self.fail(f"rd_bytes {self.rd_bytes_seen}, expected {self.rd_bytes_expect}")
            if self.wr_bytes_seen != self.wr_bytes_expect:
                self.fail(f"wr_bytes {self.wr_bytes_seen}, expected {self.wr_bytes_expect}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def sp_addr(part, offset):
    return SCRATCH_BASE + part * SCRATCH_WINDOW + offset


def sp_limit():
    return 4 * SPLIT * SETS * 32


setup = PortBench.started


def read(bench, addr, beats, size=5, burst=INCR, arid=0, cache=0):
    nbytes = 1 << size
    length = beats * nbytes - (addr % nbytes)
    return bench.axi.init_read(addr, length, arid=arid, burst=AxiBurstType(burst), size=size,
                               cache=cache)


def write(bench, addr, beats, size=5, burst=INCR, awid=0, cache=0, user=0, data=None):
    nbytes = 1 << size
    length = beats * nbytes - (addr % nbytes)
    if data is None:
        data = bytes(bench.rng.getrandbits(8) for _ in range(length))
    return bench.axi.init_write(addr, data, awid=awid, burst=AxiBurstType(burst), size=size,
                                cache=cache, user=user)


async def wait_all(events):
    for event in events:
        await event.wait()


def random_target(rng, beats, size):
    span = beats << size
    if rng.random() < 0.5:
        base = rng.randrange(0, (1 << DRAM_LINEAR_LOG2) - 0x2000) & ~0xFFF
    else:
        base = sp_addr(rng.randrange(NUM_PARTS), rng.randrange(0, sp_limit() - 0x1000) & ~0xFFF)
    offset = rng.randrange(0, max(1, 0x1000 - span))
    return base + offset


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_first_access_after_init(dut):
    """No transfer before init_done, then an access in the first cycle it is allowed."""
    bench = PortBench(dut, 1)
    await bench.start()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    read_event = read(bench, sp_addr(0, 0x40), 1)
    write_event = write(bench, sp_addr(1, 0x80), 1)
    await ClockCycles(dut.clk, 40)
    assert bench.ar_seq == 0, "read address taken before init_done"
    dut.init_done.value = 1
    await wait_all([read_event, write_event])
    await bench.drain()
    assert bench.ar_seq == 1 and bench.b_count == 1
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_burst_types(dut):
    """Every burst type, size, alignment and a spread of lengths, written then read back."""
    bench = await setup(dut, 2)
    bench.backpressure()
    rng = bench.rng
    cases = []
    for size in range(6):
        for burst in (FIXED, INCR, WRAP):
            lengths = (2, 4, 8, 16) if burst == WRAP else (1, 2, 3, 7, 16, 33, 256)
            for beats in lengths:
                if burst != INCR and beats > 16:
                    continue
                addr = random_target(rng, beats, size)
                if burst == WRAP:
                    addr &= ~((1 << size) - 1)
                elif rng.random() < 0.5:
                    addr = (addr & ~31) + rng.randrange(32)
                cases.append((addr, beats, size, burst))
    events = []
    for n, (addr, beats, size, burst) in enumerate(cases):
        events.append(write(bench, addr, beats, size, burst, awid=n % 4, cache=rng.randrange(16)))
    await wait_all(events)
    events = []
    for n, (addr, beats, size, burst) in enumerate(cases):
        events.append(read(bench, addr, beats, size, burst, arid=n % 4, cache=rng.randrange(16)))
    await wait_all(events)
    await bench.drain()
    dut._log.info("%d bursts, %d R beats, %d B", len(cases), bench.r_beats, bench.b_count)
    assert bench.b_count == bench.ar_seq >= len(cases)
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_decerr_in_burst(dut):
    """Decode errors in the middle of bursts complete in order with DECERR and zero data."""
    bench = await setup(dut, 3)
    bench.backpressure()
    edge = sp_limit()
    cases = [
        (sp_addr(0, edge - 4 * 32), 8, 5),
        (sp_addr(1, edge - 3 * 32 + 8), 16, 4),
        ((1 << DRAM_LINEAR_LOG2) - 5 * 32, 12, 5),
        (sp_addr(NUM_PARTS, 0), 4, 5),
        (0x08_0000_0000, 2, 5),
    ]
    events = []
    for n, (addr, beats, size) in enumerate(cases):
        events.append(write(bench, addr, beats, size, awid=n))
        events.append(read(bench, addr, beats, size, arid=n))
    await wait_all(events)
    await bench.drain()
    assert sum(1 for e in bench.evt_expect if e[0]) >= 30
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_chunk_crossing_slices(dut):
    """Transfers across two 2 KiB chunk boundaries under one ID: from one slice to the other slice of
    a partition, then, past the 4 KiB boundary that splits the burst, into another partition."""
    bench = await setup(dut, 12, max_delay=40)
    bench.backpressure()
    rng = bench.rng
    for n in range(16):
        # chunk x has a zero low group, so x, x + 1 and x + 2 fold to f, f ^ 1 and f ^ 2
        chunk = rng.randrange(1 << (DRAM_LINEAR_LOG2 - 11 - CHAN_LOG2)) << CHAN_LOG2
        first = AMAP.dram_linear(chunk << 11).part
        want = [first, first ^ 1, first ^ 2]
        assert want[0] // 2 == want[1] // 2 != want[2] // 2
        start = (chunk << 11) + 2048 - rng.randrange(1, 8) * 32
        beats = (chunk << 11) + 4096 - start + 32 * rng.randrange(1, 8)
        bench.loc_log = []
        await write(bench, start, beats // 32, awid=n % 4, cache=rng.randrange(16)).wait()
        await read(bench, start, beats // 32, arid=n % 4, cache=rng.randrange(16)).wait()
        for stream in ("write", "read"):
            channels = [loc[1] for what, loc in bench.loc_log if what == stream]
            order = [c for i, c in enumerate(channels) if i == 0 or c != channels[i - 1]]
            assert order == want, f"{stream} sectors of 0x{start:x} went to channels {order}, expected {want}"
    await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_ids_order_and_passing(dut):
    """Many ids with random latency: per-id order holds and other ids pass."""
    bench = await setup(dut, 4, max_delay=60)
    bench.backpressure(valid_gap=0.1, ready_gap=0.2)
    rng = bench.rng
    events = []
    for n in range(160):
        beats = rng.choice((1, 1, 2, 4, 8))
        addr = random_target(rng, beats, 5)
        txn_id = rng.randrange(6)
        if rng.random() < 0.5:
            events.append(read(bench, addr, beats, arid=txn_id))
        else:
            events.append(write(bench, addr, beats, awid=txn_id))
    await wait_all(events)
    await bench.drain()
    dut._log.info("read bursts that passed an older burst: %d", bench.passing)
    assert bench.passing > 0, "no read burst ever passed an older one"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_outstanding_limit(dut):
    """64 sectors in flight each way and no more, then everything completes."""
    bench = await setup(dut, 5, req_ready_rate=1.0)
    bench.hold = True
    events = []
    for n in range(12):
        events.append(read(bench, sp_addr(0, n * 0x400), 8, arid=n))
        events.append(write(bench, sp_addr(1, n * 0x400), 8, awid=n))
    await ClockCycles(dut.clk, 400)
    dut._log.info("in flight: %d reads, %d writes", len(bench.rd_tags), len(bench.wr_tags))
    assert len(bench.rd_tags) == OUTSTANDING, f"{len(bench.rd_tags)} reads in flight"
    assert len(bench.wr_tags) == OUTSTANDING, f"{len(bench.wr_tags)} writes in flight"
    bench.hold = False
    await wait_all(events)
    await bench.drain()
    assert bench.max_rd_out == OUTSTANDING and bench.max_wr_out == OUTSTANDING
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_burst_behind_late_slots(dut):
    """Past 64 read sectors, a burst of ID 1 whose first sector returns early waits for the older
    bursts of ID 0, whose data is late and which hold the slots its other sectors need. A burst
    longer than 64 sectors still starts once no older burst waits."""
    bench = await setup(dut, 21, req_ready_rate=1.0, min_delay=4, max_delay=8)
    bench.late = {0: 300}
    cases = [
        ("scratchpad", [(sp_addr(0, 0), 2), (sp_addr(0, 0x100), 6), (sp_addr(0, 0x400), 55)],
         (sp_addr(1, 0x800), 8)),
        ("decode error", [(0x4_0000, 8), (0x4_1000, 55)], (sp_addr(NUM_PARTS, 0), 8)),
        ("long burst", [(sp_addr(0, 0x1000), 4)], (sp_addr(1, 0x1000), 100)),
    ]
    for name, older, (addr, beats) in cases:
        start = bench.r_beats
        for older_addr, older_beats in older:
            read(bench, older_addr, older_beats, arid=0)
        read(bench, addr, beats, arid=1)
        want = sum(n for _, n in older) + beats
        await ClockCycles(dut.clk, 20)
        await bench.drain(limit=2000)
        dut._log.info("%s: %d of %d R beats, in flight %d", name, bench.r_beats - start, want,
                      len(bench.rd_tags))
        assert not bench.errors, f"{name}: {bench.errors[0]}"
        assert bench.r_beats - start == want, f"{name}: {bench.r_beats - start} of {want} R beats"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_atomics(dut):
    """Well-formed atomics reach the partition with their lanes, malformed ones do not."""
    bench = await setup(dut, 6)
    bench.backpressure()
    rng = bench.rng
    events = []
    good = 0
    for n in range(60):
        op = rng.randrange(1, 8)
        size = rng.choice((2, 3))
        base = sp_addr(rng.randrange(NUM_PARTS), 0x200) if n % 2 else 0x1000
        addr = base + rng.randrange(32 >> size) * (1 << size)
        data = rng.getrandbits(8 * 32)
        if op == 7 and rng.random() < 0.5:
            addr = base
        payload = (data >> (8 * (addr % 32))).to_bytes(32, "little")[:1 << size]
        events.append(bench.axi.init_write(addr, payload, awid=n % 3, size=size, user=op))
        good += 1
    bad_cases = [
        (sp_addr(0, 0x300), 8, 2, 1),
        (sp_addr(0, 0x302), 4, 2, 1),
        (sp_addr(1, 0x304), 8, 3, 6),
        (0x2000, 2, 1, 4),
        (0x2000, 16, 4, 2),
        (0x2000, 4, 2, 9),
        (0x2000, 8, 3, 15),
        (sp_addr(0, 0x300), 64, 3, 1),
    ]
    for addr, nbytes, size, op in bad_cases:
        payload = bytes(rng.getrandbits(8) for _ in range(nbytes))
        events.append(bench.axi.init_write(addr, payload, awid=3, size=size, user=op))
    await wait_all(events)
    await bench.drain()
    assert bench.req_count[REQ_ATOMIC] == good, f"{bench.req_count[REQ_ATOMIC]} atomics issued"
    assert sum(1 for e in bench.evt_expect if e[1]) >= len(bad_cases)
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_sector_errors(dut):
    """Partition errors and poison come back per beat and per burst."""
    bench = await setup(dut, 7, err_rate=0.15)
    bench.backpressure()
    rng = bench.rng
    events = []
    for n in range(40):
        beats = rng.choice((1, 4, 8))
        addr = random_target(rng, beats, 5)
        events.append(write(bench, addr, beats, awid=n % 2))
        events.append(read(bench, addr, beats, arid=n % 2))
        if n % 4 == 0:
            # decode errors on the read side race the write error events
            events.append(read(bench, 0x40_0000_0000 + n * 256, beats, arid=2))
    await wait_all(events)
    await bench.drain()
    assert any(e == (0, 1, e[2]) for e in bench.evt_expect), "no write error acknowledged"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_read_error_events(dut):
    """Read beats answered SLVERR because of a row in hand-over, poison in either half or a
    DRAM read error are error events of the port, one a beat with the beat address."""
    bench = await setup(dut, 31)
    faults = ((0, 0), (1, 0), (0, 1), (0, 2), (0, 3), (1, 3))
    bench.rd_fault = lambda rng: rng.choice(faults)
    bench.backpressure()
    rng = bench.rng
    events = []
    for n in range(48):
        beats = rng.choice((1, 2, 4, 8))
        size = rng.choice((4, 5, 5))
        addr = random_target(rng, beats, size)
        events.append(read(bench, addr, beats, size=size, arid=n % 3))
    await wait_all(events)
    await bench.drain()
    want = sorted(bench.evt_expect)
    seen = sorted(bench.evt_seen)
    dut._log.info("%d read beats answered SLVERR, %d error events seen", len(want), len(seen))
    assert len(want) >= 100, "too few error beats drawn"
    # reads alone get at most one sector response a cycle, so each event is one beat
    assert seen == want, f"{len(seen)} error events seen, {len(want)} expected"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset under traffic, then an access in the first cycle after reset and init_done."""
    bench = await setup(dut, 8)
    bench.backpressure()
    rng = bench.rng
    for n in range(30):
        addr = random_target(rng, 8, 5)
        read(bench, addr, 8, arid=n % 4)
        write(bench, addr, 8, awid=n % 4)
    await ClockCycles(dut.clk, 150)
    await bench.reset(init_delay=1)
    bench.no_backpressure()
    await RisingEdge(dut.clk)
    events = [read(bench, sp_addr(0, 0x20), 1, arid=1), write(bench, sp_addr(1, 0x40), 1, awid=1)]
    await wait_all(events)
    await bench.drain()
    assert bench.ar_seq == 1 and bench.b_count == 1
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_throughput(dut):
    """One sector per cycle each way in steady state, with no bubble between bursts."""
    bench = await setup(dut, 9, req_ready_rate=1.0, min_delay=6, max_delay=6)
    for direction, beats in (("read", 4), ("write", 4), ("read", 1)):
        events = []
        for n in range(192 // beats):
            addr = sp_addr(n % NUM_PARTS, (n * 0x100) % sp_limit())
            if direction == "read":
                events.append(read(bench, addr, beats, arid=n % 3))
            else:
                events.append(write(bench, addr, beats, awid=n % 3))
        start = len(bench.req_cycles)
        rstart = len(bench.r_cycles)
        await wait_all(events)
        await bench.drain()
        cycles = bench.req_cycles[start:]
        window = cycles[32:-32]
        span = window[-1] - window[0] + 1
        dut._log.info("%s: %d sectors in %d cycles", direction, len(window), span)
        assert span == len(window), f"{direction} bubbles: {len(window)} sectors in {span} cycles"
        if direction == "read":
            rwin = bench.r_cycles[rstart + 32:-32]
            assert rwin[-1] - rwin[0] + 1 == len(rwin), "R channel has bubbles"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_mixed_throughput(dut):
    """Reads and writes together move one read sector and one write sector every cycle."""
    bench = await setup(dut, 11, req_ready_rate=1.0, min_delay=6, max_delay=6)
    beats = 4
    events = []
    for n in range(256 // beats):
        offset = (n * 0x100) % sp_limit()
        events.append(read(bench, sp_addr(n % NUM_PARTS, offset), beats, arid=n % 3))
        events.append(write(bench, sp_addr((n + 1) % NUM_PARTS, offset), beats, awid=n % 3))
    await wait_all(events)
    await bench.drain()
    reads = bench.stream_cycles["rd"]
    writes = bench.stream_cycles["wr"]
    first = max(reads[0], writes[0]) + 32
    last = min(reads[-1], writes[-1]) - 32
    span = last - first + 1
    read_count = sum(first <= c <= last for c in reads)
    write_count = sum(first <= c <= last for c in writes)
    dut._log.info("mixed: %d read and %d write sectors in %d cycles (%.2f and %.2f a cycle)",
                  read_count, write_count, span, read_count / span, write_count / span)
    assert span >= 128, f"reads and writes overlapped for only {span} cycles"
    assert read_count == span and write_count == span, \
        f"{read_count} reads and {write_count} writes in {span} cycles"
    bench.finish()


def steady_rate(cycles, first, last):
    count = sum(first <= c <= last for c in cycles)
    return count, count / (last - first + 1)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_single_beat_duplex(dut):
    """Back-to-back single-beat reads and writes with random IDs move one sector a cycle each way."""
    bench = await setup(dut, 13, req_ready_rate=1.0, min_delay=6, max_delay=6)
    events = []
    for n in range(384):
        offset = bench.rng.randrange(sp_limit() // 32) * 32
        events.append(read(bench, sp_addr(bench.rng.randrange(NUM_PARTS), offset), 1,
                           arid=bench.rng.randrange(1 << 8)))
        offset = bench.rng.randrange(sp_limit() // 32) * 32
        events.append(write(bench, sp_addr(bench.rng.randrange(NUM_PARTS), offset), 1,
                            awid=bench.rng.randrange(1 << 8)))
    await wait_all(events)
    await bench.drain()

    # steady state, clear of the ramp at either end
    streams = {"read requests": bench.stream_cycles["rd"], "write requests": bench.stream_cycles["wr"],
               "R beats": bench.r_cycles, "B responses": bench.b_cycles}
    first = max(cycles[0] for cycles in streams.values()) + 32
    last = min(cycles[-1] for cycles in streams.values()) - 32
    assert last - first + 1 >= 256, f"streams overlapped for only {last - first + 1} cycles"
    for name, cycles in streams.items():
        count, rate = steady_rate(cycles, first, last)
        dut._log.info("single-beat %s: %d in %d cycles, %.3f a cycle", name, count,
                      last - first + 1, rate)
        assert rate == 1.0, f"{name} at {rate:.3f} a cycle"
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_class_change(dut):
    """A class change stops intake, drains the best-effort engine, then switches."""
    bench = await setup(dut, 10, req_ready_rate=1.0)
    bench.backpressure(valid_gap=0.0, ready_gap=0.3)
    bench.hold = True
    events = []
    for n in range(8):
        events.append(read(bench, sp_addr(0, n * 0x100), 4, arid=n % 2))
        events.append(write(bench, sp_addr(1, n * 0x100), 4, awid=n % 2))
    for _ in range(200):
        await RisingEdge(dut.clk)
        if bench.ar_seq == 8 and sum(len(q) for q in bench.b_by_id.values()) == 8:
            break
    dut.cfg_reserved.value = 1
    await ClockCycles(dut.clk, 2)
    for _ in range(50):
        await RisingEdge(dut.clk)
        assert not int(dut.dut.mode_rsv.value), "class switched with sectors in flight"
        assert not int(dut.s_axi_arready.value) and not int(dut.s_axi_awready.value), \
            "address taken while draining"
    bench.hold = False
    await wait_all(events)
    await bench.drain()
    for _ in range(20):
        await RisingEdge(dut.clk)
        if int(dut.dut.mode_rsv.value):
            break
    assert int(dut.dut.mode_rsv.value), "class did not switch after the drain"
    dut.cfg_reserved.value = 0
    for _ in range(50):
        await RisingEdge(dut.clk)
        if not int(dut.dut.mode_rsv.value):
            break
    assert not int(dut.dut.mode_rsv.value), "class did not switch back"
    events = [read(bench, sp_addr(0, 0x40), 2, arid=3), write(bench, 0x3000, 2, awid=3)]
    await wait_all(events)
    await bench.drain()
    bench.finish()
