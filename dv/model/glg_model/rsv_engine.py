from collections import Counter, deque

from .addrmap import DECERR, OKAY, SLVERR, AddressMap, PartitionMode
from .model import burst_beats
from .params import FULL, REDUCED, RSV_BOOK_MIN, RSV_RD_LAT, RSV_WR_LAT, SECTOR_BYTES
from .rsv_timing import RsvBooker

# engine pipeline: address decode lead, bank to response lag and grant lookahead
REQ_LEAD = 2
RSP_LAG = 4
BOOK_MIN = RSV_BOOK_MIN
BOOK_MAX = RSV_RD_LAT - RSP_LAG - 1
GRANT_AHEAD = 12
RET_SLOTS = 32
B_DEPTH = 16
RD_LAT = RSV_RD_LAT
WR_LAT = RSV_WR_LAT

BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2


class Build:
    """Sizes of the build under test, with the whole partition as scratchpad."""

    def __init__(self, num_parts, row_w, port_w=4):
        self.num_parts = num_parts
        self.row_w = row_w
        self.port_w = port_w
        self.sizes = REDUCED if num_parts == REDUCED.parts else FULL
        self.sets = self.sizes.sets
        self.modes = [PartitionMode() for _ in range(num_parts)]
        self.amap = AddressMap(self.sizes)

    def scratch_addr(self, part, sector):
        return self.amap.scratch_addr(part, sector)

    def scratch_sectors(self):
        return self.amap.scratch_sectors(self.modes, 0)


def decode(build, addr):
    """Sector decode as the port hands it to the engine: (decerr, dram, part, quad, row)."""
    target = build.amap.decode(addr, build.modes)
    if not target.ok:
        return (1, 0, 0, 0, 0)
    if target.dram:
        return (0, 1, 0, 0, 0)
    return (0, 0, target.part, target.quad, target.row)


def beat_addrs(addr, length, size, burst):
    return [beat.addr for beat in burst_beats(addr, length, size, burst)]


class Memory:
    """Sector contents by partition, quadrant and row, written per 32-bit granule.
    initial(part, quad, row) gives the contents the bench preloaded."""

    def __init__(self, initial=None):
        self.initial = initial or (lambda part, quad, row: 0)
        self.data = {}

    def read(self, key):
        if key not in self.data:
            self.data[key] = self.initial(*key)
        return self.data[key]

    def write(self, key, gmask, value):
        old = self.read(key)
        for g in range(8):
            if (gmask >> g) & 1:
                mask = 0xFFFF_FFFF << (32 * g)
                old = (old & ~mask) | (value & mask)
        self.data[key] = old


def granule_masks(strb):
    gmask = 0
    partial = False
    for g in range(8):
        nib = (strb >> (4 * g)) & 0xF
        if nib == 0xF:
            gmask |= 1 << g
        elif nib:
            partial = True
    return gmask, partial


class Sector:
    def __init__(self, burst, index, addr, build):
        self.burst = burst
        self.index = index
        self.addr = addr
        self.first = index == 0
        self.last = index == burst.length
        self.decerr, self.dram, self.part, self.quad, self.row = decode(build, addr)


class Burst:
    def __init__(self, ident, addr, length, size, burst, atomic=0, data=None, strb=None):
        self.ident = ident
        self.addr = addr
        self.length = length
        self.size = size
        self.kind = burst
        self.atomic = atomic
        self.data = data or []
        self.strb = strb or []


class BookingModel:
    """Cycle model of the reserved engine of one port: booking, returns and events.

    The bench calls read_cycle() and write_cycle() with the handshakes it saw
    in each cycle, bank_cycle() for every bank cycle, and compares the R and B
    beats against r_beats and b_resps. slots is the port's PortGrants. The
    bench calls them in the order in which the read and the write of the
    cycle choose their bank cycles.
    """

    def __init__(self, build, slots, log, initial=None):
        self.build = build
        self.slots = slots
        self.log = log
        self.errors = []
        self.grant_from = 0
        self.mem = Memory(initial)
        self.reset()

    def reset(self):
        self.booker = RsvBooker(self.slots.port, self.slots.schedules)
        self.rd_book = {}
        self.wr_book = {}
        self.rd_pending = deque()
        self.rd_wait = 0
        self.wr_wait = 0
        self.wr_wait_first = 0
        self.r_beats = deque()
        self.b_resps = deque()
        self.slots_used = 0
        self.b_pushed = 0
        self.b_loaded = 0
        self.w_acc = OKAY
        self.conflicts = set()
        self.nogrants = set()
        self.late = set()
        # error beats counted per booking cycle, and the sector addresses of reads whose bank
        # data came back poisoned, which are error events too
        self.decerrs = Counter()
        self.slverrs = Counter()
        self.poisoned_reads = []
        self.rd_event_addr = {}
        self.booked_reads = 0
        self.booked_writes = 0
        self.poison = set()
        self.max_read_lag = 0
        self.max_write_lag = 0

    def error(self, msg):
        if len(self.errors) < 20:
            self.log.error(msg)
        self.errors.append(msg)

    def needs_bank(self, sector, write):
        if sector.decerr or sector.dram:
            return False
        if write and sector.burst.atomic:
            return False
        return self.slots.owns_any(sector.part)

    def find(self, sector, cycle, write):
        return self.booker.earliest(cycle, sector.part, sector.quad, write, self.grant_from)

    def granted(self, sector, cycle):
        """The port owns a bank cycle of the sector's quadrant in its window, booked or not."""
        return self.booker.granted(cycle, sector.part, sector.quad, self.grant_from)

    # reads
    def take_read(self, sector, cycle, bank, resp):
        beat = {
            "due": cycle + RD_LAT,
            "resp": resp,
            "data": 0,
            "user": 0,
            "id": sector.burst.ident,
            "last": sector.last,
            "addr": sector.addr,
            "bank": bank,
            "sector": sector,
        }
        if bank is not None:
            self.booker.take(cycle, sector.part, sector.quad, bank, False)
            self.rd_book[bank] = (sector.part, sector.quad, sector.row, beat)
            self.booked_reads += 1
            self.max_read_lag = max(self.max_read_lag, bank - cycle)
        self.r_beats.append(beat)
        self.slots_used += 1
        if resp == DECERR:
            self.decerrs[cycle] += 1
        elif resp == SLVERR and bank is None and self.needs_bank(sector, False):
            self.nogrants.add(cycle)
        elif resp == SLVERR:
            self.slverrs[cycle] += 1
        if resp != OKAY:
            self.rd_event_addr[cycle] = sector.addr & ~(SECTOR_BYTES - 1)

    def read_cycle(self, cycle, ar_burst, ar_offered_since):
        """Book the read head of this cycle; ar_burst is the burst whose AR was accepted now."""
        if self.rd_pending:
            if ar_burst is not None:
                self.error(f"cycle {cycle}: AR accepted while a burst still books sectors")
            sector = self.rd_pending[0]
            if self.slots_used >= RET_SLOTS:
                return None
            if not self.needs_bank(sector, False):
                self.rd_pending.popleft()
                self.rd_wait = 0
                self.take_read(sector, cycle, None, DECERR if sector.decerr else SLVERR)
                return sector
            bank = self.find(sector, cycle, False)
            if bank is not None:
                self.rd_pending.popleft()
                self.rd_wait = 0
                self.take_read(sector, cycle, bank, OKAY)
                return sector
            if self.rd_wait >= self.slots.limit(sector.part):
                self.rd_pending.popleft()
                self.rd_wait = 0
                self.take_read(sector, cycle, None, SLVERR)
                return sector
            if not self.granted(sector, cycle):
                self.rd_wait += 1
            self.conflicts.add(cycle)
            self.rd_event_addr[cycle] = sector.addr & ~(SECTOR_BYTES - 1)
            return None
        if ar_burst is None:
            return None
        sectors = [
            Sector(ar_burst, i, a, self.build)
            for i, a in enumerate(beat_addrs(ar_burst.addr, ar_burst.length, ar_burst.size, ar_burst.kind))
        ]
        sector = sectors[0]
        if self.slots_used >= RET_SLOTS:
            self.error(f"cycle {cycle}: AR accepted with no return slot")
        if not self.needs_bank(sector, False):
            self.take_read(sector, cycle, None, DECERR if sector.decerr else SLVERR)
        else:
            bank = self.find(sector, cycle, False)
            if bank is not None:
                self.take_read(sector, cycle, bank, OKAY)
            elif cycle - ar_offered_since >= self.slots.limit(sector.part):
                self.take_read(sector, cycle, None, SLVERR)
            else:
                self.error(f"cycle {cycle}: AR accepted but sector 0 has no grant in its window")
                self.take_read(sector, cycle, None, SLVERR)
        self.rd_pending.extend(sectors[1:])
        return sector

    # writes
    def w_bookable(self, w_sector, cycle):
        """The W beat could be taken in this cycle, after the bookings made so far."""
        if w_sector.last and (self.b_pushed - self.b_loaded) >= B_DEPTH:
            return False
        if not self.needs_bank(w_sector, True):
            return True
        return self.find(w_sector, cycle, True) is not None

    def find_after_write(self, sector, cycle, w_sector):
        """Bank cycle of a read sector booked after the W beat w_sector takes its own."""
        bank = self.find(w_sector, cycle, True) if self.w_bookable(w_sector, cycle) and \
            self.needs_bank(w_sector, True) else None
        if bank is None:
            return self.find(sector, cycle, False)
        self.booker.take(cycle, w_sector.part, w_sector.quad, bank, True)
        result = self.find(sector, cycle, False)
        self.booker.release(w_sector.part, w_sector.quad, bank, True)
        return result

    def write_cycle(self, cycle, w_sector, w_offered, w_taken, wdata, wstrb):
        """Follow the write head: w_offered when WVALID, w_taken on the W handshake."""
        if w_sector is None:
            return
        room = not w_sector.last or (self.b_pushed - self.b_loaded) < B_DEPTH
        needs = self.needs_bank(w_sector, True)
        bank = self.find(w_sector, cycle, True) if needs else None
        timeout = needs and bank is None and self.wr_wait >= self.slots.limit(w_sector.part)
        if not w_taken:
            if w_offered and room and needs and bank is None and not timeout:
                if not self.granted(w_sector, cycle):
                    self.wr_wait += 1
                if not w_sector.first:
                    self.conflicts.add(cycle)
            return
        if not room:
            self.error(f"cycle {cycle}: last W beat accepted with the B queue full")
        gmask, partial = granule_masks(wstrb)
        if w_sector.decerr:
            resp = DECERR
        elif not needs or bank is None or partial:
            resp = SLVERR
        else:
            resp = OKAY
        if needs and bank is None and not timeout:
            self.error(f"cycle {cycle}: W beat accepted with no grant in its window")
        if bank is not None:
            self.booker.take(cycle, w_sector.part, w_sector.quad, bank, True)
            self.wr_book[bank] = (w_sector.part, w_sector.quad, w_sector.row, gmask, wdata)
            self.booked_writes += 1
            self.max_write_lag = max(self.max_write_lag, bank - cycle)
        if resp == DECERR:
            self.decerrs[cycle] += 1
        elif needs and bank is None:
            self.nogrants.add(cycle)
        elif resp == SLVERR:
            self.slverrs[cycle] += 1
        self.wr_wait = 0
        acc = resp if w_sector.first else max(self.w_acc, resp)
        self.w_acc = acc
        if w_sector.last:
            self.b_resps.append({"due": cycle + WR_LAT, "resp": acc, "id": w_sector.burst.ident})
            self.b_pushed += 1

    # bank side
    def bank_cycle(self, bank):
        self.booker.forget_before(bank)
        entry = self.rd_book.pop(bank, None)
        if entry is not None:
            part, quad, row, beat = entry
            beat["data"] = self.mem.read((part, quad, row))
            if (part, quad, row) in self.poison:
                beat["resp"] = SLVERR
                beat["user"] = 1
                self.poisoned_reads.append(beat["addr"] & ~(SECTOR_BYTES - 1))
        entry = self.wr_book.pop(bank, None)
        if entry is not None:
            part, quad, row, gmask, data = entry
            self.mem.write((part, quad, row), gmask, data)
