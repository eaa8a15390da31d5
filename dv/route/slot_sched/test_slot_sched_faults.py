import random

import cocotb

from route_common import start
from test_slot_sched import GRANT_LEAD, LOCAL_LEAD, QUADS, Bench, random_frame, random_table, reset_for

READ_LEAD = GRANT_LEAD + 1
LOCAL_DELAY = GRANT_LEAD - LOCAL_LEAD
GRANT_W = QUADS + 4 * QUADS

# self-test modes and groups, as SAFETY_TEST encodes them
COMPARE = 0
PARITY = 1
OWNER = 2
SCHED = 0
ARB = 1


def vector_width(ports):
    """SCHED compared vector: index, count, phase, summary load, grant, the local
    grant delay stages, owns_any and the full-table flag."""
    return 6 + 8 + 2 + 1 + GRANT_W + LOCAL_DELAY * GRANT_W + ports + 1


def error_cycles(detected):
    """Cycles of a group output for errors detected in the given cycles (x + 2)."""
    return {x + 2 for x in detected}


def core(dut, name):
    return getattr(dut.u_dut, name)


async def settle(bench, rng, length=None, duration=None):
    """Apply a random full table and run until its grants are out."""
    table = random_table(rng, bench.b.ports, 1.0)
    length = rng.randint(2, 64) if length is None else length
    duration = rng.randint(1, 5) if duration is None else duration
    await bench.step(frame=(table, length, duration))
    await bench.idle(40)
    return table, length, duration


async def recover(bench, rng):
    """Reset, and check that the block runs again with no error."""
    await reset_for(bench, 2)
    await bench.step(frame=random_frame(rng, bench.b.ports))
    await bench.idle(100)


def read_index(bench, cycle):
    """The entry the main copy reads in a cycle: the one of bank cycle cycle + READ_LEAD."""
    return bench.model.grants.at(cycle + READ_LEAD)[1]


def odd_distance(index, delta):
    wrong = (index + delta) % 64
    return bin(index ^ wrong).count("1") % 2 == 1


def invert(handle, low, width):
    value = int(handle.value)
    handle.value = value ^ (((1 << width) - 1) << low)


@cocotb.test()
async def upset_main_phase(dut):
    """A wrong rotation phase in the main copy for one cycle is compared two cycles later and
    the copies stay apart until reset."""
    rng = random.Random(31)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng)
    e = bench.cycle
    bench.sched_expected = lambda y: y >= e + 4
    bench.outputs_checked = False
    await bench.step(action=lambda: invert(core(dut, "u_main").phase, 0, 1))
    await bench.idle(200)
    await recover(bench, rng)


@cocotb.test()
async def upset_main_index(dut):
    """A wrong slot index in the main copy is flagged from its cycle plus four, until a chirp
    start re-anchors both copies and the wrong grants have left the local delay line."""
    rng = random.Random(32)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng, 64, 1)
    e = bench.cycle
    a = e + 100
    # the index is wrong up to the cycle the chirp start reaches the core (a + 1); the grant
    # read then leaves the delay line eleven cycles after it
    last_wrong = a + 1 + 1 + LOCAL_DELAY

    def expected(y):
        if y < e + 4:
            return False
        if y <= a + 1 + 4:
            return True
        if y > last_wrong + 4:
            return False
        return int(dut.sched_error.value) == 1

    bench.sched_expected = expected
    # The copy checks each entry read at the wrong index against its own index, and fails
    # where the two differ in an odd number of bits. Both indexes advance together.
    delta = (read_index(bench, e) ^ 1) - read_index(bench, e)
    bench.parity_expected = lambda y: e <= y - 4 <= a + 1 and odd_distance(read_index(bench, y - 4), delta)
    bench.outputs_checked = False
    await bench.step(action=lambda: invert(core(dut, "u_main").slot_index, 0, 1))
    await bench.idle(a - bench.cycle)
    await bench.step(chirp=True)
    await bench.idle(100)
    await recover(bench, rng)


@cocotb.test()
async def upset_copy_phase(dut):
    """A wrong phase in the copy is compared in its own cycle, and the block's outputs are
    unchanged."""
    rng = random.Random(33)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng)
    f = bench.cycle
    bench.sched_expected = lambda y: y >= f + 2
    await bench.step(action=lambda: invert(core(dut, "u_copy").phase, 0, 1))
    await busy(bench, rng, 200)
    await recover(bench, rng)


@cocotb.test()
async def upset_copy_index(dut):
    """A wrong slot index in the copy, with the block's outputs unchanged."""
    rng = random.Random(34)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng, 64, 1)
    f = bench.cycle
    bench.sched_expected = lambda y: y >= f + 2
    delta = (read_index(bench, f - 2) ^ 1) - read_index(bench, f - 2)
    bench.parity_expected = lambda y: y >= f + 2 and odd_distance(read_index(bench, y - 4), delta)
    await bench.step(action=lambda: invert(core(dut, "u_copy").slot_index, 0, 1))
    await bench.idle(100)
    await recover(bench, rng)


async def busy(bench, rng, cycles):
    end = bench.cycle + cycles
    while bench.cycle < end:
        if bench.frame_allowed() and rng.random() < 0.05:
            await bench.step(frame=random_frame(rng, bench.b.ports))
        else:
            await bench.step(chirp=rng.random() < 0.02)


@cocotb.test()
async def forced_main_output(dut):
    """The main copy's local grant output wrong for one cycle gives one cycle of sched_error,
    four cycles later, and reaches the block's output in its cycle."""
    rng = random.Random(35)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng)
    for _ in range(20):
        e = bench.cycle
        bench.sched_expected = lambda y, e=e: y == e + 4
        bench.skip = {(e, "local")}
        # the last stage of the delay line is the output, and no other flop reads it
        stages = core(dut, "u_main").grant_delay
        await bench.step(action=lambda: invert(stages, (LOCAL_DELAY - 1) * GRANT_W + 4 * QUADS, QUADS))
        await busy(bench, rng, rng.randint(5, 30))
    await recover(bench, rng)


def entry_reads(bench, table, entry, first, last):
    """Cycles in [first, last] in which the main copy reads the given entry of the given
    table, which is the entry of bank cycle c + READ_LEAD."""
    return {c for c in range(first, last + 1) if bench.model.grants.at(c + READ_LEAD) == (table, entry)}


@cocotb.test()
async def corrupt_entry(dut):
    """An entry with a wrong check bit is flagged at both summary loads, and each time the main
    copy reads it and two cycles later when the copy checks it."""
    rng = random.Random(36)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng)
    for bad, length, duration in ((2, 5, 3), (40, 6, 2), (0, 1, 1), (7, 8, 4), (63, 64, 1)):
        t = bench.cycle
        await bench.step(frame=(random_table(rng, bench.b.ports), length, duration), bad_entries=(bad,))
        table = bench.model.grants.latest
        t_clean = t + 200
        # the main copy reads the bad table from t + 2 until the clean frame start reaches it
        reads = entry_reads(bench, table, bad, t + 2, t_clean + 1)
        detected = {t + 2, t + 4} | reads | {c + 2 for c in reads}
        expected = error_cycles(detected)
        bench.parity_expected = lambda y, expected=expected: y in expected
        if bad < length:
            assert reads, "the bad entry is never read"
        await bench.idle(t_clean - bench.cycle)
        await bench.step(frame=random_frame(rng, bench.b.ports))
        await bench.idle(40)
        assert not any(y >= bench.cycle for y in expected)
    await recover(bench, rng)


@cocotb.test()
async def forced_select_line(dut):
    """One select line of the table read forced for one cycle reads a neighbour entry, which both
    copies flag, and the copies still agree."""
    rng = random.Random(37)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng, 64, 1)
    for line in list(range(6)) * 3:
        e = bench.cycle
        bench.parity_expected = lambda y, e=e: y in error_cycles({e, e + 2})
        # the grant of the entry read and its local copy eleven cycles later
        bench.skip = {(e + 1, "grant"), (e + 1 + LOCAL_DELAY, "local")}

        def force(line=line):
            dut.select_line.value = line
            dut.select_fault.value = 1

        await bench.step(action=force)
        dut.select_fault.value = 0
        await bench.idle(rng.randint(15, 30))
    await recover(bench, rng)


@cocotb.test()
async def self_test_compare(dut):
    """COMPARE self-test of every bit index of the SCHED vector, and of indexes past it, other
    groups, other partitions and other modes, which do nothing."""
    rng = random.Random(38)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng)
    width = vector_width(bench.b.ports)
    part = bench.b.parts - 1
    cases = [(COMPARE, SCHED, part, index, True) for index in range(width)]
    cases += [(COMPARE, SCHED, part, index, False) for index in (width, width + 1, 1000, 0xFFFF)]
    cases += [(COMPARE, ARB, part, 0, False), (COMPARE, SCHED, part - 1, 0, False), (OWNER, SCHED, part, 0, False)]
    for mode, group, test_part, index, fires in cases:
        d = bench.cycle
        bench.sched_expected = lambda y, d=d, fires=fires: fires and y == d + 3
        await bench.step(action=lambda: drive_test(dut, mode, group, test_part, index))
        bench.clear_test()
        await bench.idle(3)
    await bench.idle(10)


@cocotb.test()
async def self_test_parity(dut):
    """PARITY self-test inverts the main copy's check of one read, in its partition only."""
    rng = random.Random(39)
    bench = Bench(dut)
    await start(dut)
    await settle(bench, rng)
    part = bench.b.parts - 1
    for group in range(7):
        for test_part, fires in ((part, True), (part - 1, False)):
            d = bench.cycle
            bench.parity_expected = lambda y, d=d, fires=fires: fires and y == d + 3
            await bench.step(action=lambda: drive_test(dut, PARITY, group, test_part, rng.getrandbits(16)))
            bench.clear_test()
            await busy(bench, rng, 5)
    await bench.idle(10)


def drive_test(dut, mode, group, part, index):
    """A SAFETY_TEST request as glg_regs drives it, valid for this cycle."""
    dut.test_valid.value = 1
    dut.test_mode.value = mode
    dut.test_group.value = group
    dut.test_part.value = part
    dut.test_index.value = index
