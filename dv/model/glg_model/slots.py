import bisect
from dataclasses import dataclass

from .params import ANCHOR_DELAY, QUADS, RSV_BOOK_MAX, RSV_BOOK_MIN, SLOT_ENTRIES


class SlotTable:
    """Owners of the four rotating slots of every entry, with length and duration."""

    def __init__(self, entries, length=None, duration=1):
        entries = [tuple(e) for e in entries]
        if length is None:
            length = len(entries)
        if not 1 <= length <= SLOT_ENTRIES or not 1 <= duration <= 256:
            raise ValueError("slot table length or duration out of range")
        while len(entries) < SLOT_ENTRIES:
            entries.append((None,) * QUADS)
        self.entries = entries
        self.length = length
        self.duration = duration

    @classmethod
    def fixed(cls, owners, duration=1):
        return cls([tuple(owners)], 1, duration)

    @classmethod
    def rotating(cls, ports, length=4, duration=1):
        # entry e gives port ports[i] rotating slot (i + e) mod 4
        entries = []
        for e in range(length):
            row = [None] * QUADS
            for i, p in enumerate(ports):
                if p is not None:
                    row[(i + e) % QUADS] = p
            entries.append(tuple(row))
        return cls(entries, length, duration)

    @property
    def period(self):
        return self.length * self.duration

    def slots_of(self, port):
        return {v for e in self.entries[: self.length] for v in range(QUADS) if e[v] == port}

    def owns_every_slot(self):
        return all(o is not None for e in self.entries[: self.length] for o in e)


class SlotSchedule:
    """Grant owner of every bank cycle and quadrant of one partition.

    The slot index counts from the latest anchor at or before a bank cycle,
    and the table is the latest one switched in at or before it.
    """

    def __init__(self, table):
        self.anchors = [0]
        self.table_starts = [0]
        self.tables = [table]

    def pulse(self, cycle, table=None):
        """Chirp or frame start at the block input in cycle: entry 0 begins on
        bank cycle cycle + 16, and a frame start's new table with it. A later
        pulse never cancels an earlier pending one."""
        start = cycle + ANCHOR_DELAY
        self.anchors.insert(bisect.bisect_right(self.anchors, start), start)
        if table is not None:
            self.switch(start, table)

    def switch(self, bank_cycle, table):
        """A new table from bank_cycle on, keeping the anchor."""
        i = bisect.bisect_right(self.table_starts, bank_cycle)
        self.table_starts.insert(i, bank_cycle)
        self.tables.insert(i, table)

    def replace(self, table):
        """The table of every bank cycle, before any traffic."""
        self.table_starts = [0]
        self.tables = [table]

    @property
    def latest(self):
        return self.tables[-1]

    def at(self, bank_cycle):
        anchor = self.anchors[bisect.bisect_right(self.anchors, bank_cycle) - 1]
        table = self.tables[bisect.bisect_right(self.table_starts, bank_cycle) - 1]
        index = ((bank_cycle - anchor) // table.duration) % table.length
        return table, index

    def owner(self, bank_cycle, quad):
        if bank_cycle < 0:
            return None
        table, index = self.at(bank_cycle)
        return table.entries[index][(quad - bank_cycle) % QUADS]

    def owners(self, bank_cycle):
        table, index = self.at(bank_cycle)
        entry = table.entries[index]
        return tuple(entry[(q - bank_cycle) % QUADS] for q in range(QUADS))

    def period(self, bank_cycle):
        return self.at(bank_cycle)[0].period


class PortGrants:
    """Grants of one reserved port in the slot schedules of every partition."""

    def __init__(self, parts, port):
        self.port = port
        empty = SlotTable([(None,) * QUADS], 1, 1)
        self.schedules = [SlotSchedule(empty) for _ in range(parts)]

    def set_table(self, part, length, duration, entries, from_bank=None):
        """New table of a partition, for every bank cycle or from from_bank on."""
        table = SlotTable(entries, length, duration)
        if from_bank is None:
            self.schedules[part].replace(table)
        else:
            self.schedules[part].switch(from_bank, table)

    def table(self, part):
        return self.schedules[part].latest

    def chirp(self, cycle):
        for schedule in self.schedules:
            schedule.pulse(cycle)

    def index(self, part, bank_cycle):
        return self.schedules[part].at(bank_cycle)[1]

    def owner(self, part, quad, bank_cycle):
        return self.schedules[part].owner(bank_cycle, quad)

    def own(self, part, quad, bank_cycle):
        return bank_cycle >= 0 and self.owner(part, quad, bank_cycle) == self.port

    def owns_any(self, part):
        return bool(self.table(part).slots_of(self.port))

    def limit(self, part):
        """No-grant limit: four table periods, one full quadrant rotation."""
        return QUADS * self.table(part).period


@dataclass
class Booking:
    cycle: int
    bank_cycle: int | None
    lag: int | None
    late: bool
    nogrant: bool


class ReservedBooker:
    """Booking of reserved sectors of one port on its own grants.

    A sector booked in cycle s goes to the earliest granted, unbooked bank
    cycle of its partition and quadrant from s + 3 on. Past s + 11 it is late
    (a conflict), and past four table periods after that it is not performed.
    """

    def __init__(self, port, schedules):
        self.port = port
        self.schedules = schedules
        self.quad_booked = set()
        self.dir_booked = set()

    def book(self, cycle, part, quad, write=False):
        sched = self.schedules[part]
        first = cycle + RSV_BOOK_MIN
        last = cycle + RSV_BOOK_MAX
        # one table period is too short to see every quadrant when L x D < 4,
        # so the no-grant limit covers four periods (one full rotation)
        limit = last + QUADS * sched.period(last)
        b = first
        while b <= limit:
            if (
                sched.owner(b, quad) == self.port
                and (part, b, quad) not in self.quad_booked
                and (b, write) not in self.dir_booked
            ):
                self.quad_booked.add((part, b, quad))
                self.dir_booked.add((b, write))
                return Booking(cycle, b, b - first, b > last, False)
            b += 1
        return Booking(cycle, None, None, True, True)

    def forget_before(self, bank_cycle):
        self.quad_booked = {k for k in self.quad_booked if k[1] >= bank_cycle}
        self.dir_booked = {k for k in self.dir_booked if k[0] >= bank_cycle}
