import bisect
import random

import cocotb
from cocotb.triggers import FallingEdge

from glg_model.slots import SlotSchedule, SlotTable
from pkg_layout import PORT_W, QUADS, SLOT_ENTRIES, SLOT_W, pack_array, pack_slot_entry
from route_common import build, start

GRANT_LEAD = 13
LOCAL_LEAD = 2
EMPTY = (None,) * QUADS


class Schedule:
    """Owners of every bank cycle from the reference model's slot schedule, and
    the table the configuration outputs show, which changes two cycles after
    the frame start that applies it."""

    def __init__(self, table, length, duration):
        self.grants = SlotSchedule(SlotTable(table, length, duration))
        self.cfg_cycles = [0]
        self.cfg_tables = [(table, length, duration)]

    def pulse(self, cycle, new=None):
        self.grants.pulse(cycle, SlotTable(*new) if new is not None else None)
        if new is not None:
            self.cfg_cycles.append(cycle + 2)
            self.cfg_tables.append(new)

    def owners(self, bank_cycle):
        return self.grants.owners(bank_cycle)

    def active(self, cycle):
        return self.cfg_tables[bisect.bisect_right(self.cfg_cycles, cycle) - 1]


def summary(ports, active):
    table, length, _ = active
    owns = 0
    full = 1
    for e in range(length):
        for owner in table[e]:
            if owner is None:
                full = 0
            elif owner < ports:
                owns |= 1 << owner
    return owns, full


def pack_table(table, bad_entries=()):
    return pack_array([pack_slot_entry(e, i, i in bad_entries) for i, e in enumerate(table)], SLOT_W)


def decode(valid, owner):
    return tuple(((owner >> (PORT_W * q)) & 0xF) if (valid >> q) & 1 else None for q in range(QUADS))


def random_table(rng, ports, density=None):
    density = rng.choice([0.2, 0.5, 0.8, 1.0]) if density is None else density
    table = []
    for _ in range(SLOT_ENTRIES):
        table.append(tuple(
            (rng.randrange(16) if rng.random() < 0.1 else rng.randrange(ports))
            if rng.random() < density else None for _ in range(QUADS)))
    return table


def latin_table(ports, length):
    """Entry e gives port i rotating slot (i + e) mod 4."""
    table = []
    for e in range(length):
        row = [None] * QUADS
        for i in range(min(ports, QUADS)):
            row[(i + e) % QUADS] = i
        table.append(tuple(row))
    return table + [EMPTY] * (SLOT_ENTRIES - length)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.b = build()
        assert int(dut.num_ports.value) == self.b.ports
        self.reset_model()
        self.checked = 0
        self.granted = 0
        dut.chirp_pin.value = 0
        dut.frame_pin.value = 0
        dut.apply.value = 0
        dut.select_fault.value = 0
        dut.select_line.value = 0
        dut.shadow_slots.value = 0
        dut.shadow_len_m1.value = 0
        dut.shadow_dur_m1.value = 0
        self.clear_test()

    def reset_model(self):
        self.model = Schedule([EMPTY] * SLOT_ENTRIES, 64, 1)
        self.cycle = 0
        self.last_frame = None
        self.expect_clean()

    def expect_clean(self):
        # outputs a fault test expects to differ from the schedule, as (cycle, output) pairs
        self.skip = set()
        self.outputs_checked = True
        # error flags expected high, as predicates of the cycle
        self.sched_expected = lambda y: False
        self.parity_expected = lambda y: False

    def clear_test(self):
        dut = self.dut
        dut.test_valid.value = 0
        dut.test_mode.value = 0
        dut.test_group.value = 0
        dut.test_part.value = 0
        dut.test_index.value = 0

    def check_errors(self):
        dut, y = self.dut, self.cycle
        got = int(dut.sched_error.value)
        assert got == int(self.sched_expected(y)), f"cycle {y}: sched_error {got}"
        got = int(dut.parity_error.value)
        assert got == int(self.parity_expected(y)), f"cycle {y}: parity_error {got}"

    def check(self):
        dut, y = self.dut, self.cycle
        self.check_errors()
        if not self.outputs_checked:
            return
        want = self.model.owners(y + GRANT_LEAD) if y >= 1 else EMPTY
        got = decode(int(dut.grant_valid.value), int(dut.grant_owner.value))
        if (y, "grant") not in self.skip:
            assert got == want, f"cycle {y}: grant for bank cycle {y + GRANT_LEAD} is {got}, expected {want}"
        want_local = self.model.owners(y + LOCAL_LEAD) if y >= GRANT_LEAD - LOCAL_LEAD else EMPTY
        got_local = decode(int(dut.local_valid.value), int(dut.local_owner.value))
        if (y, "local") not in self.skip:
            assert got_local == want_local, f"cycle {y}: local grant {got_local}, expected {want_local}"
        owns, full = summary(self.b.ports, self.model.active(y - 1)) if y >= 1 else (0, 0)
        assert int(dut.owns_any.value) == owns, f"cycle {y}: owns_any {int(dut.owns_any.value):#x}, expected {owns:#x}"
        assert int(dut.full_table.value) == full, f"cycle {y}: full_table"
        self.checked += 1
        self.granted += sum(o is not None for o in got)

    def frame_allowed(self):
        """Frame starts at the block's input must be at least four cycles apart."""
        return self.last_frame is None or self.cycle - self.last_frame >= 4

    async def step(self, chirp=False, frame=None, bad_entries=(), action=None):
        """Check this cycle's outputs, then drive the pins for it.

        frame is None for no frame start, False for a frame start with nothing
        armed, or a (table, length, duration) tuple to apply. bad_entries get a
        wrong check bit, and action runs after the check, in the same cycle.
        """
        self.check()
        dut = self.dut
        if action is not None:
            action()
        dut.chirp_pin.value = int(chirp)
        dut.frame_pin.value = int(frame is not None)
        dut.apply.value = 0
        if frame is not None:
            assert self.frame_allowed(), f"cycle {self.cycle}: frame start too close to the last one"
            self.last_frame = self.cycle
        if frame:
            table, length, duration = frame
            dut.shadow_slots.value = pack_table(table, bad_entries)
            dut.shadow_len_m1.value = length - 1
            dut.shadow_dur_m1.value = duration - 1
            dut.apply.value = 1
        if chirp or frame is not None:
            self.model.pulse(self.cycle, frame if frame else None)
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()


def random_frame(rng, ports):
    length = rng.choice([1, 2, 3, 4, 5, 7, 16, 64, rng.randint(1, 64)])
    duration = rng.choice([1, 1, 2, 3, 4, 5, 16, rng.randint(1, 256)])
    return (random_table(rng, ports), length, duration)


@cocotb.test()
async def random_schedule(dut):
    """Random tables, lengths, durations, chirp spacings and table switches."""
    rng = random.Random(21)
    bench = Bench(dut)
    await start(dut)
    await bench.step(frame=random_frame(rng, bench.b.ports))
    spacings = [1, 2, 3, 4, 5, 6, 7, 9, 13, 15, 16, 17, 31, 64]
    while bench.cycle < 30000:
        gap = rng.choice(spacings + [rng.randint(1, 300)])
        await bench.idle(gap - 1)
        what = rng.random()
        if what < 0.25 and not bench.frame_allowed():
            await bench.step(chirp=True)
        elif what < 0.15:
            await bench.step(frame=random_frame(rng, bench.b.ports))
        elif what < 0.2:
            await bench.step(frame=False)
        elif what < 0.25:
            await bench.step(chirp=True, frame=random_frame(rng, bench.b.ports))
        else:
            await bench.step(chirp=True)
    await bench.idle(40)
    dut._log.info(f"checked {bench.checked} cycles, {bench.granted} granted quadrant cycles")
    assert bench.granted > 10000


@cocotb.test()
async def chirp_phases(dut):
    """Four-port Latin tables with chirp starts at every phase and spacings of 1, 2 and 3 mod 4."""
    rng = random.Random(22)
    bench = Bench(dut)
    await start(dut)
    for duration in (1, 2, 3, 5):
        for length in (1, 4, 6):
            await bench.step(frame=(latin_table(bench.b.ports, length), length, duration))
            await bench.idle(20)
            for phase in range(4):
                for spacing in (4 * rng.randint(1, 8) + 1, 4 * rng.randint(1, 8) + 2,
                                4 * rng.randint(1, 8) + 3, 4 * rng.randint(1, 8)):
                    await bench.idle(phase)
                    await bench.step(chirp=True)
                    await bench.idle(spacing - 1)
                    await bench.step(chirp=True)
            await bench.idle(30)


@cocotb.test()
async def early_chirp_mid_slot(dut):
    """Long slots cut short by chirp starts that come early, mid-slot, and back to back."""
    rng = random.Random(23)
    bench = Bench(dut)
    await start(dut)
    await bench.step(frame=(random_table(rng, bench.b.ports, 1.0), 8, 40))
    await bench.idle(100)
    for spacing in (1, 1, 2, 3, 7, 15, 16, 17, 20, 39, 41, 100, 333):
        await bench.step(chirp=True)
        await bench.idle(spacing - 1)
    # frame start and chirp start in the same cycle, then a frame start during the anchor delay
    await bench.step(chirp=True, frame=(random_table(rng, bench.b.ports, 0.7), 3, 7))
    await bench.idle(5)
    await bench.step(frame=(random_table(rng, bench.b.ports, 0.9), 64, 1))
    await bench.idle(3)
    await bench.step(frame=False)
    await bench.idle(200)


@cocotb.test()
async def full_table_flag(dut):
    """The flag and owner summary follow the active table and its length."""
    rng = random.Random(24)
    bench = Bench(dut)
    await start(dut)
    full = [tuple(rng.randrange(bench.b.ports) for _ in range(QUADS)) for _ in range(SLOT_ENTRIES)]
    holes = list(full)
    holes[10] = (None, 1, 2, 3)
    for frame in ((full, 64, 1), (holes, 10, 2), (holes, 11, 2), (holes, 64, 1), ([EMPTY] * 64, 1, 1)):
        await bench.step(frame=frame)
        await bench.idle(30)


@cocotb.test()
async def reset_mid_schedule(dut):
    """A reset in the middle of a busy table clears the grants, and the first frame start after it works."""
    rng = random.Random(25)
    bench = Bench(dut)
    await start(dut)
    await bench.step(frame=(random_table(rng, bench.b.ports, 1.0), 5, 3))
    await bench.idle(60)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    for _ in range(2):
        await FallingEdge(dut.clk)
        assert int(dut.grant_valid.value) == 0 and int(dut.local_valid.value) == 0
        assert int(dut.owns_any.value) == 0 and int(dut.full_table.value) == 0
    dut.rst_n.value = 1
    bench.reset_model()
    await bench.step(frame=(random_table(rng, bench.b.ports, 1.0), 6, 2))
    await bench.idle(100)


@cocotb.test()
async def frame_starts_four_apart(dut):
    """Tables applied at frame starts four to six cycles apart, some with chirp starts, raise no error."""
    rng = random.Random(26)
    bench = Bench(dut)
    await start(dut)
    for _ in range(200):
        frame = random_frame(rng, bench.b.ports) if rng.random() < 0.8 else False
        await bench.step(chirp=rng.random() < 0.2, frame=frame)
        for _ in range(rng.choice([4, 4, 4, 5, 6]) - 1):
            await bench.step(chirp=rng.random() < 0.1)
    await bench.idle(40)


# every flop of the scheduler, its copy, the pipes and the comparator
STATE_FLOPS = [f"{core}.{name}" for core in ("u_main", "u_copy") for name in (
    "slot_index", "slot_count", "phase", "grant", "grant_delay", "summary_load", "owns_any",
    "full_table", "parity_flag")] + [
    "u_copy_reset.stage", "u_copy_inputs.stage", "u_main_state.stage", "u_cmp.rst_history",
    "u_cmp.mismatch", "test_q", "copy_checked", "sched_error", "parity_error"]


def scramble(dut, rng):
    for path in STATE_FLOPS:
        handle = dut.u_dut
        for name in path.split("."):
            handle = getattr(handle, name)
        handle.value = rng.getrandbits(len(handle))


async def reset_for(bench, cycles, rng=None):
    """Reset from this cycle on for the given number of cycles, from a random state
    when rng is given. The error flags stay low throughout."""
    dut = bench.dut
    bench.check()
    bench.expect_clean()
    dut.rst_n.value = 0
    dut.chirp_pin.value = 0
    dut.frame_pin.value = 0
    dut.apply.value = 0
    if rng is not None:
        scramble(dut, rng)
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        if rng is None:
            bench.check_errors()
    dut.rst_n.value = 1
    bench.reset_model()


async def busy_run(bench, rng, cycles):
    """Random tables at frame starts at least four cycles apart, and chirp starts."""
    end = bench.cycle + cycles
    while bench.cycle < end:
        if bench.frame_allowed() and rng.random() < 0.3:
            await bench.step(frame=random_frame(rng, bench.b.ports), chirp=rng.random() < 0.3)
        else:
            await bench.step(chirp=rng.random() < 0.05)


@cocotb.test()
async def resets_mid_run(dut):
    """Resets of 1, 2, 3 and 20 cycles at every offset from a frame start, with no error."""
    rng = random.Random(27)
    bench = Bench(dut)
    await start(dut)
    for cycles in (1, 2, 3, 20):
        for offset in range(8):
            await busy_run(bench, rng, 40)
            while not bench.frame_allowed():
                await bench.step()
            await bench.step(frame=random_frame(rng, bench.b.ports))
            await bench.idle(offset)
            await reset_for(bench, cycles)
            if rng.random() < 0.5:
                await bench.step(frame=random_frame(rng, bench.b.ports))
            await busy_run(bench, rng, 40)
    await bench.idle(40)


@cocotb.test()
async def resets_from_random_state(dut):
    """Resets of 1, 2, 3 and 20 cycles from random values in every flop, with no error after them."""
    rng = random.Random(28)
    bench = Bench(dut)
    scramble(dut, rng)
    await start(dut, reset_cycles=1)
    for cycles in (1, 2, 3, 20) * 4:
        await busy_run(bench, rng, 60)
        await reset_for(bench, cycles, rng)
        await bench.step(frame=random_frame(rng, bench.b.ports))
    await busy_run(bench, rng, 60)
    await bench.idle(40)
