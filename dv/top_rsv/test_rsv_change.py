from collections import deque

import cocotb

from glg_env import TestFailure, allocating
from glg_model import burst_beats, merge_bresp
from glg_model.addrmap import SLVERR
from glg_model.params import RSV_AR_DECODE, RSV_RD_LAT, RSV_WR_LAT
from glg_model.rsv_timing import RsvBurst
from rsv_env import RsvEnv
from rsv_load import BeLoad, dram_region, scratch_region
from rsv_stim import Burst, one_slot_table, rand_data
from test_rsv_class import BeBurst, SwitchingDriver, check_class
from test_rsv_sweep import preload
from test_rsv_top import measure_leads, setup

# first cycle after a frame start pulse whose address handshakes may no longer have the old class
CLASS_DRAIN = 3
# the new class takes addresses no earlier than this many cycles after the pulse, and this many after
# the last response of the old class is taken
CLASS_EARLIEST = 5
CLASS_AFTER_LAST = 3
# counts_from of a reserved AR whose class change has not finished draining
NOT_YET = 1 << 40
# DRAM-space sectors of the switching port, away from the regions of the best-effort load
DRAM_SECTOR = 0x0100_0000


class Request(Burst):
    """One AR or AW of the switching port, with its class once it is known."""

    def __init__(self, write, addr, length, size, burst, txid, cache, release, data=None, strb=None):
        super().__init__(addr, length, size, burst, txid, cache)
        self.write = write
        self.release = release
        self.wdata = list(data or [])
        self.wstrb = list(strb or [])
        self.reserved = None
        self.rsv = None
        self.be = None
        self.handshake = None
        self.moved = False
        self.restored = False

    @property
    def valid_from(self):
        return self.rsv.valid_from

    @property
    def first_w(self):
        return self.rsv.first_w


class ChangeDriver(SwitchingDriver):
    """Cycle-exact driver of a port whose class changes while requests wait on its channels.

    Each request is issued with the class a handshake would have in that cycle, and the requests still
    waiting when the change drains are moved to the new class. Reserved requests go through the timing
    model, best-effort ones are checked against the reference model in AXI order per ID, and every
    handshake is checked against the class of its cycle.
    """

    def __init__(self, env, port, timing):
        super().__init__(env, port, timing)
        self.reserved_class = True
        self.change = None
        self.start_new = None
        self.ar_wait = deque()
        self.aw_wait = deque()
        self.w_wait = deque()
        self.open = 0
        self.last_done = -100
        self.requests = []
        # second frame start and its outcomes
        self.restore = None
        self.outcomes = []
        self.next_sector = None
        self.bound_next = None
        self.settled = None

    # class of a handshake
    def class_at(self, cycle):
        """True or False for the class of an address handshake in cycle, None while a change drains."""
        if self.change is None:
            return self.reserved_class
        pulse, new = self.change
        if cycle < pulse + CLASS_DRAIN:
            return not new
        if self.start_new is not None and cycle >= self.start_new:
            return new
        return None

    def class_change(self, pulse, reserved):
        if self.change is not None:
            raise TestFailure("a class change of port %d is still draining" % self.port)
        self.change = (pulse, reserved)
        self.start_new = None

    def class_restore(self, pulse):
        if self.change is None or self.restore is not None:
            raise TestFailure("port %d has no class change for a frame start to restore" % self.port)
        self.restore = pulse

    def _restore(self, cycle):
        """Second frame start, in its cycle t' + 3: drops the change while it drains, and otherwise
        begins a change of its own back to the old class."""
        second = self.restore
        self.restore = None
        if self.change is None:
            pulse, start_new = self.settled
            self.outcomes.append(("completed", pulse, second, start_new))
            self.change = (second, not self.reserved_class)
            self.start_new = None
            return
        pulse, new = self.change
        if self.start_new is not None and self.start_new <= cycle:
            self.outcomes.append(("completed", pulse, second, self.start_new))
            self.reserved_class = new
            self.change = (second, not new)
            self.start_new = None
            return
        self.outcomes.append(("dropped", pulse, second, self.start_new))
        self.env.dut._log.info("CHANGE port %d: frame start %d drops the change of frame start %d, old class "
                               "from %d", self.port, second, pulse, cycle)
        old = not new
        self.change = None
        self.start_new = None
        self.reserved_class = old
        for req in list(self.ar_wait) + list(self.aw_wait):
            if req.reserved != old:
                self._assign(req, old)
                req.restored = True
        if not old:
            return

        # the port never left the reserved class, so an AR may still continue the last reserved read,
        # and the next AR gets the bounds of one held at the open-burst limit
        t = self.timing
        t.read_next_sector = self.next_sector
        for b in t.ar_queue:
            b.counts_from = cycle
        if t.ar_queue:
            t.ar_queue[0].limit_held = True
        else:
            self.bound_next = cycle

    # issue
    def read(self, addr, length=0, size=5, burst=1, txid=0, cache=0, start=None, tag=None):
        req = Request(False, addr, length, size, burst, txid, cache, self.env.cycle if start is None else start)
        self._assign(req, self._issue_class())
        if req.reserved and self.bound_next is not None:
            req.rsv.counts_from = self.bound_next
            req.rsv.limit_held = True
            self.bound_next = None
        self.ar_wait.append(req)
        self.requests.append(req)
        return req

    def write(self, addr, data, strb=None, length=None, size=5, burst=1, txid=0, cache=0, user=0, start=None,
              tag=None, w_start=None):
        length = len(data) - 1 if length is None else length
        release = self.env.cycle if start is None else start
        if strb is None:
            strb = [beat.lanes for beat in burst_beats(addr, length, size, burst)]
        req = Request(True, addr, length, size, burst, txid, cache, release, data, strb)
        self._assign(req, self._issue_class())
        self.aw_wait.append(req)
        w_release = max(release, w_start or 0)
        for k in range(length + 1):
            self.w_wait.append((req, k, w_release))
        self.requests.append(req)
        return req

    def _issue_class(self):
        cls = self.class_at(self.env.cycle)
        return self.change[1] if cls is None else cls

    def _assign(self, req, reserved):
        """Decodes the request for a class; a waiting request of the other class is withdrawn from it first."""
        t = self.timing
        if req.reserved and req.rsv is not None:
            queue = t.aw_queue if req.write else t.ar_queue
            queue.remove(req.rsv)
        req.reserved = reserved
        req.rsv = req.be = None
        model = self.env.model
        saved = model.reserved[self.port]
        model.reserved[self.port] = reserved
        try:
            if reserved:
                b = RsvBurst(req.addr, req.length, req.size, req.burst, req.txid, tag=req)
                if req.write:
                    b.wdata, b.wstrb = list(req.wdata), list(req.wstrb)
                    t.queue_write(b)
                else:
                    t.queue_read(b)
                req.rsv = b
            else:
                b = BeBurst(req.addr, req.length, req.size, req.burst, req.txid, req.cache)
                alloc = allocating(req.cache)
                beats = burst_beats(req.addr, req.length, req.size, req.burst)
                if req.write:
                    b.wdata, b.wstrb = list(req.wdata), list(req.wstrb)
                    b.resp = merge_bresp([model.write(self.port, beat.addr, b.wdata[k], b.wstrb[k], alloc=alloc)
                                          for k, beat in enumerate(beats)])
                else:
                    b.expected = [(beat, model.read(self.port, beat.addr, alloc=alloc)) for beat in beats]
                req.be = b
        finally:
            model.reserved[self.port] = saved

    def idle_port(self):
        return not (self.ar_wait or self.aw_wait or self.w_wait or self.open)

    # one cycle
    def drive(self, cycle):
        ar = self.ar_wait[0] if self.ar_wait and self.ar_wait[0].release <= cycle else None
        aw = self.aw_wait[0] if self.aw_wait and self.aw_wait[0].release <= cycle else None
        w = self.w_wait[0][:2] if self.w_wait and self.w_wait[0][2] <= cycle else None
        self.put_channels(ar, aw, w, ar_cache=ar.cache if ar else 0, aw_cache=aw.cache if aw else 0)
        self.put("rready", 1)
        self.put("bready", 1)

    def sample(self, cycle, levels):
        d = self.driven
        p = self.port
        t = self.timing

        if self.restore is not None and cycle == self.restore + CLASS_DRAIN:
            self._restore(cycle)

        # requests still waiting when the change starts to drain take the new class
        if self.change is not None and cycle == self.change[0] + CLASS_DRAIN:
            new = self.change[1]
            self.next_sector = t.read_next_sector
            for req in list(self.ar_wait) + list(self.aw_wait):
                if req.reserved != new:
                    self._assign(req, new)
                    req.moved = True
            if new:
                for b in t.ar_queue:
                    b.counts_from = NOT_YET
            self._drained(cycle)

        ar = self.ar_wait[0] if d["arvalid"] else None
        aw = self.aw_wait[0] if d["awvalid"] else None
        w = self.w_wait[0][0] if d["wvalid"] else None
        ar_hs = ar is not None and levels["arready"] >> p & 1
        aw_hs = aw is not None and levels["awready"] >> p & 1
        w_hs = w is not None and levels["wready"] >> p & 1
        for req, hs in ((ar, ar_hs), (aw, aw_hs)):
            if hs:
                self._check_class(cycle, req)

        # the timing model sees only the reserved side of each channel
        t.step(cycle, int(bool(ar and ar.reserved)), levels["arready"] >> p & 1,
               int(bool(aw and aw.reserved)), levels["awready"] >> p & 1,
               int(bool(w and w.reserved)), levels["wready"] >> p & 1)
        for req, hs, waiting, open_by_id in ((ar, ar_hs, self.ar_wait, self.be_reads),
                                             (aw, aw_hs, self.aw_wait, self.be_writes)):
            if hs:
                waiting.popleft()
                self._accepted(cycle, req)
                if not req.reserved:
                    open_by_id.setdefault(req.txid, deque()).append(req.be)
                    self.be_outstanding += 1
        if w_hs:
            self.w_wait.popleft()

        # responses, reserved while the timing model has any due, best effort otherwise
        late = False
        rvalid = levels["rvalid"] >> p & 1
        if t.r_expect or t.reading is not None:
            late |= t.check_r(cycle, rvalid, 1, int(self.rdata.value) if rvalid else 0,
                              int(self.rresp.value) if rvalid else 0, int(self.rlast.value) if rvalid else 0,
                              int(self.ruser.value) if rvalid else 0, int(self.rid.value) if rvalid else 0)
        elif rvalid:
            self._be_r(int(self.rid.value))
        if rvalid and int(self.rlast.value):
            self._completed(cycle)
        bvalid = levels["bvalid"] >> p & 1
        if t.b_expect:
            late |= t.check_b(cycle, bvalid, 1, int(self.bresp.value) if bvalid else 0,
                              int(self.bid.value) if bvalid else 0)
        elif bvalid:
            self._be_b(int(self.bid.value))
        if bvalid:
            self._completed(cycle)
        return late

    def _check_class(self, cycle, req):
        cls = self.class_at(cycle)
        name = "AW" if req.write else "AR"
        if cls is None:
            self.error("%s 0x%x taken while the class change drains" % (name, req.addr))
        elif cls != req.reserved:
            self.error("%s 0x%x of the %s class taken in a cycle of the other class"
                       % (name, req.addr, "reserved" if req.reserved else "best-effort"))

    def _accepted(self, cycle, req):
        req.handshake = cycle
        self.open += 1

    def _completed(self, cycle):
        if not self.open:
            self.error("response with no request open")
            return
        self.open -= 1
        self.last_done = cycle
        if self.change is not None and cycle >= self.change[0] + CLASS_DRAIN:
            self._drained(cycle)

    def _drained(self, cycle):
        """Fixes the first cycle of the new class once nothing of the old class is open."""
        if self.open or self.start_new is not None:
            return
        pulse, new = self.change
        self.start_new = max(pulse + CLASS_EARLIEST, self.last_done + CLASS_AFTER_LAST)
        if new:
            for b in self.timing.ar_queue:
                b.counts_from = self.start_new
        self.env.dut._log.info("CHANGE port %d to %s: pulse %d, last old response %d, new class from %d",
                               self.port, "reserved" if new else "best effort", pulse, self.last_done,
                               self.start_new)

    def settle(self):
        """Ends a change that has reached its new class."""
        if self.change is not None and self.start_new is not None and self.env.cycle >= self.start_new:
            self.reserved_class = self.change[1]
            self.settled = (self.change[0], self.start_new)
            self.change = None


class ChangeEnv(RsvEnv):
    driver_class = ChangeDriver

    def idle(self):
        return super().idle() and all(d.idle_port() and d.be_idle() for d in self.drivers.values())


async def start_loads(env, ports):
    """Best-effort load on the other ports, in partition 0 sectors 960 on, partition 1 and DRAM space."""
    loads = []
    for i, p in enumerate(ports):
        reads = scratch_region(env, 1, 128 * i, 64) + scratch_region(env, 0, 960 + 16 * i, 16)
        reads += dram_region(env, 4 * i, 2)
        writes = scratch_region(env, 1, 512 + 64 * i, 32) + dram_region(env, 4 * i + 2, 2)
        loads.append(BeLoad(env, p, reads, writes, scratch_depth=8, dram_depth=4))
    for load in loads:
        await load.fill()
    for load in loads:
        cocotb.start_soon(load.run())
    return loads


def change_class(env, driver, reserved, at):
    """Frame start in cycle at, applying a CLASS set armed before."""
    env.pulse(at, "frame")
    driver.class_change(at, reserved)
    return at


def release_beats(driver, req, cycles):
    """W beat k of req is given from cycles[k]."""
    for i, (r, k, _) in enumerate(driver.w_wait):
        if r is req:
            driver.w_wait[i] = (r, k, cycles[k])


async def finish_change(env, driver, what, limit=4000):
    start = env.cycle
    while driver.start_new is None or env.cycle < driver.start_new:
        if env.cycle - start > limit:
            raise TestFailure("%s: the class change did not drain within %d cycles" % (what, limit))
        await env.clocks(1)
    driver.settle()


async def port_drain(env, driver, limit=6000):
    """Waits until the switching port has nothing open, while the best-effort load runs on."""
    start = env.cycle
    while not (driver.idle_port() and driver.timing.idle()):
        if env.cycle - start > limit:
            raise TestFailure("port %d not idle after %d cycles" % (driver.port, limit))
        await env.clocks(1)
    await env.clocks(4)


async def armed_class(env, reserved, lead):
    """Port 0's class armed; returns the cycle from which requests are released and the cycle, lead
    cycles later, of the frame start that applies the class."""
    await env.program_class(reserved)
    begin = env.cycle + 4
    return begin, begin + lead


async def change_done(env, driver, reserved, at, what):
    """The class change applied by a frame start in cycle at, run to its end, and the port idle."""
    change_class(env, driver, reserved, at)
    await finish_change(env, driver, what)
    await port_drain(env, driver)


def moved(requests):
    return [r for r in requests if r.moved]


def waiting_before(requests, pulse):
    """Requests released to their channel before the change started to drain."""
    return [r for r in requests if r.release < pulse + CLASS_DRAIN]


def count_kinds(requests):
    writes = sum(r.write for r in requests)
    return "%d ARs and %d AWs" % (len(requests) - writes, writes)


def check_waiting(env, batch, at, reserved, what):
    """Requests of the batch moved to the new class, at least four of them reads and writes released
    before the change to the class reserved (1) or best effort (0) began to drain; returns the moved ones."""
    names = ("best effort", "reserved")
    waiting = moved(batch)
    early = waiting_before(waiting, at)
    env.dut._log.info("CHANGE %s: %d requests taken as %s, %d moved to %s (%d of them released before cycle t + 3, "
                      "%s)", what, len([r for r in batch if r.reserved != reserved]), names[1 - reserved],
                      len(waiting), names[reserved], len(early), count_kinds(early))
    if len(early) < 4 or all(r.write for r in early) or not any(r.write for r in early):
        env.errors.append("%s: %s waiting at the change" % (what, count_kinds(early)))
    return waiting


def check_requests(env, driver, requests, what):
    """Every request accepted once, with a reserved latency exact when reserved, and answered."""
    for req in requests:
        kind = "write" if req.write else "read"
        if req.handshake is None:
            env.errors.append("%s: %s 0x%x never accepted" % (what, kind, req.addr))
            continue
        if req.reserved:
            b = req.rsv
            if req.write:
                if b.first_w is None:
                    env.errors.append("%s: reserved write 0x%x has no W beat" % (what, req.addr))
            elif b.handshake != req.handshake:
                env.errors.append("%s: reserved read 0x%x taken in cycle %d, timing model has %s"
                                  % (what, req.addr, req.handshake, b.handshake))
        elif not req.be.done:
            env.errors.append("%s: best-effort %s 0x%x accepted in cycle %d has no response"
                              % (what, kind, req.addr, req.handshake))


def check_latencies(env, port, what):
    t = env.timing[port]
    reads = sorted(set(t.read_latencies))
    writes = sorted(set(t.write_latencies))
    env.dut._log.info("CHANGE %s: reserved read latencies %s over %d beats, write latencies %s over %d writes",
                      what, reads, len(t.read_latencies), writes, len(t.write_latencies))
    if reads and reads != [RSV_RD_LAT]:
        env.errors.append("%s: reserved read latencies %s" % (what, reads))
    if writes and writes != [RSV_WR_LAT]:
        env.errors.append("%s: reserved write latencies %s" % (what, writes))


async def change_setup(dut, seed):
    env = ChangeEnv(dut, (0,), seed=seed)
    # port 0 owns two rotating slots of partition 0, and best effort keeps the other two
    await setup(env, {0: one_slot_table((0, 0))}, reserved=(0,))
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    await preload(env, (0,), [env.scratch(0, n) for n in range(256)])
    loads = await start_loads(env, (1, 2, 3))
    return env, d, loads


async def finish(env, loads, what):
    for load in loads:
        load.stop()
    await env.drain(limit=40000)
    await env.check_dram()
    check_latencies(env, 0, what)
    env.check()


def queue_mixed(env, d, rng, reads, writes, read_first, write_first, start, w_start=None):
    """Reads of 1 to 8 beats from the preloaded sectors and writes of 1 to 4 beats to sectors 256 on,
    IDs 1 to 3 shared by both classes, all released in cycle start."""
    out = []
    for n in range(reads):
        beats = rng.randrange(1, 9)
        sector = read_first + rng.randrange(256 - 8)
        out.append(d.read(env.scratch(0, sector), length=beats - 1, txid=rng.randrange(1, 4), start=start))
    for n in range(writes):
        beats = rng.randrange(1, 5)
        sector = write_first + 8 * n
        data = [rand_data(rng) for _ in range(beats)]
        out.append(d.write(env.scratch(0, sector), data, txid=rng.randrange(1, 4), start=start, w_start=w_start))
    return out


async def read_back(env, d, first, count):
    """Reserved reads of the written sectors, checked against the model."""
    for n in range(first, first + count, 16):
        d.read(env.scratch(0, n), length=15, txid=5)
    await port_drain(env, d)


@cocotb.test()
async def class_change_waiting_requests(dut):
    """ARs and AWs of several IDs wait on port 0 when its class changes, in both directions, while three
    best-effort ports load both partitions and DRAM: what was accepted before the change completes in its
    own class, the waiting requests drain and are then served in the new class, and every response is
    checked for its cycle or its data and order"""
    env, d, loads = await change_setup(dut, 311)
    rng = env.stream_rng("change", 0)

    # reserved to best effort, with more requests queued than the port can take before the change
    what = "reserved to best effort"
    begin, at = await armed_class(env, 0, 20)
    batch = queue_mixed(env, d, rng, 10, 8, 0, 256, begin)
    # writes whose data comes only after the frame start, more than the port takes ahead of their data
    batch += queue_mixed(env, d, rng, 0, 24, 0, 512, begin, w_start=at + 6)
    batch += queue_mixed(env, d, rng, 2, 2, 0, 320, at + CLASS_DRAIN)
    await change_done(env, d, False, at, what)
    await check_class(env, 0, what)
    check_waiting(env, batch, at, 0, what)
    check_requests(env, d, batch, what)

    # best-effort traffic of its own, then best effort to reserved with requests waiting, some of them
    # behind slow DRAM-space reads
    batch = queue_mixed(env, d, rng, 4, 4, 0, 352, env.cycle + 2)
    await port_drain(env, d)
    check_requests(env, d, batch, "best effort")
    what = "best effort to reserved"
    begin, at = await armed_class(env, 1, 12)
    # 80 sectors of uncached DRAM reads fill the port's 64 read sectors in flight, so the reads after them wait
    batch = [d.read(DRAM_SECTOR + 2048 * n, length=15, txid=2, start=begin) for n in range(5)]
    batch += queue_mixed(env, d, rng, 8, 6, 0, 384, begin)
    batch += queue_mixed(env, d, rng, 0, 24, 0, 704, begin, w_start=at + 6)
    batch += queue_mixed(env, d, rng, 2, 2, 0, 448, at + CLASS_DRAIN)
    dram_wait = d.read(DRAM_SECTOR, txid=3, start=at + CLASS_DRAIN)
    batch.append(dram_wait)
    await change_done(env, d, True, at, what)
    await check_class(env, 1, what)
    waiting = check_waiting(env, batch, at, 1, what)
    first = next((r for r in d.requests if r in waiting and not r.write), None)
    if first is None:
        env.errors.append("%s: no read waited at the change" % what)
    elif first.rsv.continues or first.handshake < d.start_new + RSV_AR_DECODE:
        env.errors.append("%s: first reserved AR taken in cycle %d, new class from %d"
                          % (what, first.handshake, d.start_new))
    if dram_wait in waiting and dram_wait.rsv.beats[0].resp != SLVERR:
        env.errors.append("%s: the model answers a waiting DRAM-space read %d" % (what, dram_wait.rsv.beats[0].resp))
    check_requests(env, d, batch, what)

    await read_back(env, d, 256, 208)
    await read_back(env, d, 512, 384)
    check_requests(env, d, d.requests, "waiting requests")
    await finish(env, loads, "waiting requests")


@cocotb.test()
async def class_change_write_straddle(dut):
    """a reserved write accepted before a change to best effort gives four W beats before the frame start
    and four after, and a best-effort write accepted before a change to reserved does the same, each with a
    read waiting behind it: the reserved write is booked as reserved with B exactly 12 cycles after its
    last beat, the best-effort one is taken as best effort, the waiting reads are served in the new class,
    and the class changes only once both writes have their responses"""
    env, d, loads = await change_setup(dut, 312)
    rng = env.stream_rng("straddle", 0)

    # reserved write across a change to best effort
    what = "reserved write across a change to best effort"
    begin, at = await armed_class(env, 0, 16)
    write = d.write(env.scratch(0, 256), [rand_data(rng) for _ in range(8)], txid=1, start=begin)
    release_beats(d, write, [begin + 8] * 4 + [at + 6 + 2 * k for k in range(4)])
    waiting = d.read(env.scratch(0, 16), length=3, txid=1, start=at + 1)
    await change_done(env, d, False, at, what)
    last_w = at + 12
    dut._log.info("CHANGE %s: AW %s, first W %s, pulse %d, new class from %s",
                  what, write.handshake, write.rsv.first_w, at, d.start_new)
    if not write.reserved or write.rsv.first_w is None or write.rsv.first_w >= at:
        env.errors.append("%s: write taken as %s, first beat in cycle %s, pulse %d"
                          % (what, "reserved" if write.reserved else "best effort", write.rsv.first_w, at))
    if waiting.reserved or not waiting.be.done:
        env.errors.append("%s: the read waiting at the change was not served as best effort" % what)
    if d.start_new is None or d.start_new < last_w + RSV_WR_LAT + CLASS_AFTER_LAST:
        env.errors.append("%s: the new class starts in cycle %s, before the reserved B" % (what, d.start_new))

    # best-effort write across a change to reserved
    what = "best-effort write across a change to reserved"
    begin, at = await armed_class(env, 1, 16)
    write = d.write(env.scratch(0, 272), [rand_data(rng) for _ in range(8)], txid=2, start=begin)
    release_beats(d, write, [begin + 2] * 4 + [at + 6 + 2 * k for k in range(4)])
    waiting = d.read(env.scratch(0, 40), length=7, txid=2, start=at + CLASS_DRAIN)
    await change_done(env, d, True, at, what)
    dut._log.info("CHANGE %s: AW %s, pulse %d, new class from %s, waiting read taken in cycle %s",
                  what, write.handshake, at, d.start_new, waiting.handshake)
    if write.reserved or not write.be.done:
        env.errors.append("%s: the write was not answered as best effort" % what)
    if not waiting.reserved:
        env.errors.append("%s: the read waiting at the change was not booked as reserved" % what)
    check_requests(env, d, d.requests, "straddle")

    await read_back(env, d, 256, 32)
    await finish(env, loads, "write straddle")


def restore_class(env, driver, at):
    """Second frame start in cycle at, applying the old class armed after the first."""
    env.pulse(at, "frame")
    driver.class_restore(at)
    return at


async def restore_at(env, d, rng, back, current, what, write_first):
    """The second frame start in cycle back, with the class still current (reserved 1, best effort 0)
    checked between the frame starts when they are far enough apart; returns requests released after it."""
    restore_class(env, d, back)
    if back - env.cycle > 8:
        await check_class(env, current, what + ", between the frame starts")
    return queue_mixed(env, d, rng, 2, 1, 0, write_first + 56, back + CLASS_DRAIN + 2)


def last_response_due(t, what):
    """Cycle of the last reserved response the timing model expects, with RREADY and BREADY high and no
    conflicts."""
    if t.aw_queue or t.w_pending:
        raise TestFailure("%s: reserved writes still open, so the last response is not yet known" % what)
    due = [b.due for b in t.r_expect] + [b.due for b in t.b_expect]
    if t.reading is not None:
        due.append(t.reading.handshake + RSV_RD_LAT + t.reading.length)
    if not due:
        raise TestFailure("%s: no reserved response due" % what)
    return max(due)


def check_outcome(env, d, what, expected, batch):
    """The second frame start dropped the change, or came after it completed, as the case intends."""
    if len(d.outcomes) != 1:
        env.errors.append("%s: %d outcomes of the second frame start" % (what, len(d.outcomes)))
        d.outcomes.clear()
        return None
    kind, pulse, second, start_new = d.outcomes.pop()
    env.dut._log.info("DROP %s: frame starts %d and %d (%d apart), new class from %s, %s",
                      what, pulse, second, second - pulse, start_new, kind)
    if kind != expected:
        env.errors.append("%s: the second frame start %d came %s the new class began (%s), case meant %s"
                          % (what, second, "before" if kind == "dropped" else "after", start_new, expected))
    restored = [r for r in batch if r.restored]
    if expected == "dropped" and (len(restored) < 4 or all(r.write for r in restored)
                                  or not any(r.write for r in restored)):
        env.errors.append("%s: %s restored to the old class" % (what, count_kinds(restored)))
    return start_new


async def reserved_round(env, d, rng, what, long_beats, continuing, write_first, expected,
                         distance=None, after_last=None):
    """Port 0 is reserved with a long read booking and reads and writes waiting behind it. One frame
    start makes it best effort, and a second one makes it reserved again, distance cycles after the first
    or after_last cycles after the last reserved response of the port is due."""
    begin, at = await armed_class(env, 0, 20)
    long_read = d.read(env.scratch(0, 0), length=long_beats - 1, txid=1, start=begin)
    head = d.read(env.scratch(0, long_beats if continuing else 200), length=7, txid=2, start=begin)
    batch = [long_read, head] + queue_mixed(env, d, rng, 3, 3, 0, write_first, begin)
    if distance is not None:
        # AWs whose data comes only after the frame start
        batch += queue_mixed(env, d, rng, 0, 3, 0, write_first + 24, begin, w_start=at + 6)
    batch += queue_mixed(env, d, rng, 2, 1, 0, write_first + 48, at + CLASS_DRAIN)
    change_class(env, d, False, at)

    await env.until(at + 1)
    await env.program_class(1)
    if distance is not None:
        back = at + distance
    else:
        t = env.timing[0]
        while t.w_pending:
            await env.clocks(1)
        back = last_response_due(t, what) + after_last
    batch += await restore_at(env, d, rng, back, 0, what, write_first)

    if expected == "completed":
        await env.until(back + CLASS_DRAIN)
        await finish_change(env, d, what)
    await port_drain(env, d)
    await check_class(env, 1, what)
    start_new = check_outcome(env, d, what, expected, batch)
    check_requests(env, d, batch, what)
    if after_last is not None and after_last > 0:
        between = [r for r in batch if r.handshake is not None and start_new is not None
                   and start_new <= r.handshake < back + CLASS_DRAIN]
        env.dut._log.info("DROP %s: %s taken as best effort between the frame starts", what, count_kinds(between))
        if not between or any(r.reserved for r in between):
            env.errors.append("%s: %s taken between cycle s = %s and t' + 3 = %d"
                              % (what, count_kinds(between), start_new, back + CLASS_DRAIN))

    # the first AR after the drop, within its bounds, or the first of the new reserved class
    reads = [r for r in batch if not r.write and r.handshake is not None and r.handshake >= back + CLASS_DRAIN]
    reads.sort(key=lambda r: r.handshake)
    if not reads or not reads[0].reserved:
        env.errors.append("%s: no reserved AR taken after the second frame start" % what)
        return
    first = reads[0]
    env.dut._log.info("DROP %s: first AR 0x%x after cycle t' + 3 = %d taken in cycle %d (first valid %s, "
                      "continues %s, held bounds %s)", what, first.addr, back + CLASS_DRAIN, first.handshake,
                      first.rsv.first_valid, first.rsv.continues, first.rsv.limit_held)
    if expected == "dropped":
        if not first.rsv.limit_held:
            env.errors.append("%s: first AR after the drop checked without the bounds of an AR held at the "
                              "open-burst limit" % what)
        if first.rsv.first_valid != max(back + CLASS_DRAIN, first.rsv.valid_from):
            env.errors.append("%s: first AR after the drop counted from %s, not from t' + 3 = %d"
                              % (what, first.rsv.first_valid, back + CLASS_DRAIN))
        if first is not head or first.rsv.continues != continuing:
            env.errors.append("%s: first AR after the drop is 0x%x (continues %s), expected 0x%x (continues %s)"
                              % (what, first.addr, first.rsv.continues, head.addr, continuing))
    elif first.rsv.continues or first.handshake < d.start_new + RSV_AR_DECODE:
        env.errors.append("%s: first AR of the new reserved class taken in cycle %d, %d cycles after the class "
                          "began in cycle %d (continues %s)" % (what, first.handshake, first.handshake - d.start_new,
                                                                 d.start_new, first.rsv.continues))


async def best_effort_round(env, d, rng, what, distance, write_first):
    """Port 0 is best effort with uncached DRAM reads open and requests waiting. A frame start makes it
    reserved, and a second one distance cycles later makes it best effort again while the change drains."""
    begin, at = await armed_class(env, 1, 12)
    batch = [d.read(DRAM_SECTOR + 2048 * n, length=15, txid=2, start=begin) for n in range(5)]
    batch += queue_mixed(env, d, rng, 4, 3, 0, write_first, begin)
    batch += queue_mixed(env, d, rng, 0, 3, 0, write_first + 24, begin, w_start=at + 6)
    batch += queue_mixed(env, d, rng, 2, 1, 0, write_first + 48, at + CLASS_DRAIN)
    change_class(env, d, True, at)

    back = at + distance
    await env.until(at + 1)
    await env.program_class(0)
    batch += await restore_at(env, d, rng, back, 1, what, write_first)

    await port_drain(env, d)
    await check_class(env, 0, what)
    check_outcome(env, d, what, "dropped", batch)
    check_requests(env, d, batch, what)
    if any(r.reserved for r in batch):
        env.errors.append("%s: %d requests served as reserved" % (what, sum(r.reserved for r in batch)))


@cocotb.test()
async def class_change_dropped(dut):
    """a frame start changes the class of port 0 while it has bursts open and requests waiting, and a
    second frame start restores the old class while the change drains, at three distances from reserved,
    one cycle before the last reserved response and at three distances from best effort: the change is
    dropped, the waiting requests are served in the old class, and the first reserved AR after it is taken
    within the bounds of an AR held at the open-burst limit. Restored one and twelve cycles after the last
    reserved response, the change completes and the second frame start is a change of its own"""
    env, d, loads = await change_setup(dut, 313)
    rng = env.stream_rng("dropped", 0)
    write_first = 256

    # reserved to best effort and back while the long read still books, and after it
    for distance, long_beats, continuing in ((10, 64, False), (40, 128, True), (80, 96, False)):
        what = "reserved, restored %d cycles later" % distance
        await reserved_round(env, d, rng, what, long_beats, continuing, write_first, "dropped", distance=distance)
        write_first += 64

    # around the last reserved response c, whose cycle + 3 is s
    around = ((-1, True, "dropped"), (1, False, "completed"), (12, False, "completed"))
    for after_last, continuing, expected in around:
        what = "reserved, restored %d cycles after the last reserved response" % after_last
        await reserved_round(env, d, rng, what, 128, continuing, write_first, expected, after_last=after_last)
        write_first += 64

    # best effort to reserved and back, with uncached DRAM reads open
    await env.program_class(0)
    await change_done(env, d, False, env.cycle + 4, "to best effort")
    for distance in (10, 24, 48):
        what = "best effort, restored %d cycles later" % distance
        await best_effort_round(env, d, rng, what, distance, write_first)
        write_first += 64

    await read_back(env, d, 256, write_first - 256)
    check_requests(env, d, d.requests, "dropped changes")
    await finish(env, loads, "dropped changes")


@cocotb.test()
async def class_change_restored_at_switch(dut):
    """the second frame start of class_change_dropped comes in the cycle of the last reserved response c,
    so t' + 3 is s itself: the change to best effort completes with no best-effort handshake, and the
    second frame start is a change back to reserved of its own, whose new class begins in cycle t' + 5 and
    whose first AR, not continuing, is taken from t' + 10. Run with a first AR that starts in the sector
    after the last reserved read, and with one that does not"""
    env, d, loads = await change_setup(dut, 314)
    rng = env.stream_rng("restored at switch", 0)
    write_first = 256
    for continuing in (False, True):
        what = "reserved, restored in the cycle of the last reserved response%s" % (
            ", continuing sector" if continuing else "")
        await reserved_round(env, d, rng, what, 128, continuing, write_first, "completed", after_last=0)
        write_first += 64
    await read_back(env, d, 256, write_first - 256)
    check_requests(env, d, d.requests, "restored at the switch")
    await finish(env, loads, "restored at the switch")
