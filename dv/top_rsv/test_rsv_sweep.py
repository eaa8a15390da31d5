import cocotb

from glg_env import TestFailure
from glg_model import FIXED, INCR, WRAP, burst_beats
from glg_model.params import RSV_AR_CONT, RSV_AR_DECODE, RSV_OPEN_READS, RSV_RD_LAT, SCRATCH_BASE, SCRATCH_WINDOW
from rsv_env import RsvEnv
from rsv_stim import block_sweep, bursts_of, layout, mode, one_slot_table, rand_data
from test_rsv_top import RESERVED4, check_quiet, clear_counters, measure_leads, setup

ORDER_NAMES = ("range-major", "chirp-major", "channel-major")
MAX_BURST = 8
# A single-beat burst that another follows costs a cycle, because the next AR is taken no earlier than the
# cycle after it is first valid, so the sweeps held to one sector a cycle use bursts of two or more beats.
MIN_SWEEP_BURST = 2

# blocks whose sweep is one contiguous address range of the order's window:
# (bins, chirps, chans, elem, r0, rn, c0, cn, v0, vn)
SWEEP_BLOCKS = {
    0: (
        (128, 64, 4, 4, 0, 16, 16, 16, 0, 4),
        (256, 64, 2, 8, 0, 64, 40, 8, 0, 2),
        (512, 64, 1, 4, 0, 64, 3, 12, 0, 1),
    ),
    1: (
        (128, 64, 3, 4, 0, 16, 0, 64, 1, 1),
        (128, 64, 2, 8, 16, 16, 0, 64, 1, 1),
        (256, 64, 5, 4, 8, 8, 0, 64, 4, 1),
    ),
    2: (
        (128, 64, 4, 4, 0, 16, 20, 16, 0, 4),
        (128, 64, 2, 8, 0, 32, 48, 16, 0, 2),
        (128, 128, 8, 4, 0, 16, 100, 6, 0, 8),
    ),
}

# chirp spacings, one per case, at every phase mod 4
CHIRP_SPACINGS = (97, 98, 99, 100, 13)


def sweep_addrs(env, part, order, cube):
    addrs = [env.cube_addr(part, order, r, c, v) for r, c, v in block_sweep(cube, order)]
    if len(bursts_of(addrs, max_beats=len(addrs))) != 1:
        raise TestFailure("sweep of %s in order %d is not one address range" % (cube, order))
    return addrs


def random_bursts(rng, addrs, max_beats=MAX_BURST, min_beats=MIN_SWEEP_BURST):
    """INCR bursts of min_beats to max_beats sectors covering addrs in order; a burst never spans a jump, so
    it may be shorter before one and at the end."""
    bursts = []
    i = 0
    while i < len(addrs):
        beats = 1
        limit = rng.randint(min_beats, max_beats)
        while beats < limit and i + beats < len(addrs) and addrs[i + beats] == addrs[i] + 32 * beats:
            beats += 1
        bursts.append((addrs[i], beats))
        i += beats
    return bursts


def runs_of(reads):
    """Accepted reads split into runs in which each burst continues the one before."""
    runs = []
    for b in reads:
        if runs and b.addr == runs[-1][-1].addr + 32 * (runs[-1][-1].length + 1):
            runs[-1].append(b)
        else:
            runs.append([b])
    return runs


def run_rate(run):
    """Read sectors booked and cycles from the first AR handshake to the last sector's booking."""
    sectors = sum(b.length + 1 for b in run)
    cycles = run[-1].handshake + run[-1].length + 1 - run[0].handshake
    return sectors, cycles


def log_rate(env, text, sectors, cycles):
    env.dut._log.info("RATE %s sectors=%d cycles=%d rate=%.3f", text, sectors, cycles, sectors / cycles)


def on_time(burst):
    """The model books every sector of the burst in its window and puts no beat back."""
    return burst.slip == 0 and not any(plan.stalled for plan in burst.beats)


def check_reads(env, port, reads, what):
    """Beat k of every read the model has on time returned exactly RSV_RD_LAT + k cycles after its AR handshake.
    The reads are the port's latest, in order."""
    t = env.timing[port]
    beats = sum(b.length + 1 for b in reads)
    latencies = t.read_latencies[-beats:]
    if len(latencies) != beats:
        env.errors.append("%s: port %d returned %d of %d beats" % (what, port, len(latencies), beats))
        return 0
    seen = set()
    checked = 0
    for b in reads:
        own, latencies = latencies[:b.length + 1], latencies[b.length + 1:]
        if on_time(b):
            seen |= set(own)
            checked += 1
    if seen != {RSV_RD_LAT}:
        env.errors.append("%s: port %d read latencies %s over %d reads, expected %d"
                          % (what, port, sorted(seen), checked, RSV_RD_LAT))
    return checked


async def preload(env, ports, addrs):
    """The ports write addrs in 64-beat bursts, each port a share, and drain."""
    share = -(-len(addrs) // len(ports))
    for i, p in enumerate(ports):
        for addr, beats in bursts_of(addrs[i * share:(i + 1) * share], max_beats=64):
            env.drivers[p].write(addr, [rand_data(env.rng) for _ in range(beats)])
    await env.drain()


async def one_port_sweeps(dut, order, seed):
    """One reserved port sweeps each block of the order in random 2 to 8 beat bursts, each continuing the last."""
    env = RsvEnv(dut, (0,), seed=seed)
    await setup(env, {0: one_slot_table((0,))}, reserved=(0,))
    await measure_leads(env, 0, 0)
    d = env.drivers[0]
    total_sectors = total_cycles = 0
    worst = None
    for i, spec in enumerate(SWEEP_BLOCKS[order]):
        cube = layout(*spec)
        await env.program_part(0, table=one_slot_table((0,), first_slot=i), mode=mode(cube=cube))
        await env.frame()
        what = "%s block r %d+%d c %d+%d v %d+%d of %d x %d x %d" % (
            ORDER_NAMES[order], cube.r0, cube.rn, cube.c0, cube.cn, cube.v0, cube.vn,
            cube.range_sectors, cube.chirps, cube.chans)
        addrs = sweep_addrs(env, 0, order, cube)
        await preload(env, (0,), addrs)
        await clear_counters(env, (0,))

        begin = env.cycle + 4 + i
        reads = [d.read(addr, length=beats - 1, txid=env.rng.randrange(256), start=begin)
                 for addr, beats in random_bursts(env.rng, addrs)]
        await env.drain()
        check_reads(env, 0, reads, what)
        await check_quiet(env, (0,), what)
        sectors, cycles = run_rate(reads)
        log_rate(env, "order=%s port=0 bursts=%d %s" % (ORDER_NAMES[order], len(reads), what.replace(" ", "_")),
                 sectors, cycles)
        if sectors != cycles:
            env.errors.append("%s: %d sectors in %d cycles, target one a cycle" % (what, sectors, cycles))
        total_sectors += sectors
        total_cycles += cycles
        rate = sectors / cycles
        worst = rate if worst is None else min(worst, rate)
    log_rate(env, "test=burst_sweep_%s order=%s min=%.3f" % (ORDER_NAMES[order].replace("-", "_"),
                                                             ORDER_NAMES[order], worst),
             total_sectors, total_cycles)
    env.check()


@cocotb.test()
async def burst_sweep_range_major(dut):
    """one reserved port sweeps range-major blocks in 2 to 8 beat bursts at one sector a cycle, every latency exact"""
    await one_port_sweeps(dut, 0, seed=201)


@cocotb.test()
async def burst_sweep_chirp_major(dut):
    """one reserved port sweeps chirp-major blocks in 2 to 8 beat bursts at one sector a cycle, every latency exact"""
    await one_port_sweeps(dut, 1, seed=202)


@cocotb.test()
async def burst_sweep_channel_major(dut):
    """one reserved port sweeps channel-major blocks in 2 to 8 beat bursts at one sector a cycle, every latency
    exact"""
    await one_port_sweeps(dut, 2, seed=203)


# sectors of each partition that the mixed reads use
MIX_SECTORS = 512
MIX_BURSTS = 600


def last_sector(addr, length, size, kind):
    return burst_beats(addr, length, size, kind)[-1].addr >> 5


def mixed_burst(rng, env, follow):
    """A read burst as (addr, length, size, type). follow is the part and sector after the last beat of
    the burst before; about half the bursts start there as a continuing AR, and some start there as a
    burst that does not continue (FIXED, WRAP or narrow INCR of several beats)."""
    pick = rng.random()
    part, n = follow if follow else (rng.randrange(2), rng.randrange(MIX_SECTORS))
    if follow is None or pick >= 0.65:
        # jump elsewhere, back over the sectors just read, or a little ahead
        step = rng.choice((None, -MAX_BURST, -2, -1, 1, 2, MAX_BURST + 1))
        part, n = (rng.randrange(2), rng.randrange(MIX_SECTORS)) if step is None else (part, n + step)
        length, size, kind = rng.randint(0, MAX_BURST - 1), 5, INCR
    elif pick < 0.45:
        length, size, kind = rng.randint(0, MAX_BURST - 1), 5, INCR
    elif pick < 0.55:
        length, size, kind = 0, rng.randint(0, 5), rng.choice((FIXED, INCR))
    else:
        kind = rng.choice((FIXED, WRAP, INCR))
        # FIXED and narrow bursts stay short, so that their beats in one quadrant find grants in time
        if kind == FIXED:
            length, size = 1, rng.choice((2, 5))
        elif kind == WRAP:
            length, size = rng.choice((1, 3, 7)), 5
        else:
            length, size = rng.randint(1, 3), 4
    n = min(max(n, 0), MIX_SECTORS - MAX_BURST)
    offset = rng.randrange(32 >> size) << size if size < 5 else 0
    return env.scratch(part, n) + offset, length, size, kind


async def frame_starts(env, rng, modes, stop):
    """Frame starts every few hundred cycles until stop is set, every other one arming the same modes again."""
    k = 0
    while not stop():
        await env.clocks(rng.randint(150, 400))
        if k % 2:
            for part, m in modes.items():
                await env.program_part(part, mode=m)
        env.pulse(env.cycle + 4, "frame" if k % 3 != 2 else "chirp")
        k += 1


@cocotb.test()
async def mixed_ar_wait_bound(dut):
    """continuing and other reserved read bursts with idle gaps and frame starts: every AR taken in the cycle the
    specification gives (from the cycle after it is first valid when it continues, at most five cycles after its
    first bookable cycle otherwise) and every latency exact;
    then reads held back at 31 open bursts under RREADY low, each taken within the window the specification gives"""
    env = RsvEnv(dut, (0,), seed=211)
    table = one_slot_table((0,))
    modes = {0: mode(), 1: mode()}
    await setup(env, {0: table, 1: table}, modes=modes, reserved=(0,))
    d = env.drivers[0]
    t = env.timing[0]
    await measure_leads(env, 0, 0)
    for part in (0, 1):
        await preload(env, (0,), [env.scratch(part, n) for n in range(MIX_SECTORS)])
    await clear_counters(env, (0,))

    # each AR released at once or a random gap after the estimated end of the burst before
    rng = env.rng
    release = env.cycle + 8
    reads = []
    follow = None
    for _ in range(MIX_BURSTS):
        addr, length, size, kind = mixed_burst(rng, env, follow)
        gap = rng.choice((0, 0, 0, 0, 1, 2, 3, 5, 6, rng.randint(7, 24)))
        if gap:
            release += gap
        reads.append(d.read(addr, length=length, size=size, burst=kind, txid=rng.randrange(256), start=release))
        release += length + 1
        part = (addr - SCRATCH_BASE) // SCRATCH_WINDOW
        follow = (part, last_sector(addr, length, size, kind) - (env.scratch(part, 0) >> 5) + 1)
    done = []
    pulses = cocotb.start_soon(frame_starts(env, env.stream_rng("frame starts"), modes, lambda: bool(done)))
    await env.drain()
    done.append(True)
    await pulses
    await env.drain()

    exact = check_reads(env, 0, reads, "mixed bursts")
    conflict, late = await env.port_counters(0)
    if conflict != t.conflicts or late != t.late_cycles or late:
        env.errors.append("mixed bursts: CONFLICT_COUNT %d LATE_COUNT %d, model %d and %d, target 0 late"
                          % (conflict, late, t.conflicts, t.late_cycles))
    cont = [b for b in reads if b.continues]
    other = [b for b in reads if not b.continues]
    # an AR taken where it could not be booked has no first bookable cycle, and the model has failed it
    waits_cont = [b.handshake - b.ready_at for b in cont if b.ready_at is not None] or [0]
    waits_other = [b.handshake - b.ready_at for b in other if b.ready_at is not None] or [0]
    after_idle = sum(1 for prev, b in zip(reads, reads[1:])
                     if b.continues and b.valid_from > prev.handshake + prev.length + 1)
    followed = sum(1 for prev, b in zip(reads, reads[1:]) if not b.continues
                   and b.valid_from <= prev.handshake + prev.length)
    # ARs that were waiting when the modes of a frame start became active
    restarted = sum(1 for b in reads if b.first_valid is not None and b.first_valid > max(b.valid_from, b.counts_from))
    env.dut._log.info("WAIT test=mixed_ar_wait_bound continuing=%d max_wait=%d other=%d max_wait=%d bound=%d "
                      "continuing_after_idle=%d other_during_previous=%d frames=%d restarted=%d reads_on_time=%d "
                      "conflicts=%d", len(cont), max(waits_cont), len(other), max(waits_other), RSV_AR_DECODE,
                      after_idle, followed, len(t.mode_starts), restarted, exact, t.conflicts)
    sectors, cycles = run_rate(reads)
    log_rate(env, "test=mixed_ar_wait_bound bursts=%d" % len(reads), sectors, cycles)
    if max(waits_cont) > RSV_AR_CONT:
        env.errors.append("a continuing AR waited %d cycles beyond the first it could be booked, bound %d"
                          % (max(waits_cont), RSV_AR_CONT))
    if max(waits_other) > RSV_AR_DECODE:
        env.errors.append("an AR waited %d cycles beyond the first it could be booked, bound %d"
                          % (max(waits_other), RSV_AR_DECODE))
    kinds = {(b.burst, b.size == 5, b.length > 0) for b in other}
    if min(len(cont), len(other)) < MIX_BURSTS // 4 or min(after_idle, followed) < 20 or len(kinds) < 4 \
            or len(t.mode_starts) < 4 or not restarted or exact < MIX_BURSTS * 3 // 4:
        env.errors.append("stimulus too narrow: %d continuing (%d after idle), %d other (%d during the burst "
                          "before), %d kinds, %d frame starts (%d ARs waiting at one), %d reads on time"
                          % (len(cont), after_idle, len(other), followed, len(kinds), len(t.mode_starts), restarted,
                             exact))

    # RREADY low with back-to-back single-beat reads of consecutive sectors: 31 bursts open, the next AR held
    await clear_counters(env, (0,))
    begin = env.cycle + 8
    low = set()
    # single-beat reads are taken one every two cycles, so each window is long enough to open 31 bursts
    for start, length in ((begin + 12, 80), (begin + 180, 96), (begin + 380, rng.randint(70, 90))):
        low |= set(range(start, start + length))
    d.rready = lambda c: c not in low
    singles = [d.read(env.scratch(0, 64 + n) if n < 200 else env.scratch(n % 2, 200 + n // 2), start=begin)
               for n in range(400)]
    await env.drain()
    d.rready = lambda c: 1
    conflict, late = await env.port_counters(0)
    held = [b for b in singles if b.limit_held]
    env.dut._log.info("open-burst limit: %d ARs held at %d open bursts, taken %s cycles after the freeing beat, "
                      "LATE_COUNT %d model %d, CONFLICT_COUNT %d", len(held), RSV_OPEN_READS,
                      [b.handshake - b.counts_from + 1 for b in held], late, t.late_cycles, conflict)
    if len(held) < 3:
        env.errors.append("RREADY low held back only %d ARs at the open-burst limit" % len(held))
    if late != t.late_cycles or not late or conflict != t.conflicts or conflict:
        env.errors.append("RREADY low: LATE_COUNT %d CONFLICT_COUNT %d, model %d and %d"
                          % (late, conflict, t.late_cycles, t.conflicts))
    env.check()


@cocotb.test()
async def four_ports_burst_sweep(dut):
    """four reserved ports sweep each block of every order at once in 2 to 8 beat bursts: one sector a cycle
    each, every latency exact, zero conflicts"""
    env = RsvEnv(dut, RESERVED4, seed=221)
    await setup(env, {0: one_slot_table(RESERVED4)})
    await measure_leads(env, 0, 0)
    case = 0
    rates = {order: [] for order in range(3)}
    for order in range(3):
        for spec in SWEEP_BLOCKS[order]:
            cube = layout(*spec)
            table = one_slot_table(RESERVED4, length=1 + case % 4, duration=1 + (3 * case) % 7, first_slot=case)
            await env.program_part(0, table=table, mode=mode(cube=cube))
            await env.frame()
            what = "%s block r %d+%d c %d+%d v %d+%d of %d x %d x %d" % (
                ORDER_NAMES[order], cube.r0, cube.rn, cube.c0, cube.cn, cube.v0, cube.vn,
                cube.range_sectors, cube.chirps, cube.chans)
            addrs = sweep_addrs(env, 0, order, cube)
            await preload(env, RESERVED4, addrs)
            await clear_counters(env, RESERVED4)

            # each port starts a quarter further on and wraps to the start, in its own rotation phase
            begin = env.cycle + 4
            quarter = len(addrs) // 4
            reads = {}
            for p in RESERVED4:
                first = (p * quarter + env.rng.randrange(quarter)) % len(addrs)
                bursts = random_bursts(env.rng, addrs[first:]) + random_bursts(env.rng, addrs[:first])
                reads[p] = [env.drivers[p].read(addr, length=beats - 1, txid=p, start=begin + p)
                            for addr, beats in bursts]
            spacing = CHIRP_SPACINGS[case % len(CHIRP_SPACINGS)]
            at = begin + 8 + case % 4
            while at < begin + len(addrs) + 64:
                env.pulse(at)
                at += spacing
            await env.drain()
            await check_quiet(env, RESERVED4, what)
            for p in RESERVED4:
                check_reads(env, p, reads[p], what)
                for k, run in enumerate(runs_of(reads[p])):
                    sectors, cycles = run_rate(run)
                    rates[order].append((sectors, cycles))
                    log_rate(env, "order=%s port=%d run=%d %s" % (ORDER_NAMES[order], p, k, what.replace(" ", "_")),
                             sectors, cycles)
                    if sectors != cycles:
                        env.errors.append("%s: port %d, run %d: %d sectors in %d cycles, target one a cycle"
                                          % (what, p, k, sectors, cycles))
            case += 1
    for order in range(3):
        sectors = sum(s for s, _ in rates[order])
        cycles = sum(c for _, c in rates[order])
        worst = min(s / c for s, c in rates[order])
        log_rate(env, "test=four_ports_burst_sweep order=%s ports=4 min=%.3f" % (ORDER_NAMES[order], worst),
                 sectors, cycles)
    env.check()
