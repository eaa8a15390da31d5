from collections import deque

import cocotb
from cocotb.triggers import ReadOnly

from glg_env import TestFailure, dram_line_addr, part_line_addr, part_line_split
from glg_model.addrmap import SLVERR
from glg_model import SlotTable
from rsv_env import (
    CONFLICT_COUNT,
    DL_CONFLICT,
    DL_LATE,
    DL_NOGRANT,
    DL_STATUS,
    ECC_DOUBLE,
    ECC_SINGLE,
    ERR_COUNT_ECC_DOUBLE,
    ERR_COUNT_ECC_SINGLE,
    ERR_IRQ_EN,
    ERR_STATUS,
    LATE_COUNT,
    SCRUB_INTERVAL,
    STATUS,
    port_reg,
    RsvEnv,
)
from glg_model.params import RSV_AR_CONT, RSV_AR_DECODE, RSV_RD_LAT, RSV_W_DECODE, RSV_WR_LAT
from rsv_load import BeLoad, DramActivity, dram_region, latency_summary, reserved_stream, scratch_region
from rsv_stim import (
    block_sweep,
    bursts_of,
    cache_mode,
    layout,
    mode,
    one_slot_table,
    rand_data,
    sweep_coords,
    sweep_layout,
)

RESERVED4 = (0, 1, 2, 3)
LOAD_SECTORS = 4000
# best-effort load includes cached DRAM-space traffic that misses in a few sets
BE_DRAM = True
# scratchpad ways of the load tests; the rest of each partition is cache
LOAD_SPLIT = 12
# release cycle of W beats that the test gives later by hand
HELD = 1 << 40


async def setup(env, tables, modes=None, reserved=RESERVED4):
    await env.start()
    await env.wait_init()
    mask = sum(1 << p for p in reserved)
    await env.program_class(mask)
    for part, table in tables.items():
        await env.program_part(part, table=table, mode=(modes or {}).get(part))
    for part, m in (modes or {}).items():
        if part not in tables:
            await env.program_part(part, mode=m)
    await env.frame()
    await env.enable_deadline_irq()


async def measure_leads(env, port, part):
    """Decode times of a reserved port from idle (AR valid to handshake, AW handshake to first W), checked
    against the specification and handed to the timing models."""
    d = env.drivers[port]
    addr = env.scratch(part, 20)
    w = d.write(addr, [rand_data(env.rng)], start=env.cycle + 2)
    await env.drain()
    r = d.read(addr, start=env.cycle + 2)
    await env.drain()
    read_lead = r.handshake - r.valid_from
    write_lead = w.first_w - w.handshake
    if (read_lead, write_lead) != (RSV_AR_DECODE, RSV_W_DECODE):
        raise TestFailure(f"reserved decode time from idle: read {read_lead}, write {write_lead} cycles, "
                          f"expected {RSV_AR_DECODE} and {RSV_W_DECODE}")
    for t in env.timing.values():
        t.read_lead = read_lead
        t.write_lead = write_lead
    env.dut._log.info("reserved decode time: read %d cycles, write %d cycles", read_lead, write_lead)
    return read_lead, write_lead


@cocotb.test()
async def smoke_reserved(dut):
    """one reserved port reads and writes its scratchpad at the exact latency"""
    env = RsvEnv(dut, RESERVED4, seed=3)
    table = one_slot_table(RESERVED4)
    await setup(env, {0: table, 1: table})
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    for n in range(0, 64, 8):
        d.write(env.scratch(0, n), [rand_data(env.rng) for _ in range(8)])
    await env.drain()
    for n in range(0, 64, 16):
        d.read(env.scratch(0, n), length=15)
    await env.drain()
    t = env.timing[0]
    if t.read_beats_done != 65 or t.writes_done != 9:
        env.errors.append("%d read beats and %d write responses checked, expected 65 and 9"
                          % (t.read_beats_done, t.writes_done))
    env.check()


# (channels, element bytes, range bins, chirps); the last ones are blocks of larger cubes
SWEEP_CASES = (
    (1, 4, 128, 64),
    (2, 8, 128, 64),
    (3, 4, 128, 64),
    (5, 8, 128, 64),
    (7, 4, 128, 64),
    (12, 8, 128, 64),
    (192, 4, 128, 64),
    (256, 8, 128, 64),
    (3, 8, 1024, 512),
    (7, 8, 512, 256),
    (256, 4, 1024, 512),
)
# the blocks with the worst booking lag of the analysis, swept in short bursts:
# (order, bins, chirps, chans, elem, r0, rn, c0, cn, v0, vn)
SWEEP_WORST = (
    (1, 128, 64, 256, 4, 0, 4, 0, 5, 0, 51),
    (1, 128, 64, 256, 4, 0, 4, 0, 3, 0, 85),
    (2, 128, 64, 8, 4, 0, 4, 0, 51, 0, 5),
    (2, 128, 64, 4, 8, 4, 4, 0, 64, 0, 3),
)


def sweep_cases():
    for i, (chans, elem, bins, chirps) in enumerate(SWEEP_CASES):
        for order in range(3):
            yield order, sweep_layout(chans, elem, order, bins, chirps, shift=(i + order) % 4)
    for spec in SWEEP_WORST:
        yield spec[0], layout(*spec[1:])


# chirp spacings: 1, 2, 3 and 0 mod 4, and short ones that land inside a pending re-anchor
CHIRP_SPACINGS = (97, 98, 99, 100, 5, 6, 7, 13)


def sweep_bursts(env, part, order, cube, rotate=0):
    addrs = [env.cube_addr(part, order, r, c, v) for r, c, v in sweep_coords(cube, order)]
    rotate %= len(addrs)
    return bursts_of(addrs[rotate:] + addrs[:rotate])


async def check_quiet(env, ports, what, global_status=True):
    """Per-port counters as the model predicts (zero conflicts), and the deadline status and interrupt clear."""
    for p in ports:
        conflict, late = await env.port_counters(p)
        expected = env.timing[p].conflicts
        if conflict != expected or expected:
            env.errors.append("%s: port %d CONFLICT_COUNT %d, model %d, target 0" % (what, p, conflict, expected))
        if late != env.timing[p].late_cycles:
            env.errors.append("%s: port %d LATE_COUNT %d, model %d" % (what, p, late, env.timing[p].late_cycles))
    if not global_status:
        return
    dl = await env.apb.read_ok(DL_STATUS)
    if dl & 7:
        env.errors.append("%s: DL_STATUS 0x%x" % (what, dl))
    if env.irq_deadline_seen is not None:
        env.errors.append("%s: irq_deadline high in cycle %d" % (what, env.irq_deadline_seen))


def report_bubbles(env, ports, what, fail=False):
    """Handshakes the port held back although the slot schedule allowed them.

    Only the idle-start probes and the hand-off test fail on them. Elsewhere
    they are logged, because a W beat that chooses second can be held for one
    cycle although it could be booked.
    """
    for p in ports:
        bubbles = env.timing[p].bubbles
        if bubbles:
            kind, cycle, addr = bubbles[0]
            text = "%s: port %d held %d handshakes it could take, first %s 0x%x in cycles %s" % (
                what, p, len(bubbles), kind, addr, [b[1] for b in bubbles[:8]])
            if fail:
                env.errors.append(text)
            else:
                env.dut._log.info(text)
            bubbles.clear()


@cocotb.test()
async def sweep_four_ports(dut):
    """four reserved ports sweep one partition in every order over a spread of layouts, with chirp starts"""
    env = RsvEnv(dut, RESERVED4, seed=21)
    await setup(env, {0: one_slot_table(RESERVED4), 1: one_slot_table(RESERVED4)})
    await measure_leads(env, 0, 1)
    status = await env.apb.read_ok(STATUS)
    if not status >> 8 & 1:
        env.errors.append("STATUS.FULL_TABLE of partition 0 clear under a table that owns every slot")
    phase = 0
    for i, (order, cube) in enumerate(sweep_cases()):
        table = one_slot_table(RESERVED4, length=1 + phase % 4, duration=1 + (3 * phase) % 7,
                               first_slot=phase)
        await env.program_part(0, table=table, mode=mode(cube=cube))
        await env.frame()
        what = "V %d E %d bins %d chirps %d order %d block r %d+%d c %d+%d v %d+%d" % (
            cube.chans, cube.elem, cube.bins, cube.chirps, order,
            cube.r0, cube.rn, cube.c0, cube.cn, cube.v0, cube.vn)

        # each port writes a quarter of the block, then every port reads all of it
        addrs = [env.cube_addr(0, order, r, c, v) for r, c, v in block_sweep(cube, order)]
        quarter = -(-len(addrs) // 4)
        for p in RESERVED4:
            start = env.cycle + 2 + p
            for addr, beats in bursts_of(addrs[p * quarter:(p + 1) * quarter]):
                env.drivers[p].write(addr, [rand_data(env.rng) for _ in range(beats)], start=start)
        await env.drain()
        begin = env.cycle + 4
        for p in RESERVED4:
            for addr, beats in sweep_bursts(env, 0, order, cube, rotate=p * 37 + 5 * i):
                env.drivers[p].read(addr, length=beats - 1, start=begin + p)

        # chirp starts at every phase and spacing while the sweeps run
        spacing = CHIRP_SPACINGS[phase % len(CHIRP_SPACINGS)]
        at = begin + 8 + phase % 4
        while at < begin + len(addrs) + 64:
            env.pulse(at)
            at += spacing
        phase += 1
        await env.drain()
        await check_quiet(env, RESERVED4, what)
        lag = max(max(env.timing[p].read_lags or [0]) for p in RESERVED4)
        gaps = sum(len(env.timing[p].bubbles) for p in RESERVED4)
        env.dut._log.info("%s: worst booking lag %d, %d handshakes later than possible", what, lag, gaps)
        for p in RESERVED4:
            env.timing[p].bubbles.clear()
        if env.collect():
            env.check()
        for p in RESERVED4:
            env.timing[p].read_lags.clear()
    err = await env.apb.read_ok(ERR_STATUS)
    if err & ~1:
        env.errors.append("ERR_STATUS 0x%x after sweeps" % err)
    env.check()


def probe_addr(env, part, quad):
    """A random scratchpad sector of the given quadrant."""
    row = env.rng.randrange(16 * env.build.sets)
    return env.scratch(part, 4 * row + (quad ^ row) % 4)


@cocotb.test()
async def anchor_and_switch(dut):
    """reads and writes from idle around chirp starts mid-slot and frame starts that switch the table"""
    env = RsvEnv(dut, (0, 1), seed=33)
    table_a = SlotTable([(0, None, None, None), (None, 1, None, None)], 2, 8)
    table_b = SlotTable([(None, None, None, None), (None, None, 0, 1), (1, None, None, 0)], 3, 5)
    await setup(env, {0: one_slot_table((0, 1))}, reserved=(0, 1))
    await measure_leads(env, 0, 0)
    await env.program_part(0, table=table_a)
    await env.frame()
    probes = 0

    # chirp starts arriving early, at every offset from the reads
    for delta in range(0, 26):
        release = env.cycle + 40
        env.pulse(release - delta)
        env.drivers[0].read(probe_addr(env, 0, delta % 4), start=release)
        env.drivers[1].write(probe_addr(env, 0, (delta + 1) % 4), [rand_data(env.rng)], start=release)
        await env.drain()
        probes += 2

    # two pulses inside one anchor delay
    for delta in range(0, 16, 3):
        release = env.cycle + 40
        env.pulse(release - 20)
        env.pulse(release - 20 + delta + 1)
        env.drivers[0].read(probe_addr(env, 0, delta % 4), start=release)
        await env.drain()
        probes += 1

    # frame starts that switch between the two tables, reads released at every offset
    tables = (table_b, table_a)
    for delta in range(0, 24):
        table = tables[delta % 2]
        await env.program_part(0, table=table)
        frame_at = env.cycle + 4
        env.pulse(frame_at, "frame")
        release = frame_at + delta
        env.drivers[0].read(probe_addr(env, 0, delta % 4), start=release)
        env.drivers[1].read(probe_addr(env, 0, (delta + 2) % 4), start=release)
        await env.drain()
        probes += 2
    await env.check_active_table(0, tables[23 % 2])
    for p in (0, 1):
        if env.timing[p].conflicts:
            env.errors.append("port %d: model predicts conflicts for single-sector probes" % p)
    await check_quiet(env, (0, 1), "probes")
    env.dut._log.info("%d probes", probes)
    report_bubbles(env, (0, 1), "probes", fail=True)
    env.check()


@cocotb.test()
async def reserved_errors(dut):
    """every disallowed reserved access is answered at the exact latency and changes nothing"""
    env = RsvEnv(dut, (0, 1), seed=45)
    cube = layout(128, 64, 3, 4, 0, 16, 2, 8, 0, 3)
    await setup(env, {0: one_slot_table((0, 1)), 1: one_slot_table((None, 1))},
                modes={0: mode(split=8, cube=cube)}, reserved=(0, 1))
    await measure_leads(env, 0, 0)
    await env.apb.write_ok(ERR_IRQ_EN, 0x3)
    d = env.drivers[0]
    limit = 4 * 8 * env.build.sets
    valid = [env.scratch(0, n) for n in (0, 5, 77, limit - 1)]
    for addr in valid:
        d.write(addr, [rand_data(env.rng)])
    await env.drain()

    reads = [
        (0x10_0000_0000 + 2 * 0x20_0000, 0),  # scratchpad window of a partition the build lacks
        (0x40_0000_0000, 3),  # no window
        (env.scratch(0, limit + 40), 0),  # beyond the split
        (env.scratch(0, limit - 4), 7),  # burst running past the split
        (env.cube_addr(0, 0, 0, 0, 0), 1),  # chirp outside the block
        (env.cube_addr(0, 1, 0, 2, 0), 3),  # block row
        (env.cube_addr(0, 2, 0, 2, 0), 3),  # channel 3 is padding
        (0x0000_1000, 1),  # dram linear
        (0x30_0000_0000, 0),  # dram cube
        (env.scratch(1, 12), 2),  # partition where port 0 owns no slot
    ]
    for addr, length in reads:
        d.read(addr, length=length)
    await env.drain()

    full = (1 << 32) - 1
    d.write(0x0000_2000, [rand_data(env.rng)])  # dram linear
    d.write(0x40_0000_0000, [rand_data(env.rng)])  # no window
    d.write(env.scratch(0, limit + 3), [rand_data(env.rng)] * 2)  # beyond the split
    d.write(env.scratch(1, 9), [rand_data(env.rng)])  # no slot
    d.write(valid[0], [rand_data(env.rng)], length=0, size=2, user=1)  # atomic add
    d.write(valid[1], [rand_data(env.rng)], length=0, size=3, user=9)  # malformed atomic
    d.write(valid[2], [rand_data(env.rng)], strb=[full & ~0x3])  # granule 0 partly covered
    d.write(valid[3], [rand_data(env.rng)], strb=[0x00F0_0F0F])  # several partial granules
    await env.drain()
    for addr in valid:
        d.read(addr)
    d.read(env.scratch(1, 9))
    await env.drain()
    err = await env.apb.read_ok(ERR_STATUS)
    if err & 3 != 3:
        env.errors.append("ERR_STATUS 0x%x, DECERR and SLVERR expected" % err)
    if env.irq_error_seen is None:
        env.errors.append("irq_error never raised")
    await check_quiet(env, (0, 1), "errors")
    report_bubbles(env, (0, 1), "errors")
    env.check()


@cocotb.test()
async def poisoned_reserved_read(dut):
    """a double-bit error on a reserved read returns poisoned exactly on time, a single-bit one corrected"""
    env = RsvEnv(dut, (0, 1), seed=52)
    await setup(env, {0: one_slot_table((0, 1))}, reserved=(0, 1))
    await env.apb.write_ok(SCRUB_INTERVAL, 0)
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    base = 200
    d.write(env.scratch(0, base), [rand_data(env.rng) for _ in range(8)])
    await env.drain()
    double = env.model.decode(0, env.scratch(0, base + 2))
    single = env.model.decode(0, env.scratch(0, base + 5))
    env.flip(0, double.quad, double.row, 3, (4, 20))
    env.model.poison_granules(double, 1 << 3)
    env.flip(0, single.quad, single.row, 6, (11,))
    counts = [await env.apb.read_ok(a) for a in (ERR_COUNT_ECC_SINGLE, ERR_COUNT_ECC_DOUBLE)]
    d.read(env.scratch(0, base), length=7)
    await env.drain()
    await env.clocks(4)
    after = [await env.apb.read_ok(a) for a in (ERR_COUNT_ECC_SINGLE, ERR_COUNT_ECC_DOUBLE)]
    if after[0] - counts[0] != 1 or after[1] - counts[1] != 1:
        env.errors.append("ECC counts moved by %d single and %d double, expected 1 and 1"
                          % (after[0] - counts[0], after[1] - counts[1]))
    err = await env.apb.read_ok(ERR_STATUS)
    if err & (ECC_DOUBLE | ECC_SINGLE) != ECC_DOUBLE | ECC_SINGLE:
        env.errors.append("ERR_STATUS 0x%x after single and double ECC errors" % err)

    # a partial write keeps the poison, a full write clears it
    d.write(env.scratch(0, base + 2), [rand_data(env.rng)], strb=[0xFFFF_3FFF])
    await env.drain()
    d.read(env.scratch(0, base + 2))
    await env.drain()
    d.write(env.scratch(0, base + 2), [rand_data(env.rng)])
    await env.drain()
    d.read(env.scratch(0, base), length=3)
    await env.drain()
    await check_quiet(env, (0, 1), "poison")
    report_bubbles(env, (0, 1), "poison")
    env.check()


async def clear_counters(env, ports):
    for p in ports:
        await env.apb.write_ok(port_reg(p, CONFLICT_COUNT), 0)
        await env.apb.write_ok(port_reg(p, LATE_COUNT), 0)
        env.timing[p].clear_counts()
    await env.apb.write_ok(DL_STATUS, 0xF)
    env.irq_deadline_seen = None


async def check_late(env, port, what):
    conflict, late = await env.port_counters(port)
    expected = env.timing[port].late_cycles
    if late != expected or not expected:
        env.errors.append("%s: port %d LATE_COUNT %d, model %d" % (what, port, late, expected))
    if conflict:
        env.errors.append("%s: port %d CONFLICT_COUNT %d" % (what, port, conflict))
    dl = await env.apb.read_ok(DL_STATUS)
    if not dl & DL_LATE:
        env.errors.append("%s: DL_STATUS 0x%x without RSV_LATE" % (what, dl))
    if env.irq_deadline_seen is None:
        env.errors.append("%s: irq_deadline not raised" % what)


@cocotb.test()
async def ready_held_low(dut):
    """RREADY and BREADY held low on one reserved port: late cycles counted, the other port on time"""
    env = RsvEnv(dut, (0, 1), seed=61)
    await setup(env, {0: one_slot_table((0, 1))}, reserved=(0, 1))
    await measure_leads(env, 0, 0)
    d0, d1 = env.drivers[0], env.drivers[1]
    for n in range(0, 256, 64):
        d0.write(env.scratch(0, n), [rand_data(env.rng) for _ in range(64)])
    await env.drain()
    await clear_counters(env, (0, 1))

    begin = env.cycle + 10
    for stall_start, stall_len in ((40, 6), (90, 3), (120, 1)):
        low = range(begin + stall_start, begin + stall_start + stall_len)
        prev = d0.rready
        d0.rready = lambda c, low=low, prev=prev: c not in low and prev(c)
    for n in range(0, 128, 32):
        d0.read(env.scratch(0, n), length=31, start=begin)
        d1.read(env.scratch(0, 128 + n), length=31, start=begin)
    await env.drain()
    d0.rready = lambda c: 1
    await check_late(env, 0, "RREADY low")
    await check_quiet(env, (1,), "RREADY low, other port", global_status=False)
    await clear_counters(env, (0, 1))

    begin = env.cycle + 10
    low = set(range(begin + 30, begin + 35)) | {begin + 40}
    d0.bready = lambda c: c not in low
    for n in range(16):
        d0.write(env.scratch(0, 256 + 4 * n), [rand_data(env.rng) for _ in range(2)], start=begin)
        d1.write(env.scratch(0, 384 + 4 * n), [rand_data(env.rng) for _ in range(2)], start=begin)
    await env.drain()
    d0.bready = lambda c: 1
    await check_late(env, 0, "BREADY low")
    await check_quiet(env, (1,), "BREADY low, other port", global_status=False)
    report_bubbles(env, (0, 1), "ready low")
    env.check()


@cocotb.test()
async def duplex_one_port(dut):
    """one port reads and writes one partition with one and with two rotating slots"""
    env = RsvEnv(dut, (0,), seed=77)
    await setup(env, {0: one_slot_table((0,))}, reserved=(0,))
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    for slots in (1, 2):
        if slots == 2:
            await env.program_part(0, table=one_slot_table((0, None, 0)))
            await env.frame()
        base_r, base_w = 0, 512 if slots == 1 else 768
        for n in range(0, 256, 64):
            d.write(env.scratch(0, base_r + n), [rand_data(env.rng) for _ in range(64)])
        await env.drain()
        await clear_counters(env, (0,))
        begin = env.cycle + 8
        first = env.cycle
        for n in range(0, 256, 32):
            d.read(env.scratch(0, base_r + n), length=31, start=begin)
            d.write(env.scratch(0, base_w + n), [rand_data(env.rng) for _ in range(32)], start=begin)
        await env.drain()
        cycles = env.cycle - first
        t = env.timing[0]
        env.dut._log.info("%d slot(s): 256 reads and 256 writes in %d cycles, model conflicts %d",
                          slots, cycles, t.conflicts)
        conflict, late = await env.port_counters(0)
        env.dut._log.info("%d slot(s): CONFLICT_COUNT %d LATE_COUNT %d, model %d, %d and %d no-grant sectors",
                          slots, conflict, late, t.conflicts, t.late_cycles, t.nogrants)
        if conflict != t.conflicts or late != t.late_cycles or t.nogrants:
            env.errors.append("%d slot(s): CONFLICT_COUNT %d LATE_COUNT %d, model %d and %d, %d no-grant sectors"
                              % (slots, conflict, late, t.conflicts, t.late_cycles, t.nogrants))
        if slots == 2 and t.conflicts:
            # two slots carry a read and a write every cycle, so nothing waits
            env.errors.append("two slots: model predicts %d conflict cycles, target 0" % t.conflicts)
        elif slots == 1 and not t.conflicts:
            env.errors.append("one slot: model predicts no conflict for two sectors a cycle on one grant")
        for n in range(0, 256, 64):
            d.read(env.scratch(0, base_w + n), length=63)
        await env.drain()
        report_bubbles(env, (0,), "%d slots" % slots)
    env.check()


@cocotb.test()
async def ar_held_by_first_w_beat(dut):
    """continuing single-beat reads, each after a cycle with ARVALID low, meet the first beat of a
    single-beat write to the same quadrant that the driver holds back, from one cycle before that beat is
    decoded to one cycle after, on a port that owns its rotating slot on half the bank cycles: every AR is
    taken in the cycle the model gives. An AR is never taken in its first valid cycle, so the beat, which
    would hold sector 0 there once it is decoded, never holds an AR"""
    env = RsvEnv(dut, (0,), seed=93)
    await setup(env, {0: one_slot_table((0,))}, reserved=(0,))
    await measure_leads(env, 0, 0)
    await env.program_part(0, table=SlotTable([(None, 0, None, None), (None, None, None, None)], 2, 4))
    await env.frame()
    d = env.drivers[0]
    t = env.timing[0]
    rng = env.stream_rng("held by first W", 0)
    reads = []
    for n in range(200):
        addr = env.scratch(0, 64 + n)
        quad = env.model.decode(0, addr).quad
        target = 512 + rng.randrange(512)
        while env.model.decode(0, env.scratch(0, target)).quad != quad:
            target = 512 + rng.randrange(512)
        write = d.write(env.scratch(0, target), [rand_data(rng)], txid=rng.randrange(256), w_start=HELD)
        # the AR is first valid one cycle before, in or after the first cycle of the beat's decode
        offset = RSV_W_DECODE - 2 + rng.randrange(3)
        while write.handshake is None or env.cycle < write.handshake + offset:
            await env.clocks(1)
        read = d.read(addr, txid=rng.randrange(256), start=env.cycle + 1)
        while read.handshake is None:
            await env.clocks(1)
        reads.append(read)
        release = env.cycle + 1 + rng.randrange(2)
        d.w_beats = deque((b, k, release if b is write else c) for b, k, c in d.w_beats)
    await env.drain()
    continuing = sum(r.continues for r in reads)
    early = sum(r.handshake == r.first_valid for r in reads)
    env.dut._log.info("%d ARs (%d continuing), %d first valid AR cycles in which the decoded first beat of a "
                      "write would hold sector 0, %d ARs taken in their first valid cycle",
                      len(reads), continuing, t.first_w_holds, early)
    if continuing < len(reads) - 1 or t.first_w_holds < 50 or early:
        env.errors.append("%d continuing ARs of %d, %d met by a first W beat and %d taken in their first valid "
                          "cycle, expected all but one, 50 and none" % (continuing, len(reads), t.first_w_holds, early))
    env.check()


def rate_window(name, cycles, first, last):
    count = sum(first <= c <= last for c in cycles)
    return "%s %d in %d cycles (%.3f a cycle)" % (name, count, last - first + 1, count / (last - first + 1)), count


@cocotb.test()
async def single_beat_rates(dut):
    """single-beat reads of consecutive sectors and single-beat writes back to back on one port with
    two rotating slots: one write a cycle and one read every two cycles, the rate the specification gives
    for single-beat reads, every latency exact"""
    env = RsvEnv(dut, (0,), seed=91)
    await setup(env, {0: one_slot_table((0, None, 0))}, reserved=(0,))
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    t = env.timing[0]
    count = 256
    base_r, base_w = 64, 768
    for n in range(0, count, 64):
        d.write(env.scratch(0, base_r + n), [rand_data(env.rng) for _ in range(64)])
    await env.drain()
    await clear_counters(env, (0,))
    report_bubbles(env, (0,), "preload")

    # a single-beat AR that continues the sector sequence is taken from the cycle after it is first valid
    t.read_lead = RSV_AR_CONT
    begin = env.cycle + 8
    reads = [d.read(env.scratch(0, base_r + n), txid=env.rng.randrange(256), start=begin) for n in range(count)]
    writes = [d.write(env.scratch(0, base_w + n), [rand_data(env.rng)], txid=env.rng.randrange(256), start=begin)
              for n in range(count)]
    await env.drain()

    # the first AR starts the sequence and waits for its own decode
    held = [b for b in t.bubbles if not (b[0] == "AR" and b[2] == reads[0].addr)]
    if held:
        kind, cycle, addr = held[0]
        env.errors.append("%d handshakes held that the slot schedule allowed, first %s 0x%x in cycle %d"
                          % (len(held), kind, addr, cycle))
    t.bubbles.clear()

    ar = [b.handshake for b in reads]
    w = [b.first_w for b in writes]
    first = max(ar[1], w[0])
    last = min(ar[-1], w[-1])
    if last - first + 1 < count // 2:
        env.errors.append("reads and writes overlapped for only %d cycles" % (last - first + 1))
    for name, cycles, spacing in (("AR handshakes", ar, 1 + RSV_AR_CONT), ("W handshakes", w, 1)):
        text, seen = rate_window(name, cycles, first, last)
        env.dut._log.info("single-beat rate: %s", text)
        if seen < (last - first + 1) // spacing:
            env.errors.append("single-beat rate: %s, bound one every %d cycles" % (text, spacing))

    read_lat = set(t.read_latencies[-count:])
    write_lat = set(t.write_latencies[-count:])
    env.dut._log.info("single-beat latencies: R %s, B %s", sorted(read_lat), sorted(write_lat))
    if read_lat != {RSV_RD_LAT} or write_lat != {RSV_WR_LAT}:
        env.errors.append("latencies R %s B %s, expected exactly %d and %d"
                          % (sorted(read_lat), sorted(write_lat), RSV_RD_LAT, RSV_WR_LAT))
    await check_quiet(env, (0,), "single-beat rates")

    for n in range(0, count, 64):
        d.read(env.scratch(0, base_w + n), length=63)
    await env.drain()
    env.check()


async def be_rmw_round(env, port, addrs):
    """Atomics, partial and full writes to distinct sectors, then every sector read back."""
    rng = env.rng
    txns = []
    for addr in addrs:
        kind = rng.randrange(4)
        if kind == 0:
            size = rng.choice((2, 3))
            offset = rng.randrange(32 >> size) << size
            op = rng.randint(1, 7)
            txns.append(port.write(addr + offset, [rand_data(rng)], length=0, size=size, user=op, cache=0))
        elif kind == 1:
            strb = rng.getrandbits(32)
            txns.append(port.write(addr, [rand_data(rng)], strbs=[strb | 0x10], cache=0))
        elif kind == 2:
            # a narrow write covers part of one granule
            offset = rng.randrange(32)
            txns.append(port.write(addr + offset, [rand_data(rng)], length=0, size=0, cache=0))
        else:
            txns.append(port.write(addr, [rand_data(rng)], cache=0))
    for txn in txns:
        await wait_be(env, txn)
    reads = [port.read(addr, cache=0) for addr in addrs]
    for txn in reads:
        await wait_be(env, txn)


async def wait_be(env, txn, limit=6000):
    start = env.cycle
    while not txn.done.is_set():
        await env.clocks(1)
        if env.cycle - start > limit:
            raise TestFailure("best-effort transaction at 0x%x not done after %d cycles" % (txn.addr, limit))


@cocotb.test()
async def be_rmw_under_tables(dut):
    """best-effort atomics, partial writes and scrub complete under a three-owner and a long-slot table"""
    env = RsvEnv(dut, (0, 1, 2), seed=88)
    three = one_slot_table((0, 1, 2))
    await setup(env, {1: three}, reserved=(0, 1, 2))
    await env.apb.write_ok(SCRUB_INTERVAL, 16)
    await measure_leads(env, 0, 1)
    be = env.be[3]
    for n in range(0, 512, 64):
        env.drivers[0].write(env.scratch(1, n), [rand_data(env.rng) for _ in range(64)])
    await env.drain()

    # three reserved ports sweep rows of partition 1 while port 3 runs read-merge-writes there
    for p in (0, 1, 2):
        for k in range(12):
            n = (64 * (p + 3 * k)) % 512
            env.drivers[p].read(env.scratch(1, n), length=63, start=env.cycle + p)
    targets = [env.scratch(1, 512 + 7 * i) for i in range(48)]
    for _ in range(4):
        await be_rmw_round(env, be, targets)
    await env.drain()
    await check_quiet(env, (0, 1, 2), "three owners")

    # long slots: every quadrant owned for 200 cycles, then free for 200
    long_slots = SlotTable([(0, 1, 2, 15), (None, None, None, None)], 2, 200)
    await env.program_part(1, table=long_slots)
    await env.frame()
    for _ in range(4):
        await be_rmw_round(env, be, targets)
    await env.drain()
    env.check()


@cocotb.test()
async def full_table_stalls_be(dut):
    """best effort stalls under a table that owns every slot and resumes when the table is replaced"""
    env = RsvEnv(dut, (0, 1, 2), seed=93)
    await setup(env, {1: one_slot_table((0, 1, 2))}, reserved=(0, 1, 2))
    await measure_leads(env, 0, 1)
    be = env.be[3]
    readback = [env.scratch(1, 300 + 5 * i) for i in range(16)]
    for addr in readback:
        be.write(addr, [rand_data(env.rng)], cache=0)
    await env.drain()
    status = await env.apb.read_ok(STATUS)
    if status >> 9 & 1:
        env.errors.append("STATUS.FULL_TABLE set for partition 1 under a three-owner table")

    full = SlotTable([(0, 1, 2, 15)], 1, 1)
    await env.program_part(1, table=full)
    await env.frame()
    status = await env.apb.read_ok(STATUS)
    if not status >> 9 & 1:
        env.errors.append("STATUS.FULL_TABLE clear for partition 1 under a full table")
    stalled = [be.write(env.scratch(1, 600 + 3 * i), [rand_data(env.rng)], cache=0) for i in range(8)]
    stalled += [be.read(addr, cache=0) for addr in readback]
    env.drivers[0].read(env.scratch(1, 0), length=15)
    env.drivers[1].write(env.scratch(1, 64), [rand_data(env.rng) for _ in range(4)])
    await env.clocks(3000)
    done = [t for t in stalled if t.done.is_set()]
    if done:
        env.errors.append("%d best-effort transactions to a fully reserved partition completed, first at 0x%x"
                          % (len(done), done[0].addr))

    await env.program_part(1, table=one_slot_table((0, 1, 2)))
    await env.frame()
    for txn in stalled:
        await wait_be(env, txn)
    status = await env.apb.read_ok(STATUS)
    if status >> 9 & 1:
        env.errors.append("STATUS.FULL_TABLE still set after the table was replaced")
    for i in range(8):
        be.read(env.scratch(1, 600 + 3 * i), cache=0)
    await env.drain()
    env.check()


@cocotb.test()
async def latency_under_load(dut):
    """exact reserved latencies in two partitions while two best-effort ports saturate"""
    env = RsvEnv(dut, (0, 1), seed=101)
    # two slots a port, half the bank cycles of each partition left to best effort
    tables = {0: one_slot_table((0, None, 0)), 1: one_slot_table((1, None, 1))}
    modes = {part: cache_mode(LOAD_SPLIT) for part in (0, 1)}
    await setup(env, tables, modes=modes, reserved=(0, 1))
    await measure_leads(env, 0, 0)

    def dram(first):
        return dram_region(env, first, 16) if BE_DRAM else []

    # reserved ports use sectors 0 to 511 of their partition, best effort 512 to 767
    loads = [
        BeLoad(env, 2, scratch_region(env, 0, 512, 128) + dram(0), scratch_region(env, 1, 512, 128) + dram(16)),
        BeLoad(env, 3, scratch_region(env, 1, 640, 128) + dram(32), scratch_region(env, 0, 640, 128) + dram(48)),
    ]
    for load in loads:
        await load.fill()
    for part, port in ((0, 0), (1, 1)):
        for n in range(0, 256, 64):
            env.drivers[port].write(env.scratch(part, n), [rand_data(env.rng) for _ in range(64)])
    await env.drain()
    await clear_counters(env, (0, 1))
    for t in env.timing.values():
        t.read_latencies.clear()
        t.write_latencies.clear()

    activity = DramActivity(env)
    for load in loads:
        cocotb.start_soon(load.run())
    streams = [
        cocotb.start_soon(reserved_stream(env, 0, 0, 0, 256, 256, LOAD_SECTORS, env.stream_rng("reserved", 0))),
        cocotb.start_soon(reserved_stream(env, 1, 1, 0, 256, 256, LOAD_SECTORS, env.stream_rng("reserved", 1))),
    ]
    for s in streams:
        await s
    while not all(t.idle() for t in env.timing.values()):
        await env.clocks(1)
    for load in loads:
        load.stop()
    await env.drain(limit=40000)
    if BE_DRAM:
        activity.finish()
    summary = latency_summary(env, (0, 1))
    env.dut._log.info("reserved reads %d (latency %d to %d), writes %d (latency %d to %d), "
                      "best-effort requests %s", *summary, [load.issued for load in loads])
    if summary[1:3] != (16, 16) or summary[4:6] != (12, 12):
        env.errors.append("reserved latency not exact: %s" % (summary,))
    await check_quiet(env, (0, 1), "under load")
    report_bubbles(env, (0, 1), "under load")
    for part, port in ((0, 0), (1, 1)):
        env.drivers[port].read(env.scratch(part, 256), length=255)
    await env.drain()
    await env.check_dram()
    env.check()


@cocotb.test()
async def burst_handoff(dut):
    """back-to-back reserved bursts of every short length follow each other with no idle cycle"""
    env = RsvEnv(dut, (0,), seed=115)
    await setup(env, {0: one_slot_table((0,))}, reserved=(0,))
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    for write in (False, True):
        for beats in (256, 64, 16, 8, 7, 6, 5, 4, 3, 2, 1):
            n = 0
            begin = env.cycle + 2
            for _ in range(8):
                if write:
                    d.write(env.scratch(0, 512 + n), [rand_data(env.rng) for _ in range(beats)], start=begin)
                else:
                    d.read(env.scratch(0, n), length=beats - 1, start=begin)
                n = (n + beats) % 256
            await env.drain()
            report_bubbles(env, (0,), "%d-beat %s bursts" % (beats, "write" if write else "read"), fail=True)
    await check_quiet(env, (0,), "handoff")
    env.check()


@cocotb.test()
async def conflicts_counted(dut):
    """FIXED bursts on one quadrant conflict as the booking predicts: late beats, counters, status and interrupt"""
    env = RsvEnv(dut, (0, 1), seed=131)
    await setup(env, {0: one_slot_table((0, 1), length=8, duration=8)}, reserved=(0, 1))
    await measure_leads(env, 0, 0)
    d0, d1 = env.drivers[0], env.drivers[1]
    for n in range(0, 64, 8):
        d0.write(env.scratch(0, n), [rand_data(env.rng) for _ in range(8)])
    await env.drain()
    await clear_counters(env, (0, 1))
    t = env.timing[0]
    for beats in (3, 4, 5, 6, 4, 5):
        for n in (1, 6, 11, 16):
            d0.read(env.scratch(0, n), length=beats - 1, burst=0)
            d1.read(env.scratch(0, 32 + n), length=15)
            await env.drain()
    conflict, late = await env.port_counters(0)
    env.dut._log.info("CONFLICT_COUNT %d LATE_COUNT %d, model %d conflict cycles from %d late sectors"
                      " (last beats pushed back %d cycles)", conflict, late, t.conflicts, t.conflict_sectors,
                      t.read_shift)
    if not t.conflict_sectors:
        env.errors.append("stimulus produced no conflict in the model")
    if conflict != t.conflicts or late != t.late_cycles:
        env.errors.append("CONFLICT_COUNT %d LATE_COUNT %d, model %d and %d"
                          % (conflict, late, t.conflicts, t.late_cycles))
    dl = await env.apb.read_ok(DL_STATUS)
    if not dl & DL_CONFLICT:
        env.errors.append("DL_STATUS 0x%x without RSV_CONFLICT" % dl)
    if env.irq_deadline_seen is None:
        env.errors.append("irq_deadline not raised")
    await check_quiet(env, (1,), "conflicts, other port", global_status=False)
    env.check()


@cocotb.test()
async def no_grant_sectors(dut):
    """sectors in quadrants the table never grants are answered SLVERR after one table period"""
    env = RsvEnv(dut, (0,), seed=141)
    await setup(env, {0: one_slot_table((0,))}, reserved=(0,))
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    d.write(env.scratch(0, 0), [rand_data(env.rng) for _ in range(128)])
    await env.drain()

    # rotating slot 0 on every other bank cycle only reaches two of the four quadrants
    half = SlotTable([(0, None, None, None), (None, None, None, None)], 2, 1)
    await env.program_part(0, table=half)
    await env.frame()
    await clear_counters(env, (0,))
    sched = env.schedules.parts[0]
    served = {(b + v) % 4 for b in range(env.cycle + 32, env.cycle + 40) for v in range(4)
              if sched.owner(b, (b + v) % 4) == 0}
    if len(served) != 2:
        raise TestFailure("table serves quadrants %s, two expected" % sorted(served))

    # four-sector bursts whose first sector is in a served quadrant
    starts = []
    for row in range(0, 28, 3):
        for quad in sorted(served):
            starts.append(4 * row + (quad ^ row % 4))
    for n in starts:
        d.read(env.scratch(0, n), length=3)
    await env.drain()
    # write bursts do not overlap, because the model undoes a given-up beat by restoring its sector
    write_starts = []
    for n in starts:
        if not write_starts or n >= write_starts[-1] + 4:
            write_starts.append(n)
    for n in write_starts:
        d.write(env.scratch(0, 128 + n), [rand_data(env.rng) for _ in range(4)])
    await env.drain()
    t = env.timing[0]
    dl = await env.apb.read_ok(DL_STATUS)
    env.dut._log.info("%d read and %d write bursts, %d no-grant sectors in the model, DL_STATUS 0x%x, "
                      "model conflicts %d late %d", len(starts), len(write_starts), t.nogrants, dl, t.conflicts,
                      t.late_cycles)
    if not t.nogrants:
        env.errors.append("stimulus produced no no-grant sector in the model")
    if not dl & DL_NOGRANT:
        env.errors.append("DL_STATUS 0x%x without RSV_NOGRANT" % dl)
    if env.irq_deadline_seen is None:
        env.errors.append("irq_deadline not raised")
    conflict, late = await env.port_counters(0)
    if conflict != t.conflicts or late != t.late_cycles:
        env.errors.append("CONFLICT_COUNT %d LATE_COUNT %d, model %d and %d" % (conflict, late, t.conflicts, t.late_cycles))

    # every sector served again: the given-up write beats changed nothing
    await env.program_part(0, table=one_slot_table((0,)))
    await env.frame()
    for n in write_starts:
        d.read(env.scratch(0, 128 + n), length=3)
    await env.drain()
    env.check()


async def dram_peek(env, chan, dsec):
    """(data, poison) held by the DRAM model of a channel, through its backdoor."""
    dut, b = env.dut, env.build
    mask = ((1 << b.dsec_bits) - 1) << (b.dsec_bits * chan)
    dut.dram_bd_dsec.value = int(dut.dram_bd_dsec.value) & ~mask | dsec << (b.dsec_bits * chan)
    await env.clocks(2)
    await ReadOnly()
    data = int(dut.dram_bd_rdata.value) >> (256 * chan) & ((1 << 256) - 1)
    poison = int(dut.dram_bd_rpoison.value) >> (2 * chan) & 3
    await env.clocks(1)
    return data, poison


@cocotb.test()
async def rsv_handover_refused(dut):
    """reserved read and write to a row of a way being cleaned get SLVERR on time and never reach it"""
    env = RsvEnv(dut, (0,), seed=61)
    b = env.build
    old = mode(split=8, cpu_mask=0x0F00, acc_mask=0xF000)
    new = mode(split=12, cpu_mask=0x3000, acc_mask=0xC000)
    await setup(env, {0: one_slot_table((0,))}, modes={0: old}, reserved=(0,))
    await measure_leads(env, 0, 0)
    cpu = env.be[2]

    # a dirty line in way 11 of every set of both slices, one write at a time so that the model's
    # tags are exact
    lines = list(range(b.sets))
    for line in lines:
        txn = cpu.write(part_line_addr(b, 0, line), [rand_data(env.rng) for _ in range(4)], length=3,
                        cache=0b1111)
        await txn.done.wait()
    await env.drain()

    # way 11 leaves the cache; its last set is the last one the walk of slice 1 cleans
    await env.program_part(0, mode=new)
    await env.frame()
    env.model.begin_handover(0, old, new)
    row = 11 * b.sets + b.sets - 1
    d = env.drivers[0]
    r = d.read(env.scratch(0, 4 * row), length=1)
    w = d.write(env.scratch(0, 4 * row + 2), [rand_data(env.rng) for _ in range(2)])
    walk = env.dut.u_mss.g_part[0].u_partition.g_slice[1].u_cache.u_walk
    await env.clocks(40)
    busy, step_set = int(walk.busy.value), int(walk.step_set.value)
    env.dut._log.info("walk busy %d at set %d when the reserved sectors were done", busy, step_set)
    await env.drain()
    if any(p.resp != SLVERR for p in r.beats + w.beats):
        env.errors.append("the model does not refuse the row in hand-over")
    if not busy or step_set >= b.slice_sets - 1:
        env.errors.append("walk of slice 1 at set %d (busy %d) when the reserved sectors were due, before set %d "
                          "was wanted" % (step_set, busy, b.slice_sets - 1))

    # the hand-over ends, and the cleaned line holds its cached data in DRAM
    for _ in range(200):
        if not (await env.apb.read_ok(STATUS)) >> 16 & 1:
            break
        await env.clocks(16)
    else:
        env.errors.append("hand-over of partition 0 never ended")
    env.model.end_handover(0)
    await env.clocks(200)
    slice, dsec_line = part_line_split(b, b.sets - 1)
    for sector in range(4):
        dsec = 4 * dsec_line + sector
        want = env.model.dram_sector(slice, dsec)
        data, poison = await dram_peek(env, slice, dsec)
        if poison or data != int.from_bytes(want.data, "little"):
            env.errors.append("DRAM sector 0x%x holds 0x%064x poison %d, expected the cached 0x%064x"
                              % (dsec, data, poison, int.from_bytes(want.data, "little")))
    await env.check_dram()
    env.check()


@cocotb.test()
async def rsv_drain_across_shrink(dut):
    """a reserved write bound before a frame start that shrinks the split holds the hand-over until it is done"""
    env = RsvEnv(dut, (0,), seed=67)
    b = env.build
    old = mode(split=8, cpu_mask=0x0F00, acc_mask=0xF000)
    new = mode(split=4, cpu_mask=0x0FF0, acc_mask=0xF000)
    await setup(env, {0: one_slot_table((0,))}, modes={0: old}, reserved=(0,))
    await measure_leads(env, 0, 0)
    cpu = env.be[2]

    # ways 8 to 11 of sets 0 and 1 used, so that way 7 is the next victim there
    for j in range(4):
        for s in range(2):
            txn = cpu.write(dram_line_addr(b, 0, 16 * j + s), [rand_data(env.rng) for _ in range(4)], length=3,
                            cache=0b1111)
            await txn.done.wait()
    await env.drain()

    # the address is accepted with the old split, the data comes long after the frame start
    await env.program_part(0, mode=new)
    hold = 200
    d = env.drivers[0]
    at = env.cycle + 4
    w = d.write(env.scratch(0, 4 * 7 * b.sets), [rand_data(env.rng) for _ in range(8)], w_start=at + 4 + hold)
    env.pulse(at + 4, "frame")
    await env.until(at + 4)
    if w.handshake is None or w.handshake >= at + 4:
        env.errors.append("reserved AW not accepted before the frame start")
    await env.clocks(8)

    # fills in sets 0 and 1 while the data is held back, and after the hand-over
    handover_busy = env.dut.u_mss.g_part[0].u_partition.handover_busy
    busy_at_data = []

    async def watch():
        await env.until(at + 3 + hold)
        busy_at_data.append(int(handover_busy.value))

    cocotb.start_soon(watch())
    fills = []
    for j in range(4, 8):
        for s in range(2):
            line = 16 * j + s
            fills.append(line)
            txn = cpu.write(dram_line_addr(b, 0, line), [rand_data(env.rng) for _ in range(4)], length=3,
                            cache=0b1111)
            await txn.done.wait()
    await env.drain()
    for j in range(8, 12):
        for s in range(2):
            line = 16 * j + s
            fills.append(line)
            cpu.write(dram_line_addr(b, 0, line), [rand_data(env.rng) for _ in range(4)], length=3, cache=0b1111)
    await env.drain()
    for line in fills:
        cpu.read(dram_line_addr(b, 0, line), length=3, cache=0b1111)
    await env.drain()
    env.dut._log.info("hand-over busy %s in the cycle before the held data came", busy_at_data)
    if busy_at_data != [1]:
        env.errors.append("hand-over ended before the data of a reserved write bound before it")
    await env.check_dram()
    env.check()
