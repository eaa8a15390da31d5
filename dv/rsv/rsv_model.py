"""Reference models for the reserved engine testbench, written from the interface specification."""

import random
from collections import deque

RD_LAT = 16
WR_LAT = 12
REQ_LEAD = 2
RSP_LAG = 4
BOOK_MIN = 3
BOOK_MAX = RD_LAT - RSP_LAG - 1
GRANT_AHEAD = 12
RET_SLOTS = 32
B_DEPTH = 16
QUADS = 4
SLOT_ENTRIES = 64
ANCHOR_LEAD = 16

SECTOR = 32
SCRATCH_BASE = 0x10_0000_0000
SCRATCH_STRIDE = 0x20_0000
OKAY, SLVERR, DECERR = 0, 2, 3

BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2


class Build:
    """Sizes of the build under test."""

    def __init__(self, num_parts, row_w, port_w=4):
        self.num_parts = num_parts
        self.row_w = row_w
        self.sets = 1 << (row_w - 4)
        self.port_w = port_w
        chan_log2 = 26 if num_parts == 2 else 31
        self.dram_linear = 1 << (chan_log2 + (num_parts - 1).bit_length())
        self.split = 16

    def scratch_addr(self, part, sector):
        return SCRATCH_BASE + part * SCRATCH_STRIDE + sector * SECTOR

    def scratch_sectors(self):
        return 4 * self.split * self.sets


def decode(build, addr):
    """Sector decode of the windows a reserved port can meet: (decerr, dram, part, quad, row)."""
    if addr < build.dram_linear:
        return (0, 1, 0, 0, 0)
    off = addr - SCRATCH_BASE
    if 0 <= off < 4 * SCRATCH_STRIDE:
        part = off // SCRATCH_STRIDE
        n = (off % SCRATCH_STRIDE) >> 5
        if part < build.num_parts and n < build.scratch_sectors():
            row = n >> 2
            quad = (n & 3) ^ (row & 3)
            return (0, 0, part, quad, row)
    return (1, 0, 0, 0, 0)


def beat_addrs(addr, length, size, burst):
    """Beat addresses of an AXI burst."""
    beats = length + 1
    nbytes = 1 << size
    if burst == BURST_FIXED:
        return [addr] * beats
    if burst == BURST_WRAP:
        total = beats * nbytes
        lower = addr & ~(total - 1)
        return [lower + ((addr - lower + i * nbytes) % total) for i in range(beats)]
    aligned = addr & ~(nbytes - 1)
    return [addr] + [aligned + i * nbytes for i in range(1, beats)]


class SlotModel:
    """Slot tables of every partition: rotating slots, duration, length and chirp re-anchor."""

    def __init__(self, num_parts, port):
        self.num_parts = num_parts
        self.port = port
        self.length = [1] * num_parts
        self.duration = [1] * num_parts
        self.entries = [[[None] * QUADS for _ in range(SLOT_ENTRIES)] for _ in range(num_parts)]
        self.anchors = [(0, 0)]
        self.older = [[] for _ in range(num_parts)]

    def set_table(self, part, length, duration, entries, from_bank=None):
        """New table of a partition; bank cycles before from_bank keep the old one, because
        their grants have already gone out."""
        if from_bank is not None:
            self.older[part].append((from_bank, self.length[part], self.duration[part], self.entries[part]))
        self.length[part] = length
        self.duration[part] = duration
        table = [[None] * QUADS for _ in range(SLOT_ENTRIES)]
        for e, owners in enumerate(entries):
            table[e] = list(owners)
        self.entries[part] = table

    def table_at(self, part, bank):
        for until, length, duration, entries in self.older[part]:
            if bank < until:
                return length, duration, entries
        return self.length[part], self.duration[part], self.entries[part]

    def chirp(self, cycle):
        self.anchors.append((cycle + ANCHOR_LEAD, cycle + ANCHOR_LEAD))

    def index(self, part, bank):
        anchor = 0
        for start, value in self.anchors:
            if start <= bank:
                anchor = value
        length, duration, _ = self.table_at(part, bank)
        return ((bank - anchor) // duration) % length

    def owner(self, part, quad, bank):
        slot = (quad - bank) % QUADS
        return self.table_at(part, bank)[2][self.index(part, bank)][slot]

    def own(self, part, quad, bank):
        return bank >= 0 and self.owner(part, quad, bank) == self.port

    def owns_any(self, part):
        return any(self.port in self.entries[part][e] for e in range(self.length[part]))

    def period(self, part):
        return self.length[part] * self.duration[part]

    def limit(self, part):
        # no-grant limit: four table periods, one full quadrant rotation
        return QUADS * self.period(part)

    def grant_word(self, bank):
        word = 0
        for part in range(self.num_parts):
            valid = 0
            owners = 0
            for quad in range(QUADS):
                who = self.owner(part, quad, bank) if bank >= 0 else None
                if who is not None:
                    valid |= 1 << quad
                    owners |= who << (4 * quad)
            word |= ((valid << 16) | owners) << (20 * part)
        return word


def init_value(part, quad, row):
    rng = random.Random((part << 20) ^ (quad << 16) ^ row ^ 0x5A5A)
    return rng.getrandbits(256)


class Memory:
    """Sector contents by partition, quadrant and row, written per 32-bit granule."""

    def __init__(self):
        self.data = {}

    def read(self, key):
        if key not in self.data:
            self.data[key] = init_value(*key)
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
    """Cycle model of reserved booking, returns and events, from the specification.

    A read booked in a cycle chooses its bank cycle before a write booked in the same cycle.
    """

    def __init__(self, build, slots, log):
        self.build = build
        self.slots = slots
        self.log = log
        self.errors = []
        self.grant_from = 0
        self.mem = Memory()
        self.reset()

    def reset(self):
        self.rd_book = {}
        self.wr_book = {}
        self.rd_pending = deque()
        self.rd_wait = 0
        self.wr_wait = 0
        self.phantom = None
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
        self.decerrs = set()
        self.slverrs = set()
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
        for j in range(BOOK_MIN, BOOK_MAX + 1):
            bank = cycle + j
            if bank < self.grant_from or not self.slots.own(sector.part, sector.quad, bank):
                continue
            same = self.rd_book if write else self.wr_book
            own = self.wr_book if write else self.rd_book
            if bank in own:
                continue
            other = same.get(bank)
            if other is not None and other[0] == sector.part and other[1] == sector.quad:
                continue
            return bank
        return None

    def granted(self, sector, cycle):
        """The port owns a bank cycle of the sector's quadrant in its window, booked or not."""
        return any(
            cycle + j >= self.grant_from and self.slots.own(sector.part, sector.quad, cycle + j)
            for j in range(BOOK_MIN, BOOK_MAX + 1)
        )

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
            self.rd_book[bank] = (sector.part, sector.quad, sector.row, beat)
            self.booked_reads += 1
            self.max_read_lag = max(self.max_read_lag, bank - cycle)
        self.r_beats.append(beat)
        self.slots_used += 1
        if resp == DECERR:
            self.decerrs.add(cycle)
        elif resp == SLVERR and bank is None and self.needs_bank(sector, False):
            self.nogrants.add(cycle)
        elif resp == SLVERR:
            self.slverrs.add(cycle)
        if resp != OKAY:
            self.rd_event_addr[cycle] = sector.addr & ~(SECTOR - 1)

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
            self.rd_event_addr[cycle] = sector.addr & ~(SECTOR - 1)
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

    def phantom_read(self, cycle, burst):
        """A read that could book this cycle but whose AR was withdrawn still shapes the write's choice."""
        if self.rd_pending:
            return
        addr = beat_addrs(burst.addr, burst.length, burst.size, burst.kind)[0]
        sector = Sector(burst, 0, addr, self.build)
        if self.slots_used >= RET_SLOTS or not self.needs_bank(sector, False):
            return
        bank = self.find(sector, cycle, False)
        if bank is not None:
            self.rd_book[bank] = (sector.part, sector.quad, sector.row, None)
            self.phantom = bank

    def end_cycle(self):
        if self.phantom is not None:
            self.rd_book.pop(self.phantom, None)
            self.phantom = None

    # writes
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
            self.wr_book[bank] = (w_sector.part, w_sector.quad, w_sector.row, gmask, wdata)
            self.booked_writes += 1
            self.max_write_lag = max(self.max_write_lag, bank - cycle)
        if resp == DECERR:
            self.decerrs.add(cycle)
        elif needs and bank is None:
            self.nogrants.add(cycle)
        elif resp == SLVERR:
            self.slverrs.add(cycle)
        self.wr_wait = 0
        acc = resp if w_sector.first else max(self.w_acc, resp)
        self.w_acc = acc
        if w_sector.last:
            self.b_resps.append({"due": cycle + WR_LAT, "resp": acc, "id": w_sector.burst.ident})
            self.b_pushed += 1

    # bank side
    def bank_cycle(self, bank):
        entry = self.rd_book.pop(bank, None)
        if entry is not None:
            part, quad, row, beat = entry
            beat["data"] = self.mem.read((part, quad, row))
            if (part, quad, row) in self.poison:
                beat["resp"] = SLVERR
                beat["user"] = 1
        entry = self.wr_book.pop(bank, None)
        if entry is not None:
            part, quad, row, gmask, data = entry
            self.mem.write((part, quad, row), gmask, data)
