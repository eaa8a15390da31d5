from collections import deque

import cocotb

from glg_env import TestFailure, allocating
from glg_model import burst_beats, merge_bresp
from glg_model.addrmap import OKAY, SLVERR
from glg_model.params import RSV_AR_CONT, RSV_AR_DECODE
from rsv_env import RsvDriver, RsvEnv
from rsv_stim import Burst, one_slot_table, rand_data
from test_rsv_sweep import check_reads, preload, random_bursts
from test_rsv_top import check_quiet, clear_counters, measure_leads, setup

CLASS_ACTIVE = 0x01C
# best-effort bursts of the switching port use IDs from here, reserved ones stay below
BE_ID = 0x80
DRAM_SECTOR = 0x0000_2000


class BeBurst(Burst):
    def __init__(self, addr, length, size, burst, txid, cache, user=0):
        super().__init__(addr, length, size, burst, txid, cache, user)
        self.expected = []
        self.wdata = []
        self.wstrb = []
        self.resp = OKAY
        self.old = None
        self.beats = 0
        self.done = False


class SwitchingDriver(RsvDriver):
    """Cycle-exact driver of a port whose class changes. While best_effort is set it presents its own
    bursts and checks their responses against the reference model in AXI order per ID, and the timing
    model sees only the reserved sectors and responses still due from before the change."""

    def __init__(self, env, port, timing):
        super().__init__(env, port, timing)
        self.buser = getattr(env.dut, "s%d_axi_buser" % port)
        self.best_effort = False
        self.be_ar = deque()
        self.be_aw = deque()
        self.be_w = deque()
        self.be_reads = {}
        self.be_writes = {}
        self.be_current = None
        self.be_outstanding = 0
        self.be_done = 0

    # best-effort issue
    def be_read(self, addr, length=0, size=5, burst=1, txid=BE_ID, cache=0):
        model = self.env.model
        b = BeBurst(addr, length, size, burst, txid, cache)
        for beat in burst_beats(addr, length, size, burst):
            b.expected.append((beat, model.read(self.port, beat.addr, alloc=allocating(cache))))
        self.be_ar.append(b)
        self.be_outstanding += 1
        return b

    def be_write(self, addr, data, strbs=None, length=None, size=5, burst=1, txid=BE_ID, cache=0, user=0):
        model = self.env.model
        length = len(data) - 1 if length is None else length
        b = BeBurst(addr, length, size, burst, txid, cache, user)
        beats = burst_beats(addr, length, size, burst)
        b.wdata = list(data)
        b.wstrb = list(strbs) if strbs is not None else [beat.lanes for beat in beats]
        alloc = allocating(cache)
        if user:
            b.resp, b.old = model.atomic(self.port, addr, user, length, size, data[0], alloc=alloc)
        else:
            b.resp = merge_bresp([model.write(self.port, beat.addr, b.wdata[k], b.wstrb[k], alloc=alloc)
                                  for k, beat in enumerate(beats)])
        self.be_aw.append(b)
        for k in range(length + 1):
            self.be_w.append((b, k))
        self.be_outstanding += 1
        return b

    def be_idle(self):
        return not self.be_outstanding

    def error(self, text):
        self.env.errors.append("port %d, cycle %d: %s" % (self.port, self.env.cycle, text))

    # one cycle
    def drive(self, cycle):
        if not self.best_effort:
            return super().drive(cycle)
        ar = self.be_ar[0] if self.be_ar else None
        aw = self.be_aw[0] if self.be_aw else None
        w = self.be_w[0] if self.be_w else None
        self.put_channels(ar, aw, w, ar_cache=ar.cache if ar else 0, aw_cache=aw.cache if aw else 0)
        self.put("rready", 1)
        self.put("bready", 1)

    def sample(self, cycle, levels):
        if not self.best_effort:
            return super().sample(cycle, levels)
        d = self.driven
        p = self.port
        if d["arvalid"] and levels["arready"] >> p & 1:
            b = self.be_ar.popleft()
            self.be_reads.setdefault(b.txid, deque()).append(b)
        if d["awvalid"] and levels["awready"] >> p & 1:
            b = self.be_aw.popleft()
            self.be_writes.setdefault(b.txid, deque()).append(b)
        if d["wvalid"] and levels["wready"] >> p & 1:
            self.be_w.popleft()

        # reserved reads accepted before the change still book their sectors
        t = self.timing
        t.step(cycle, 0, 0, 0, 0, 0, 0)
        late = False
        rvalid = levels["rvalid"] >> p & 1
        rid = int(self.rid.value) if rvalid else None
        if rvalid and rid >= BE_ID:
            self._be_r(rid)
            if t.r_expect:
                late |= t.check_r(cycle, 0, 1, 0, 0, 0, 0, 0)
        elif rvalid or t.r_expect:
            if rvalid:
                late |= t.check_r(cycle, 1, 1, int(self.rdata.value), int(self.rresp.value), int(self.rlast.value),
                                  int(self.ruser.value), rid)
            else:
                late |= t.check_r(cycle, 0, 1, 0, 0, 0, 0, 0)
        bvalid = levels["bvalid"] >> p & 1
        bid = int(self.bid.value) if bvalid else None
        if bvalid and bid >= BE_ID:
            self._be_b(bid)
            if t.b_expect:
                late |= t.check_b(cycle, 0, 1, 0, 0)
        elif bvalid or t.b_expect:
            late |= t.check_b(cycle, bvalid, 1, int(self.bresp.value) if bvalid else 0, bid or 0)
        return late

    def _be_r(self, rid):
        queue = self.be_reads.get(rid)
        if self.be_current is not None and self.be_current.txid != rid:
            self.error("R beat of ID 0x%x inside burst of ID 0x%x" % (rid, self.be_current.txid))
        if not queue:
            self.error("best-effort R beat with ID 0x%x and no read outstanding" % rid)
            return
        b = queue[0]
        self.be_current = b
        k = b.beats
        beat, exp = b.expected[k]
        data, resp, last = int(self.rdata.value), int(self.rresp.value), int(self.rlast.value)
        poison = int(self.ruser.value) & 1
        where = "best-effort read 0x%x beat %d (0x%x)" % (b.addr, k, beat.addr)
        if exp.poison:
            if resp != SLVERR or not poison:
                self.error("%s: poisoned sector answered RRESP %d RUSER %d" % (where, resp, poison))
        elif resp != exp.resp or poison:
            self.error("%s: RRESP %d RUSER %d, expected RRESP %d" % (where, resp, poison, exp.resp))
        elif exp.checkable:
            mask = 0
            for j in range(32):
                if beat.lanes >> j & 1:
                    mask |= 0xFF << (8 * j)
            if (data ^ exp.data) & mask:
                self.error("%s: data 0x%064x, expected 0x%064x" % (where, data & mask, exp.data & mask))
        if last != (k == b.length):
            self.error("%s: RLAST %d" % (where, last))
        b.beats += 1
        if k == b.length or last:
            queue.popleft()
            self.be_current = None
            self._be_finish(b)

    def _be_b(self, bid):
        queue = self.be_writes.get(bid)
        if not queue:
            self.error("best-effort B with ID 0x%x and no write outstanding" % bid)
            return
        b = queue.popleft()
        resp, old = int(self.bresp.value), int(self.buser.value)
        if resp != b.resp:
            self.error("best-effort write 0x%x: BRESP %d, expected %d" % (b.addr, resp, b.resp))
        elif b.user and b.old is not None and old != b.old:
            self.error("best-effort atomic 0x%x: BUSER 0x%x, expected old value 0x%x" % (b.addr, old, b.old))
        self._be_finish(b)

    def _be_finish(self, b):
        b.done = True
        self.be_outstanding -= 1
        self.be_done += 1


class ClassEnv(RsvEnv):
    driver_class = SwitchingDriver

    def idle(self):
        return super().idle() and all(d.be_idle() for d in self.drivers.values())


async def check_class(env, reserved, what):
    active = await env.apb.read_ok(CLASS_ACTIVE)
    if active & 0xFFFF != reserved:
        env.errors.append("%s: CLASS_ACTIVE 0x%x, RESERVED 0x%x expected" % (what, active, reserved))


async def to_best_effort(env, driver, what):
    """Frame start that makes port 0 best effort, in the cycle after its last reserved AR was taken."""
    t = env.timing[0]
    if t.ar_queue or t.aw_queue or t.w_pending:
        raise TestFailure("%s: reserved requests not yet taken at the class change" % what)
    at = env.cycle + 1
    env.pulse(at, "frame")
    await env.until(at)
    driver.best_effort = True
    in_flight = len(t.r_expect) + (t.reading.length + 1 - t.read_next if t.reading else 0)
    await env.until(at + 24)
    await check_class(env, 0, what)
    return at, in_flight


async def to_reserved(env, driver, what, table_part=None, table=None):
    """Class, and a slot table when given, armed and applied by one frame start."""
    await env.drain()
    driver.best_effort = False
    if table is not None:
        await env.program_part(table_part, table=table)
    await env.program_class(1)
    at = await env.frame()
    await check_class(env, 1, what)
    return at


async def reserved_run(env, part, first, sectors, first_beats, what):
    """Read bursts from sector first of a partition: one of first_beats beats, then bursts of 1 to 8
    beats that each continue the one before, all queued in one cycle. The first AR is the first since
    the port became reserved, so it must not be taken as continuing, and the rest must be, each in the
    first cycle its sector 0 can be booked from the cycle after it is first valid."""
    d = env.drivers[0]
    rng = env.rng
    addrs = [env.scratch(part, n) for n in range(first + first_beats, first + sectors)]
    bursts = [(env.scratch(part, first), first_beats)] + random_bursts(rng, addrs, min_beats=1)
    await clear_counters(env, (0,))
    begin = env.cycle + 4
    reads = [d.read(addr, length=beats - 1, txid=rng.randrange(BE_ID), start=begin) for addr, beats in bursts]
    await env.drain()
    head = reads[0]
    if head.handshake is None or head.ready_at is None:
        raise TestFailure("%s: first AR after the change not taken where it could be booked" % what)
    wait = head.handshake - head.ready_at
    env.dut._log.info("CLASS %s: first AR 0x%x of %d beats valid in cycle %d, first bookable %d, taken %d "
                      "(%d cycles after it, bound %d), %d continuing bursts, waits %s",
                      what, head.addr, head.length + 1, head.valid_from, head.ready_at, head.handshake, wait,
                      RSV_AR_DECODE, len(reads) - 1, sorted({b.handshake - b.ready_at for b in reads[1:]}))
    if head.continues:
        env.errors.append("%s: the model takes the first AR after the change as continuing" % what)
    if head.handshake < head.first_valid + RSV_AR_DECODE:
        env.errors.append("%s: first AR taken %d cycles after it was valid, as a continuing AR"
                          % (what, head.handshake - head.first_valid))
    if wait > RSV_AR_DECODE:
        env.errors.append("%s: first AR taken %d cycles after its first bookable cycle, bound %d"
                          % (what, wait, RSV_AR_DECODE))
    for b in reads[1:]:
        if not b.continues or b.ready_at is None or b.handshake != max(b.ready_at, b.first_valid + RSV_AR_CONT):
            env.errors.append("%s: burst 0x%x (continues %s) taken in cycle %d, first bookable %s"
                              % (what, b.addr, b.continues, b.handshake, b.ready_at))
    if len(reads) < 4:
        env.errors.append("%s: only %d bursts" % (what, len(reads)))
    check_reads(env, 0, reads, what)
    await check_quiet(env, (0,), what)
    return reads


@cocotb.test()
async def class_change_reserved_reads(dut):
    """port 0 changes between reserved and best effort: reserved reads in flight complete exactly, best-effort
    accesses follow the best-effort rules, and the first reserved AR after each change is taken as not continuing,
    within five cycles of its first bookable cycle, with the continuing bursts after it taken from the cycle after
    they are first valid"""
    env = ClassEnv(dut, (0,), seed=301)
    await setup(env, {0: one_slot_table((0,)), 1: one_slot_table((0,))}, reserved=(0,))
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    await preload(env, (0,), [env.scratch(0, n) for n in range(512)] + [env.scratch(1, n) for n in range(256)])

    # reserved run ending at sector 159, the class change armed ahead and pulsed after its last AR
    what = "reserved to best effort"
    await env.program_class(0)
    await clear_counters(env, (0,))
    begin = env.cycle + 4
    bursts = random_bursts(env.rng, [env.scratch(0, n) for n in range(96)], min_beats=1)
    bursts += [(env.scratch(0, 96), 32), (env.scratch(0, 128), 32)]
    reads = [d.read(addr, length=beats - 1, txid=env.rng.randrange(BE_ID), start=begin) for addr, beats in bursts]
    while reads[-1].handshake is None:
        if env.cycle > begin + 2000:
            raise TestFailure("%s: the last reserved AR was not taken within 2,000 cycles" % what)
        await env.clocks(1)
    at, in_flight = await to_best_effort(env, d, what)
    env.dut._log.info("CLASS %s: frame start in cycle %d with %d reserved beats still due", what, at, in_flight)
    if in_flight < 16:
        env.errors.append("%s: only %d reserved beats in flight at the frame start" % (what, in_flight))

    # best effort while the last reserved beats return, then accesses a reserved port is refused
    early = d.be_read(env.scratch(0, 200), length=7, txid=BE_ID)
    await env.drain()
    check_reads(env, 0, reads, what)
    await check_quiet(env, (0,), what)
    if not early.done:
        env.errors.append("%s: best-effort read during the reserved beats did not complete" % what)
    writes = [
        d.be_write(env.scratch(0, 600), [rand_data(env.rng) for _ in range(8)], txid=BE_ID + 1),
        d.be_write(env.scratch(0, 608), [rand_data(env.rng)], strbs=[0x0000_FFF3], txid=BE_ID + 1),
        d.be_write(env.scratch(0, 609) + 8, [rand_data(env.rng)], size=2, user=1, txid=BE_ID + 2),
        d.be_write(DRAM_SECTOR, [rand_data(env.rng)], txid=BE_ID + 3),
    ]
    if any(b.resp != OKAY for b in writes):
        env.errors.append("%s: the model refuses a best-effort write, atomic or DRAM access: %s"
                          % (what, [b.resp for b in writes]))
    await env.drain()
    d.be_read(env.scratch(0, 600), length=9, txid=BE_ID)
    d.be_read(DRAM_SECTOR, txid=BE_ID + 3)
    # the last best-effort read ends where the next reserved run starts
    d.be_read(env.scratch(0, 152), length=7, txid=BE_ID + 1)
    await env.drain()

    # best effort to reserved by the class alone: the first AR starts in the sector after the last
    # beat of both the last reserved and the last best-effort read
    what = "best effort to reserved, class only"
    await to_reserved(env, d, what)
    await reserved_run(env, 0, 160, 96, 8, what)

    # and back, where the first AR is a single beat after the last best-effort read, in a partition
    # whose new table comes with the class
    what = "reserved to best effort, idle"
    await env.program_class(0)
    await to_best_effort(env, d, what)
    d.be_read(env.scratch(1, 40), length=7, txid=BE_ID + 2)
    await env.drain()
    what = "best effort to reserved, class and table"
    await to_reserved(env, d, what, table_part=1, table=one_slot_table((0,), first_slot=2))
    await reserved_run(env, 1, 48, 72, 1, what)

    # and once more, where the first AR continues only the last reserved read
    what = "reserved to best effort, other partition"
    await env.program_class(0)
    await to_best_effort(env, d, what)
    d.be_read(env.scratch(0, 300), length=15, txid=BE_ID)
    await env.drain()
    what = "best effort to reserved, after the last reserved read"
    await to_reserved(env, d, what)
    await reserved_run(env, 1, 120, 64, 4, what)

    env.dut._log.info("CLASS %d best-effort bursts of the switching port checked", d.be_done)
    env.check()
