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
    """Grant owner of every bank cycle and quadrant of one partition."""

    def __init__(self, table):
        self.starts = [0]
        self.tables = [table]

    def pulse(self, cycle, table=None):
        # every pulse anchors entry 0 at its own cycle + ANCHOR_DELAY; a later
        # pulse never cancels an earlier pending one
        if table is None:
            table = self.tables[-1]
        self.starts.append(cycle + ANCHOR_DELAY)
        self.tables.append(table)

    def at(self, bank_cycle):
        i = bisect.bisect_right(self.starts, bank_cycle) - 1
        table = self.tables[i]
        index = ((bank_cycle - self.starts[i]) // table.duration) % table.length
        return table, index

    def owner(self, bank_cycle, quad):
        table, index = self.at(bank_cycle)
        return table.entries[index][(quad - bank_cycle) % QUADS]

    def owners(self, bank_cycle):
        table, index = self.at(bank_cycle)
        entry = table.entries[index]
        return tuple(entry[(q - bank_cycle) % QUADS] for q in range(QUADS))

    def period(self, bank_cycle):
        return self.at(bank_cycle)[0].period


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
