from collections import deque
from dataclasses import dataclass, field

from .addrmap import OKAY, SLVERR, Target
from .model import burst_beats, merge_bresp
from .params import (QUADS, RSV_AR_CONT, RSV_AR_DECODE, RSV_BOOK_MAX, RSV_BOOK_MIN, RSV_MODE_DELAY, RSV_OPEN_READS, RSV_RD_LAT,
                     RSV_W_DECODE, RSV_WR_LAT, SECTOR_LOG2, SLOT_ENTRIES)
from .slots import ReservedBooker, SlotSchedule, SlotTable

# cycles from the last booking cycle of a sector's window to its R beat
RD_TAIL = RSV_RD_LAT - RSV_BOOK_MAX
# table periods of offered cycles without any grant after which a sector is given up;
# the grants of one quadrant repeat only every 4 x L x D cycles when L x D is not a
# multiple of four, so one period would give up sectors that a later grant serves
NO_GRANT_PERIODS = 4


def slot_word(owners):
    """SLOT register value for the owners of rotating slots 0 to 3 (None for no owner)."""
    word = 0
    for v, owner in enumerate(owners):
        if owner is not None:
            word |= ((owner & 0xF) | 0x80) << (8 * v)
    return word


def table_entries(table):
    return [slot_word(e) for e in table.entries[: table.length]]


def fixed_table(owners, length=1, duration=1):
    """Every entry gives the same owners."""
    return SlotTable([tuple(owners)] * length, length, duration)


class RsvSchedules:
    """Active slot schedules of every partition, with re-anchors and table switches."""

    def __init__(self, parts, tables=None):
        empty = SlotTable([(None,) * QUADS], SLOT_ENTRIES, 1)
        tables = tables or [empty] * parts
        self.parts = [SlotSchedule(t) for t in tables]
        self.active = list(tables)

    def chirp(self, cycle):
        for sched in self.parts:
            sched.pulse(cycle)

    def frame(self, cycle, new_tables):
        """new_tables: {part: SlotTable} of the armed sets, applied at cycle + 16."""
        for k, sched in enumerate(self.parts):
            table = new_tables.get(k)
            sched.pulse(cycle, table)
            if table is not None:
                self.active[k] = table


class RsvBooker(ReservedBooker):
    def earliest(self, cycle, part, quad, write=False, first_bank=0):
        """Bank cycle the sector would take if booked in this cycle, or None past the
        window. Bank cycles before first_bank are not offered."""
        sched = self.schedules[part]
        for b in range(max(cycle + RSV_BOOK_MIN, first_bank), cycle + RSV_BOOK_MAX + 1):
            if (
                sched.owner(b, quad) == self.port
                and (part, b, quad) not in self.quad_booked
                and (b, write) not in self.dir_booked
            ):
                return b
        return None

    def granted(self, cycle, part, quad, first_bank=0):
        """The window of a sector offered in this cycle holds a grant of the port, booked or not."""
        sched = self.schedules[part]
        return any(sched.owner(b, quad) == self.port
                   for b in range(max(cycle + RSV_BOOK_MIN, first_bank), cycle + RSV_BOOK_MAX + 1))

    def take(self, cycle, part, quad, bank_cycle, write):
        self.quad_booked.add((part, bank_cycle, quad))
        self.dir_booked.add((bank_cycle, write))
        return bank_cycle - cycle - RSV_BOOK_MIN

    def release(self, part, quad, bank_cycle, write):
        self.quad_booked.discard((part, bank_cycle, quad))
        self.dir_booked.discard((bank_cycle, write))


@dataclass
class RsvBeat:
    """One expected R beat or B response."""

    due: int
    resp: int
    data: int | None = None
    lanes: int = 0
    poison: bool = False
    last: bool = True
    txid: int = 0
    tag: object = None
    presented: int | None = None
    present_at: int = 0
    index: int = 0
    nominal: int = 0


@dataclass
class SectorPlan:
    target: Target
    resp: int
    data: int | None = None
    lanes: int = 0
    poison: bool = False
    book: bool = False
    waited: int = 0
    stalled: bool = False
    given_up: bool = False
    before: tuple | None = None


@dataclass
class RsvBurst:
    """A read or write burst as the driver issues it, with its decoded beats."""

    addr: int
    length: int
    size: int = 5
    burst: int = 1
    txid: int = 0
    user: int = 0
    tag: object = None
    beats: list = field(default_factory=list)  # SectorPlan per beat
    wdata: list = field(default_factory=list)
    wstrb: list = field(default_factory=list)
    bresp: int = OKAY
    handshake: int | None = None
    valid_from: int | None = None
    first_w: int | None = None
    release: int = 0
    slip: int = 0
    continues: bool = False
    # first cycle it could be booked with no decode of its own, and the cycle it counts as first valid from
    ready_at: int | None = None
    counts_from: int = 0
    first_valid: int | None = None
    limit_held: bool = False


class RsvPortTiming:
    """Lockstep timing reference of one reserved port.

    The port has one read booking and one write booking per cycle, the read
    first unless it is sector 0 of its burst and either the W beat was
    already offered or ARVALID was low in the previous cycle. A read burst is booked from its AR handshake t, sector k in cycle
    t + k when every sector finds a grant. A W beat is booked in its handshake
    cycle. A sector that is not allowed (decode error, DRAM space, atomic, no
    slot in the partition) is answered at the same latency without a booking.

    Each stream books in order. A sector with no free grant in its window
    waits and is offered again in the next cycle, and the sectors behind it
    wait too. Every such cycle of a read sector after the first, or of an
    offered W beat after the first of its burst, is a conflict cycle. A
    sector whose window held no grant of the port at all for four table
    periods of offered cycles is given up in its next offered cycle g: it is
    not performed, and its R beat carries SLVERR at the latest of its own
    cycle and g + 16.

    A W beat after the first of a write is decoded by the time it reaches
    the head of the port. The first beat of a write is decoded from the
    sixth cycle after its AW handshake, or from the cycle it reaches the head
    if that is later.

    read_lead and write_lead, when given, turn on the report of W beats held
    back although the schedule allowed them (bubbles), and of ARs too when
    exact_ar is cleared.

    With exact_ar set, as it is unless a test clears it, the AR handshake
    cycle is checked both ways: an AR first valid in cycle a, after a
    previous read whose last sector booked in cycle L, is taken in the first
    cycle at or after L + 1 and a + 1 (a + 5 unless it continues that read)
    in which its sector 0 can be booked, after a decoded W beat that chooses
    first, outside the five cycles from the first cycle with the modes of a
    frame start and while fewer than 31 read bursts lack their last beat. An
    AR held at that limit counts as first valid in the cycle after a last
    beat is taken, and may be taken up to the cycle of an AR that does not
    continue.
    """

    def __init__(self, port, model, schedules, read_lead=None, write_lead=None):
        self.port = port
        self.model = model
        self.schedules = schedules
        self.booker = RsvBooker(port, schedules.parts)
        self.read_lead = read_lead
        self.write_lead = write_lead
        self.exact_ar = True
        # sector after that of the last beat of the latest accepted read, which the port decodes ahead
        self.read_next_sector = None
        self.mode_starts = []
        self.open_reads = 0
        self.open_limit_waits = 0
        self.ar_early = 0
        self.ar_held = 0
        # AR cycles in which the decoded first beat of a write, not taken, would hold sector 0
        self.first_w_holds = 0
        # a waiting AR is decoded again once the modes of a frame start are active
        self.decode_epoch = 0
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_pending = deque()  # bursts whose AW has been accepted, W beats left
        self.reading = None
        self.read_next = 0
        self.r_expect = deque()
        self.b_expect = deque()
        self.w_index = 0
        # WVALID high without a handshake, and ARVALID, in the previous cycle
        self.w_waiting = False
        self.ar_live = False
        self.errors = []
        # cycles with a read sector or a W beat waiting for a grant
        self.conflict_cycles = set()
        # how far conflicts pushed the last R beat of each burst back, summed
        self.read_shift = 0
        self.conflict_sectors = 0
        self.nogrants = 0
        self.late_cycles = 0
        self.bubbles = []
        self.read_lags = []
        self.write_lags = []
        self.read_beats_done = 0
        self.writes_done = 0
        self.read_latencies = []
        self.write_latencies = []

    # issue
    def decode_read(self, burst):
        model = self.model
        for beat in burst_beats(burst.addr, burst.length, burst.size, burst.burst):
            res = model.read(self.port, beat.addr)
            target = res.target
            if target.ok and not self.has_slot(target.part):
                burst.beats.append(SectorPlan(target, SLVERR))
                continue
            data = res.data if res.resp == OKAY else None
            burst.beats.append(SectorPlan(target, res.resp, data, beat.lanes, res.poison, target.ok))
        return burst

    def decode_write(self, burst):
        model = self.model
        beats = burst_beats(burst.addr, burst.length, burst.size, burst.burst)
        if not burst.wstrb:
            burst.wstrb = [b.lanes for b in beats]
        resps = []
        if burst.user:
            resp, _ = model.atomic(self.port, burst.addr, burst.user, burst.length, burst.size, burst.wdata[0])
            burst.beats.append(SectorPlan(model.decode(self.port, burst.addr), resp))
            resps.append(resp)
        else:
            for k, beat in enumerate(beats):
                target = model.decode(self.port, beat.addr)
                if target.ok and not self.has_slot(target.part):
                    plan = SectorPlan(target, SLVERR)
                else:
                    # a partial-granule beat is answered SLVERR but still writes its whole granules
                    before = None
                    if target.ok:
                        sector = model.sector(target.key)
                        before = (bytes(sector.data), sector.poison)
                    resp = model.write(self.port, beat.addr, burst.wdata[k], burst.wstrb[k])
                    plan = SectorPlan(target, resp, book=target.ok, before=before)
                burst.beats.append(plan)
                resps.append(plan.resp)
        burst.bresp = merge_bresp(resps)
        return burst

    def has_slot(self, part):
        return bool(self.schedules.active[part].slots_of(self.port))

    def queue_read(self, burst):
        self.ar_queue.append(self.decode_read(burst))

    def queue_write(self, burst):
        self.aw_queue.append(self.decode_write(burst))

    def continues(self, burst):
        """The AR starts in the sector after that of the previous read's last beat, and has one beat or
        is INCR with full-width beats."""
        if self.read_next_sector is None or burst.addr >> SECTOR_LOG2 != self.read_next_sector:
            return False
        return burst.length == 0 or (burst.burst == 1 and burst.size >= 5)

    def _read_accepted(self, burst):
        last = burst_beats(burst.addr, burst.length, burst.size, burst.burst)[-1]
        self.read_next_sector = (last.addr >> SECTOR_LOG2) + 1
        self.open_reads += 1

    def frame_start(self, cycle):
        """A frame start pulse in cycle; its modes are active from cycle + RSV_MODE_DELAY."""
        self.mode_starts.append(cycle + RSV_MODE_DELAY)

    def class_reserved(self):
        """The port has just become reserved: its first AR continues nothing."""
        self.read_next_sector = None

    def _ar_blocked(self, cycle):
        if self.open_reads >= RSV_OPEN_READS:
            return True
        return any(m <= cycle < m + RSV_AR_DECODE for m in self.mode_starts)

    def _check_ar(self, cycle, burst, ok, arvalid, ar_hs):
        """Exact AR handshake cycle."""
        first = max([burst.valid_from, burst.counts_from] + [m for m in self.mode_starts if m <= cycle])
        free = arvalid and ok and not self._ar_blocked(cycle)
        if first != burst.first_valid:
            # a frame start or the open-burst limit moves the cycle it counts as first valid
            burst.first_valid = first
            burst.ready_at = None
        if free and burst.ready_at is None:
            burst.ready_at = cycle
        lead = RSV_AR_CONT if burst.continues else RSV_AR_DECODE
        allowed = free and cycle >= first + lead
        # an AR held at the open-burst limit may take up to the decode time of one that does not continue
        due = free and cycle >= first + (RSV_AR_DECODE if burst.limit_held else lead)
        if ar_hs and not allowed:
            self.ar_early += 1
            self.error("AR 0x%x (%s) accepted in cycle %d, first valid %d, before its decode or booking allows"
                       % (burst.addr, "continuing" if burst.continues else "not continuing", cycle, first))
        elif due and not ar_hs:
            self.ar_held += 1
            self.error("AR 0x%x (%s) not accepted in cycle %d, first valid %d, where it is due"
                       % (burst.addr, "continuing" if burst.continues else "not continuing", cycle, first))

    def error(self, text):
        self.errors.append("port %d: %s" % (self.port, text))

    # booking
    def _bookable(self, cycle, plan, write):
        if not plan.book:
            return True
        return self.booker.earliest(cycle, plan.target.part, plan.target.quad, write) is not None

    def _offer(self, cycle, plan, write):
        """Offers a sector for booking; returns (done, bank cycle or None)."""
        if not plan.book:
            return True, None
        part, quad = plan.target.part, plan.target.quad
        bank = self.booker.earliest(cycle, part, quad, write)
        if bank is not None:
            lag = self.booker.take(cycle, part, quad, bank, write)
            (self.write_lags if write else self.read_lags).append(lag)
            return True, bank
        if not self.booker.granted(cycle, part, quad):
            if plan.waited >= self._no_grant_limit(cycle, part):
                self._no_grant(plan)
                return True, None
            plan.waited += 1
        return False, None

    def _no_grant_limit(self, cycle, part):
        return NO_GRANT_PERIODS * self.schedules.parts[part].period(cycle + RSV_BOOK_MAX)

    def _give_up_due(self, cycle, plan):
        """Gives a W beat up in the cycle its no-grant wait runs out, so it may be taken then."""
        part, quad = plan.target.part, plan.target.quad
        if plan.waited >= self._no_grant_limit(cycle, part) and not self.booker.granted(cycle, part, quad):
            self._no_grant(plan)

    def _no_grant(self, plan):
        if plan.before is not None:
            # a write given up is not performed; later writes to the sector wait for it in every test
            sector = self.model.sector(plan.target.key)
            sector.data[:], sector.poison = plan.before
        plan.book = False
        plan.resp = SLVERR
        plan.data = None
        plan.given_up = True
        self.nogrants += 1

    @property
    def conflicts(self):
        return len(self.conflict_cycles)

    def clear_counts(self):
        self.conflict_cycles.clear()
        self.read_shift = 0
        self.conflict_sectors = 0
        self.late_cycles = 0
        self.nogrants = 0

    # one cycle
    def step(self, cycle, arvalid, arready, awvalid, awready, wvalid, wready):
        """Bookings and handshake checks of one cycle, from the levels seen on the port."""
        ar_hs = arvalid and arready
        aw_hs = awvalid and awready
        w_hs = wvalid and wready

        # a later sector of a read burst chooses its bank cycle before the W beat, and sector 0 after
        # the W beat when that beat was already waiting in the previous cycle or ARVALID was low then
        write_first = self.reading is None and (self.w_waiting or not self.ar_live)
        self.w_waiting = wvalid and not w_hs
        self.ar_live = arvalid
        if write_first:
            self._step_write(cycle, aw_hs, wvalid, w_hs)

        # read booking
        if arvalid and self.ar_queue and self.ar_queue[0].valid_from is None:
            self.ar_queue[0].valid_from = cycle
        if self.reading is not None:
            if ar_hs:
                self.error("AR handshake in cycle %d while sector %d of the previous burst books"
                           % (cycle, self.read_next))
            self._read_sector(cycle)
        elif self.ar_queue:
            burst = self.ar_queue[0]
            ok = self._bookable(cycle, burst.beats[0], False)
            burst.continues = self.continues(burst)
            if self.exact_ar and arvalid:
                # ARREADY leaves room for a decoded W beat that chooses first, whether or not it is offered
                held = self._held_by_w(cycle, burst.beats[0]) if write_first and not w_hs else ok
                self._check_ar(cycle, burst, held, arvalid, ar_hs)
            required = (
                not self.exact_ar and
                ok
                and burst.beats[0].book
                and arvalid
                and self.read_lead is not None
                and cycle - max(burst.valid_from, self.decode_epoch) >= self.read_lead
            )
            if ar_hs:
                if not ok:
                    self.error("AR 0x%x accepted in cycle %d, where sector 0 cannot be booked" % (burst.addr, cycle))
                self.ar_queue.popleft()
                burst.handshake = cycle
                self._read_accepted(burst)
                self.reading = burst
                self.read_next = 0
                self._read_sector(cycle)
            elif required:
                self.bubbles.append(("AR", cycle, burst.addr))
        elif ar_hs:
            self.error("AR handshake in cycle %d with nothing queued" % cycle)

        if not write_first:
            self._step_write(cycle, aw_hs, wvalid, w_hs)

    def _w_decoded(self, cycle, burst, k):
        """Beat k of the write at the head of the port is decoded in this cycle."""
        return k > 0 or cycle >= burst.handshake + RSV_W_DECODE

    def _held_by_w(self, cycle, plan):
        """Whether sector 0 can be booked after the next W beat, if that beat is decoded."""
        ok = self._bookable(cycle, plan, False)
        if not self.w_pending:
            return ok
        burst = self.w_pending[0]
        w_plan = burst.beats[self.w_index]
        if not w_plan.book or not self._w_decoded(cycle, burst, self.w_index):
            return ok
        part, quad = w_plan.target.part, w_plan.target.quad
        bank = self.booker.earliest(cycle, part, quad, True)
        if bank is None:
            return ok
        self.booker.take(cycle, part, quad, bank, True)
        held = self._bookable(cycle, plan, False)
        self.booker.release(part, quad, bank, True)
        if ok and not held and self.w_index == 0:
            self.first_w_holds += 1
        return held

    def _step_write(self, cycle, aw_hs, wvalid, w_hs):
        """AW bookkeeping and the booking of the W beat offered in this cycle."""
        # write address
        if aw_hs:
            if not self.aw_queue:
                self.error("AW handshake in cycle %d with nothing queued" % cycle)
            else:
                burst = self.aw_queue.popleft()
                burst.handshake = cycle
                self.w_pending.append(burst)

        # write booking
        if self.w_pending and wvalid:
            burst = self.w_pending[0]
            k = self.w_index
            plan = burst.beats[k]
            decoded = self._w_decoded(cycle, burst, k)
            if w_hs and not decoded:
                self.error("W beat %d of 0x%x accepted in cycle %d, before it is decoded" % (k, burst.addr, cycle))
            if decoded and plan.book and not self._bookable(cycle, plan, True):
                self._give_up_due(cycle, plan)
            ok = self._bookable(cycle, plan, True)
            if w_hs:
                if not ok:
                    self.error("W beat %d of 0x%x accepted in cycle %d, where it cannot be booked" % (k, burst.addr, cycle))
                self._offer(cycle, plan, True)
                if plan.stalled:
                    self.conflict_sectors += 1
                if plan.given_up and burst.bresp == OKAY:
                    burst.bresp = SLVERR
                if k == 0:
                    burst.first_w = cycle
                self.w_index += 1
                if self.w_index > burst.length:
                    self.w_pending.popleft()
                    self.w_index = 0
                    due = cycle + RSV_WR_LAT
                    self.b_expect.append(RsvBeat(due, burst.bresp, txid=burst.txid, tag=burst, present_at=due))
            elif not ok:
                # offered with no free grant; the wait counts from the first beat's decode
                if decoded:
                    self._offer(cycle, plan, True)
                if k > 0:
                    plan.stalled = True
                    self.conflict_cycles.add(cycle)
            elif decoded and plan.book and self.write_lead is not None:
                self.bubbles.append(("W", cycle, burst.addr))
        elif w_hs:
            if not self.aw_queue:
                self.error("W handshake in cycle %d with no write queued" % cycle)
            else:
                self.error("W handshake in cycle %d before its AW" % cycle)

    def _read_sector(self, cycle):
        """Offers the next sector of the read being booked; a sector after the first that
        finds no grant waits, and so does the rest of its burst."""
        burst = self.reading
        k = self.read_next
        plan = burst.beats[k]
        done, bank = self._offer(cycle, plan, False)
        if not done:
            if k > 0:
                plan.stalled = True
                self.conflict_cycles.add(cycle)
            return
        if plan.stalled:
            self.conflict_sectors += 1
        due = burst.handshake + RSV_RD_LAT + k
        if bank is not None:
            due = max(due, bank + RD_TAIL)
        elif plan.given_up:
            # answered as a sector booked in this cycle would be at the latest
            due = max(due, cycle + RSV_RD_LAT)
        self._expect_r(burst, k, due)
        self.read_next += 1
        if self.read_next > burst.length:
            self.reading = None

    def _expect_r(self, burst, k, due):
        plan = burst.beats[k]
        if self.r_expect and due <= self.r_expect[-1].due:
            due = self.r_expect[-1].due + 1
        beat = RsvBeat(due, plan.resp, plan.data, plan.lanes, plan.poison, k == burst.length, burst.txid, burst, index=k)
        beat.present_at = due
        beat.nominal = burst.handshake + RSV_RD_LAT + k
        self.r_expect.append(beat)
        if k == 0:
            burst.slip = due - beat.nominal
        if k == burst.length:
            self.read_shift += due - beat.nominal - burst.slip

    # response checks, after step in the same cycle
    def _present(self, queue, cycle, valid, what):
        """Checks that the head of a response queue is first on the bus in its cycle; returns lateness."""
        head = queue[0] if queue else None
        if head is None:
            if valid:
                self.error("%s on the bus in cycle %d with nothing expected" % (what, cycle))
            return False, None
        late = False
        if head.presented is None:
            if valid:
                head.presented = cycle
                if cycle != head.present_at:
                    self.error("%s of 0x%x expected on the bus in cycle %d, seen first in cycle %d"
                               % (what, head.tag.addr, head.present_at, cycle))
            elif cycle == head.present_at:
                self.error("%s of 0x%x is not on the bus in its cycle %d" % (what, head.tag.addr, cycle))
            if head.presented is None and cycle >= head.due:
                late = True
        if head.presented is not None and len(queue) > 1 and queue[1].due <= cycle:
            late = True
        return late, head

    def _accepted(self, queue, cycle):
        beat = queue.popleft()
        if queue:
            queue[0].present_at = max(queue[0].present_at, cycle + 1)
        return beat

    def check_r(self, cycle, rvalid, rready, rdata, rresp, rlast, ruser, rid):
        late, head = self._present(self.r_expect, cycle, rvalid, "R beat")
        if rvalid and rready and head is not None:
            self._accepted(self.r_expect, cycle)
            if head.last:
                # an AR held by the open-burst limit counts as first valid in the next cycle
                if self.open_reads == RSV_OPEN_READS and self.ar_queue and self.ar_queue[0].valid_from is not None:
                    self.ar_queue[0].counts_from = cycle + 1
                    self.ar_queue[0].limit_held = True
                    self.open_limit_waits += 1
                self.open_reads -= 1
            self._check_r_beat(head, rdata, rresp, rlast, ruser, rid)
            self.read_beats_done += 1
            self.read_latencies.append(head.presented - head.tag.handshake - head.index)
        if late:
            self.late_cycles += 1
        return late

    def _check_r_beat(self, beat, rdata, rresp, rlast, ruser, rid):
        burst = beat.tag
        where = "read 0x%x beat due %d" % (burst.addr, beat.due)
        if rid != burst.txid:
            self.error("%s: RID %d, expected %d" % (where, rid, burst.txid))
        if rlast != int(beat.last):
            self.error("%s: RLAST %d" % (where, rlast))
        if beat.poison:
            if rresp != SLVERR or not ruser & 1:
                self.error("%s: poisoned sector answered RRESP %d RUSER %d" % (where, rresp, ruser))
            return
        if ruser & 1:
            self.error("%s: RUSER poison set on a clean sector" % where)
        if rresp != beat.resp:
            self.error("%s: RRESP %d, expected %d" % (where, rresp, beat.resp))
            return
        if beat.data is not None:
            mask = 0
            for j in range(32):
                if beat.lanes >> j & 1:
                    mask |= 0xFF << (8 * j)
            if (rdata ^ beat.data) & mask:
                self.error("%s: data 0x%064x, expected 0x%064x" % (where, rdata & mask, beat.data & mask))

    def check_b(self, cycle, bvalid, bready, bresp, bid):
        late, head = self._present(self.b_expect, cycle, bvalid, "B")
        if bvalid and bready and head is not None:
            self._accepted(self.b_expect, cycle)
            burst = head.tag
            if bresp != head.resp:
                self.error("write 0x%x: BRESP %d, expected %d" % (burst.addr, bresp, head.resp))
            if bid != burst.txid:
                self.error("write 0x%x: BID %d, expected %d" % (burst.addr, bid, burst.txid))
            self.writes_done += 1
            self.write_latencies.append(head.presented - (head.due - RSV_WR_LAT))
        if late:
            self.late_cycles += 1
        return late

    def idle(self):
        return not (self.ar_queue or self.aw_queue or self.w_pending or self.reading or self.r_expect or self.b_expect)

    def forget_before(self, cycle):
        self.booker.forget_before(cycle)
