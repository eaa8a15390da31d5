import cocotb

from bank_env import (BANK_RMW, QUADS, SLICES, BankEnv, granule_mask_strb)
from glg_model.atomics import AMO_ADD, AMO_CAS, AMO_NONE, AMO_SWAP
from glg_model.bank import AMO_OPS, GRANULES
from glg_model.ecc import POISON_CHECK

FULL = 0xFFFFFFFF


def rand256(rng):
    return rng.getrandbits(256)


def three_owner(q, b):
    # rotating slots 0..2 owned, slot 3 free
    return (q - b) % 4 != 3


def check_backdoor(env, quad, row):
    for g in range(GRANULES):
        got = env.stored(quad, row, g)
        want = env.expected_code(quad, row, g)
        env.check(got == want, f"q{quad} row {row} granule {g} stores {got:#x}, expected {want:#x}")


def check_rows(env, rows):
    for q in range(QUADS):
        for row in rows:
            check_backdoor(env, q, row)


async def fill(env, rows):
    for q in range(QUADS):
        for row in rows:
            env.write(q, row, FULL, rand256(env.rng))
    await env.drain()


async def read_back(env, rows, quads=range(QUADS)):
    for q in quads:
        for row in rows:
            env.read(q, row)
    await env.drain()


def random_atomic(env, q, row, **kw):
    rng = env.rng
    dword = rng.randrange(2)
    size = 8 if dword else 4
    return env.atomic(q, row, rng.choice(AMO_OPS), dword, size * rng.randrange(32 // size),
                      rand256(rng), **kw)


def handover_mask(env):
    """A random third of the ways."""
    ways = len(env.dut.handover_ways)
    return sum(1 << way for way in env.rng.sample(range(ways), ways // 3))


def refused_read(env, q, row):
    req = env.read(q, row)
    env.exp_rrsp[q].append(dict(port=req["port"], tag=req["tag"], err=1, data=0))


def expect_refused_write(env, q, req):
    env.exp_wrsp[q].append(dict(port=req["port"], tag=req["tag"], err=1))


def hits_issued(env, s):
    return sum(n for (source, _, internal), n in env.issued.items()
               if source == s and not internal)


def random_op(env, q, rows, internal_share=0.0, hit_share=0.0):
    """A random access to one of rows. Cache-side requests go to the slice that holds the row,
    as internal accesses or, with hit_share, as hits answered to a port."""
    rng = env.rng
    row = rng.choice(rows)
    cache = rng.random() < internal_share
    internal = 1 if cache else 0
    if not cache and hit_share and rng.random() < hit_share:
        cache = True
    kw = dict(internal=internal, cache=cache, slice=env.slice_of(row))
    pick = rng.random()
    if pick < 0.3:
        env.read(q, row, **kw)
    elif pick < 0.55:
        gmask = rng.getrandbits(GRANULES)
        env.write(q, row, granule_mask_strb(gmask), rand256(rng), **kw)
    elif pick < 0.8:
        env.write(q, row, rng.getrandbits(32), rand256(rng), **kw)
    else:
        dword = rng.randrange(2)
        size = 8 if dword else 4
        offset = size * rng.randrange(32 // size)
        env.atomic(q, row, rng.choice(AMO_OPS), dword, offset, rand256(rng), **kw)


@cocotb.test()
async def zero_fill(dut):
    """Zero-fill after reset, every word zero with clean check bits, reads clean."""
    env = BankEnv(dut, 1)
    await env.start()
    env.check(env.init_cycles <= env.rows + 4, f"zero-fill took {env.init_cycles} cycles")
    for q in range(QUADS):
        for j in range(GRANULES // 2):
            mem = env.sram(q, j)
            for row in range(env.rows):
                env.check(int(mem[row].value) == 0, f"q{q} bank {j} row {row} not zero")
    await read_back(env, range(env.rows))
    env.check(not env.seen_events, "ecc event after zero-fill")
    env.finish()


@cocotb.test()
async def ecc_code(dut):
    """Stored check bits follow the (39,32) equations for random full writes."""
    env = BankEnv(dut, 2)
    await env.start()
    rows = list(range(0, env.rows, 7))
    await fill(env, rows)
    check_rows(env, rows)
    await read_back(env, rows)
    env.finish()


@cocotb.test()
async def atomics(dut):
    """Every atomic opcode at 32 and 64 bits with random and edge operands."""
    env = BankEnv(dut, 3)
    await env.start()
    rng = env.rng
    edges32 = [0, 1, 0x7FFFFFFF, 0x80000000, FULL]
    edges64 = [0, 1, (1 << 63) - 1, 1 << 63, (1 << 64) - 1]
    for q in range(QUADS):
        row = 10 + q
        env.write(q, row, FULL, rand256(rng))
        for op in AMO_OPS:
            for dword in (0, 1):
                size = 8 if dword else 4
                edges = edges64 if dword else edges32
                for i in range(6):
                    offset = size * rng.randrange(32 // size)
                    data = rand256(rng)
                    if i < 2:
                        env.write(q, row, ((1 << size) - 1) << offset,
                                  rng.choice(edges) << (8 * offset))
                        data &= ~(((1 << (8 * size)) - 1) << (8 * offset))
                        data |= rng.choice(edges) << (8 * offset)
                    if op == AMO_CAS and i % 2 == 0:
                        # compare value equal to memory: read the model, not the design
                        word = sum(env.model.mem[q][row][g].value << (32 * g) for g in range(8))
                        current = (word >> (8 * offset)) & ((1 << (8 * size)) - 1)
                        data &= ~(((1 << (8 * size)) - 1) << (8 * offset))
                        data |= current << (8 * offset)
                    env.atomic(q, row, op, dword, offset, data)
                    await env.drain()
                    env.read(q, row)
        # malformed: bad opcode, misaligned, wrong strobe count
        env.request(q, 2, row, strb=0xF << 2, data=rand256(rng), amo=AMO_ADD, dword=0)
        env.request(q, 2, row, strb=0xFF << 4, data=rand256(rng), amo=AMO_ADD, dword=1)
        env.request(q, 2, row, strb=0xFF, data=rand256(rng), amo=AMO_ADD, dword=0)
        env.request(q, 2, row, strb=0xF, data=rand256(rng), amo=9, dword=0)
        env.request(q, 2, row, strb=0xF, data=rand256(rng), amo=AMO_NONE, dword=0)
        env.read(q, row)
    await env.drain()
    env.finish()


@cocotb.test()
async def rmw_ordering(dut):
    """Same-source partial write then full write, atomic then store, store then atomic."""
    env = BankEnv(dut, 4)
    await env.start()
    rng = env.rng
    for rep in range(20):
        for q in range(QUADS):
            row = rng.randrange(4)
            port = rng.randrange(16)
            env.write(q, row, 0x3 << (4 * rng.randrange(8)), rand256(rng), port=port)
            env.write(q, row, FULL, rand256(rng), port=port)
            env.read(q, row, port=port)
            env.atomic(q, row, AMO_ADD, 1, 8, rand256(rng), port=port)
            env.write(q, row, 0xFF << 8, rand256(rng), port=port)
            env.read(q, row, port=port)
            env.write(q, row, 0xF0, rand256(rng), port=port)
            env.atomic(q, row, rng.choice(AMO_OPS), 0, 4, rand256(rng), port=port)
            env.atomic(q, row, AMO_SWAP, 0, 4, rand256(rng), port=port)
            env.read(q, row, port=port)
            # cache-side internal requests to the same row
            env.write(q, row, 0x1, rand256(rng), internal=1, cache=True, slice=env.slice_of(row))
            env.read(q, row, internal=1, cache=True, slice=env.slice_of(row))
    await env.drain()
    env.finish()


@cocotb.test()
async def reserved_absorb(dut):
    """Reserved writes to a row with an RMW in flight are ordered before it."""
    env = BankEnv(dut, 5)
    await env.start()
    rng = env.rng
    for pattern in ("three", "two", "one", "random"):
        if pattern == "three":
            env.set_owned(three_owner)
        elif pattern == "two":
            env.set_owned(lambda q, b: (q - b) % 4 in (0, 1))
        elif pattern == "one":
            env.set_owned(lambda q, b: (q - b) % 4 == 0)
        else:
            env.random_owners(0.6, 1024)
        for rep in range(40):
            for q in range(QUADS):
                row = rng.randrange(3)
                if rng.random() < 0.5:
                    env.write(q, row, rng.getrandbits(32) | 1, rand256(rng))
                else:
                    random_atomic(env, q, row)
                for i in range(6):
                    env.reserved(q, row, 1, rng.getrandbits(GRANULES) | 1, rand256(rng),
                                 after_rmw=i == 0)
                env.reserved(q, row, 0)
                env.read(q, row)
        await env.drain()
    # reserved writes that clear poison ahead of a partial write or atomic to it
    env.set_owned(three_owner)
    for rep in range(30):
        rows = [rng.randrange(3) for _ in range(QUADS)]
        for q in range(QUADS):
            env.write(q, rows[q], FULL, rand256(rng))
        await env.drain()
        for q in range(QUADS):
            row = rows[q]
            g = rng.randrange(GRANULES)
            env.flip(q, row, g, rng.sample(range(39), 2))
            # a second, untouched granule that the rmw rewrites unless a reserved write lands
            h = (g + 1 + rng.randrange(GRANULES - 1)) % GRANULES
            env.flip(q, row, h, rng.sample(range(39), 1 + rep % 2))
            if rep % 2:
                env.write(q, row, 0x3 << (4 * g), rand256(rng))
            else:
                env.atomic(q, row, rng.choice(AMO_OPS), 0, 4 * g, rand256(rng))
            for i in range(3):
                env.reserved(q, row, 1, rng.choice([1 << g, 1 << h, rng.getrandbits(8)]),
                             rand256(rng), after_rmw=i == 0)
            env.read(q, row)
        await env.drain()
    env.set_owned(lambda q, b: False)
    await read_back(env, range(3))
    dut._log.info("atomic writes right after a reserved write to their operand: %d",
                  env.late_operand_writes)
    env.check(env.late_operand_writes > 0, "no atomic write met a reserved write to its operand")
    env.finish()


@cocotb.test()
async def atomic_progress(dut):
    """Atomics finish on time while a reserved port rewrites their operand before every free cycle."""
    env = BankEnv(dut, 12)
    await env.start()
    rng = env.rng
    # slot 3 is the only free cycle of a quadrant, and slot 0 comes right before it
    env.set_owned(three_owner)
    before_free = lambda q: (lambda b: (q - b) % 4 == 0)
    rows = [5, 9, 17, 30]
    atomics = 0
    for rep in range(3):
        for q in range(QUADS):
            row = rows[q]
            dword = rep % 2
            size = 8 if dword else 4
            offset = size * rng.randrange(32 // size)
            operand = (0x3 << (offset // 4)) if dword else (1 << (offset // 4))
            for _ in range(60):
                # the operand granules, and some of the others
                gmask = operand | rng.getrandbits(GRANULES)
                env.reserved(q, row, 1, gmask, rand256(rng), when=before_free(q))
            for i in range(12):
                op = AMO_ADD if i % 3 == 0 else rng.choice(AMO_OPS)
                env.atomic(q, row, op, dword, offset, rand256(rng), port=q + 4 * (i % 3))
                atomics += 1
        start = env.late_operand_writes
        await env.drain()
        env.check(env.late_operand_writes - start == 12 * QUADS,
                  f"{env.late_operand_writes - start} of {12 * QUADS} atomic writes followed "
                  "a reserved write to their operand")
        await read_back(env, rows)
    dut._log.info("atomics %d, spans from read to write %d..%d bank cycles", atomics,
                  min(env.rmw_spans), max(env.rmw_spans))
    for q in range(QUADS):
        check_backdoor(env, q, rows[q])
    env.finish()


@cocotb.test()
async def ecc_counts(dut):
    """Every single- and double-bit event is counted, four quadrants at once and back to back."""
    env = BankEnv(dut, 13)
    await env.start()
    rng = env.rng
    rows = list(range(16))
    await fill(env, rows)
    for q in range(QUADS):
        for row in rows:
            kind = (row + q) % 4
            g = rng.randrange(GRANULES)
            if kind == 1:
                env.flip(q, row, g, [rng.randrange(39)])
            elif kind == 2:
                env.flip(q, row, g, rng.sample(range(39), 2))
            elif kind == 3:
                # a single- and a double-bit granule in one sector: one event of each class
                env.flip(q, row, g, [rng.randrange(39)])
                env.flip(q, row, (g + 3) % GRANULES, rng.sample(range(39), 2))
    # every quadrant reads a row with an error every cycle
    for _ in range(4):
        for row in rows:
            for q in range(QUADS):
                env.read(q, row)
    await env.drain()
    events = len(env.seen_events)
    # reserved reads in the cycles between
    env.set_owned(lambda q, b: b % 2 == 0)
    for q in range(QUADS):
        for row in rows:
            env.reserved(q, row, 0)
            env.read(q, row)
    await env.drain()
    env.set_owned(lambda q, b: False)
    # rmw reads and scrub rewrite every error, after which reads are clean or poisoned
    for q in range(QUADS):
        for row in rows:
            env.write(q, row, 0x1 << (4 * rng.randrange(GRANULES)), rand256(rng))
    await env.drain()
    await read_back(env, rows)
    dut._log.info("cycles with ecc events %d, %d during the read phase", len(env.seen_events),
                  events)
    env.check(any(s + d >= 4 for s, d, _ in env.seen_events), "no cycle had four events")
    check_rows(env, rows)
    env.finish()


@cocotb.test()
async def ecc_errors(dut):
    """Single- and double-bit errors: correction, poison, err on partial writes, clearing."""
    env = BankEnv(dut, 6)
    await env.start()
    rng = env.rng
    q, row = 2, 33
    env.write(q, row, FULL, rand256(rng))
    await env.drain()

    # single-bit error: corrected, one event, not rewritten by a read
    env.flip(q, row, 3, [rng.randrange(39)])
    env.read(q, row)
    await env.drain()
    env.check(len(env.seen_events) == 1 and env.seen_events[0][0] == 1,
              f"single-bit event {env.seen_events}")

    # double-bit error: poisoned read, event
    env.flip(q, row, 5, [1, 36])
    env.read(q, row)
    await env.drain()

    # partial write and atomic to the poisoned granule: err, memory unchanged
    before = env.stored(q, row, 5)
    env.write(q, row, 0x3 << 20, rand256(rng))
    env.atomic(q, row, AMO_ADD, 0, 20, rand256(rng))
    env.atomic(q, row, AMO_ADD, 1, 16, rand256(rng))
    await env.drain()
    env.check(env.stored(q, row, 5) == POISON_CHECK << 32,
              "rmw did not turn the double-bit error into the poison code")
    env.check(before != env.stored(q, row, 5), "raw double-bit word kept")
    check_backdoor(env, q, row)

    # the poison code reads poisoned with no further event
    count = len(env.seen_events)
    env.read(q, row)
    env.reserved(q, row, 0)
    env.set_owned(lambda qq, b: qq == q and b % 16 == 0)
    await env.drain()
    env.check(len(env.seen_events) == count, "poison code raised an event")

    # partial write to a clean granule of the poisoned sector succeeds, poison stays
    env.write(q, row, 0x1, rand256(rng))
    env.read(q, row)
    await env.drain()

    # full-granule write clears poison
    env.write(q, row, 0xF << 20, rand256(rng))
    env.read(q, row)
    env.atomic(q, row, AMO_ADD, 0, 20, rand256(rng))
    await env.drain()
    check_backdoor(env, q, row)

    # double-bit error, then scrub, then reserved read: poisoned and on time
    env.set_owned(lambda qq, b: False)
    row2 = 40
    env.write(1, row2, FULL, rand256(rng))
    await env.drain()
    env.flip(1, row2, 0, [0, 1])
    env.flip(1, row2, 6, [38])
    env.set_scrub(1)
    while env.scrubs[1] < env.rows + 2:
        await env.step()
    env.set_scrub(0)
    await env.drain()
    check_backdoor(env, 1, row2)
    env.set_owned(lambda qq, b: qq == 1 and b % 8 == 3)
    env.reserved(1, row2, 0)
    env.read(1, row2)
    await env.drain()
    env.finish()


@cocotb.test()
async def scrub_under_tables(dut):
    """Scrub, partial writes and atomics finish under a three-owner table and long runs."""
    env = BankEnv(dut, 7)
    await env.start(scrub_interval=3)
    rng = env.rng
    singles = []
    doubles = []
    for q in range(QUADS):
        for _ in range(6):
            row = rng.randrange(env.rows)
            g = rng.randrange(GRANULES)
            if (q, row, g) in singles or (q, row, g) in doubles:
                continue
            if rng.random() < 0.5:
                env.flip(q, row, g, [rng.randrange(39)])
                singles.append((q, row, g))
            else:
                a, b = rng.sample(range(39), 2)
                env.flip(q, row, g, [a, b])
                doubles.append((q, row, g))
    # three-owner table, then long reserved runs with a rare free cycle
    env.set_owned(three_owner)
    await env.run(200)
    env.set_owned(lambda q, b: not (b % 64 == 17 + q))
    for q in range(QUADS):
        for _ in range(8):
            env.write(q, rng.randrange(env.rows), 0x7, rand256(rng))
            env.atomic(q, rng.randrange(env.rows), AMO_ADD, 1, 0, rand256(rng))
    for q in range(QUADS):
        for _ in range(40):
            env.reserved(q, rng.randrange(env.rows), rng.randrange(2), 0xFF, rand256(rng))
    await env.drain(limit=40000)
    env.set_owned(three_owner)
    while min(env.scrubs) < env.rows + 4:
        await env.step()
    env.set_scrub(0)
    env.set_owned(lambda q, b: False)
    await env.drain()
    for q, row, g in singles + doubles:
        got = env.stored(q, row, g)
        want = env.expected_code(q, row, g)
        env.check(got == want, f"q{q} row {row} granule {g} after scrub {got:#x} != {want:#x}")
    dut._log.info("scrubs per quadrant %s, rmw spans %d..%d", env.scrubs, min(env.rmw_spans),
                  max(env.rmw_spans))
    env.finish()


@cocotb.test()
async def random_traffic(dut):
    """Random reads, writes, partial writes and atomics with reserved traffic and backpressure."""
    env = BankEnv(dut, 8)
    await env.start(scrub_interval=50)
    rng = env.rng
    env.random_owners(0.3, 997)
    env.throttle(7, 6)
    rows = env.slice_rows(0)[:4] + env.slice_rows(1)[:4]
    for _ in range(600):
        for q in range(QUADS):
            random_op(env, q, rows, internal_share=0.2)
            if rng.random() < 0.3:
                env.reserved(q, rng.choice(rows), rng.randrange(2), rng.getrandbits(8),
                             rand256(rng))
        await env.run(1)
    await env.drain()
    env.quiesce()
    await read_back(env, rows)
    check_rows(env, rows)
    env.finish()


@cocotb.test()
async def backpressure(dut):
    """Response queues held full for a long time lose nothing."""
    env = BankEnv(dut, 9)
    await env.start()
    rng = env.rng
    # reads alone against a stopped read queue, then writes against a stopped ack queue
    env.rrsp_ready = lambda q, t: t > 200
    for q in range(QUADS):
        for _ in range(40):
            env.read(q, env.rng.randrange(16))
    await env.drain()
    stop = env.cycle + 200
    env.wrsp_ready = lambda q, t: t > stop
    for q in range(QUADS):
        for _ in range(40):
            env.write(q, env.rng.randrange(16), rng.getrandbits(32), rand256(rng))
    await env.drain()
    base = env.cycle
    env.rrsp_ready = lambda q, t: t > base + 300 and t % 3 == 0
    env.wrsp_ready = lambda q, t: t > base + 400 and t % 2 == 0
    for _ in range(80):
        for q in range(QUADS):
            random_op(env, q, list(range(16)))
    await env.drain()
    env.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, zero-fill again, then traffic from the first free cycle."""
    env = BankEnv(dut, 10)
    await env.start()
    rng = env.rng
    env.set_owned(three_owner)
    for _ in range(100):
        for q in range(QUADS):
            random_op(env, q, list(range(8)))
            env.reserved(q, rng.randrange(8), 1, 0xFF, rand256(rng))
    await env.run(150)
    env.set_owned(lambda q, b: False)
    await env.reset()
    # first cycle after init: a read must see zero
    for q in range(QUADS):
        env.read(q, 3)
        env.write(q, 4, 0x3, rand256(rng))
    await env.drain()
    await read_back(env, range(8))
    env.finish()


@cocotb.test()
async def handover_refusals(dut):
    """Lane requests to rows of ways in hand-over get SLVERR with zero data and never reach the
    bank: alone, between bank accesses of the same lane and against stopped response queues."""
    env = BankEnv(dut, 12)
    await env.start()
    rng = env.rng
    rows = list(range(env.rows))
    await fill(env, rows)

    # rows are {way, set}
    mask = handover_mask(env)
    dut.handover_ways.value = mask
    refused = [row for row in rows if mask >> (row >> env.set_w) & 1]
    served = [row for row in rows if not mask >> (row >> env.set_w) & 1]

    def refused_op(q, kinds):
        kind = rng.choice(kinds)
        row = rng.choice(refused)
        if kind == "read":
            refused_read(env, q, row)
        elif kind == "write":
            expect_refused_write(env, q, env.write(q, row, rng.getrandbits(32), rand256(rng)))
        else:
            expect_refused_write(env, q, random_atomic(env, q, row))

    # refusals alone, with the response queues stopped for a while
    stop = env.cycle + 150
    env.rrsp_ready = lambda q, t: t > stop or t % 5 == 0
    env.wrsp_ready = lambda q, t: t > stop
    before = env.bank_ops
    for _ in range(30):
        for q in range(QUADS):
            refused_op(q, ("read", "write", "atomic"))
    await env.drain()
    env.check(env.bank_ops == before, f"{env.bank_ops - before} bank accesses for refused requests")
    env.open_responses()

    # Refusals among bank accesses of the other response queue only, because the order of
    # responses between a refusal and a bank access is free.
    for kinds, other in ((("read",), "write"), (("write", "atomic"), "read")):
        for _ in range(60):
            for q in range(QUADS):
                if rng.random() < 0.5:
                    refused_op(q, kinds)
                elif other == "read":
                    env.read(q, rng.choice(served))
                elif rng.random() < 0.7:
                    env.write(q, rng.choice(served), rng.getrandbits(32), rand256(rng))
                else:
                    dword = rng.randrange(2)
                    size = 8 if dword else 4
                    env.atomic(q, rng.choice(served), rng.choice(AMO_OPS), dword,
                               size * rng.randrange(32 // size), rand256(rng))
            await env.run(rng.randrange(2))
        await env.drain()

    # every row as before the hand-over
    dut.handover_ways.value = 0
    await env.run(2)
    await read_back(env, rows)
    for q in range(QUADS):
        for row in rng.sample(refused, 8):
            check_backdoor(env, q, row)
    env.finish()


@cocotb.test()
async def throughput(dut):
    """Four quadrants move four sectors a cycle with no reserved owners."""
    env = BankEnv(dut, 11)
    await env.start()
    rng = env.rng
    for q in range(QUADS):
        for i in range(400):
            if i % 2:
                env.read(q, rng.randrange(env.rows))
            else:
                env.write(q, rng.randrange(env.rows), FULL, rand256(rng))
    # keep the lanes fed: the model drives a request every cycle the lane is ready
    start_ops = env.bank_ops
    start = env.cycle
    while any(env.lane):
        await env.step()
    cycles = env.cycle - start
    rate = (env.bank_ops - start_ops) / cycles
    dut._log.info("bank accesses %d in %d cycles: %.3f sectors per cycle",
                  env.bank_ops - start_ops, cycles, rate)
    env.check(rate >= 3.9, f"throughput {rate:.3f} sectors per cycle")
    await env.drain()
    env.finish()


def longest_wait(issues, source):
    """Most picks of other sources in a row while source waited."""
    longest = run = 0
    for _, picked, waiting in issues:
        if picked == source:
            run = 0
        elif source in waiting:
            run += 1
            longest = max(longest, run)
    return longest


@cocotb.test()
async def slice_alternation(dut):
    """Cache heads of both slices waiting on one quadrant take turns, and beside a saturated
    lane the lane and cache heads alternate, so neither slice waits more than three picks."""
    env = BankEnv(dut, 13)
    await env.start()
    rng = env.rng
    env.turn_check = True
    rows = [env.slice_rows(s)[:8] for s in range(SLICES)]

    # cache heads alone
    for q in range(QUADS):
        for _ in range(60):
            for s in range(SLICES):
                env.read(q, rng.choice(rows[s]), internal=1, cache=True, slice=s)
    await env.drain()
    for q in range(QUADS):
        both = sum(1 for _, picked, waiting in env.issues[q] if {0, 1} <= waiting)
        env.check(both >= 100, f"q{q}: both slices waited at {both} picks only")
        for s in range(SLICES):
            wait = longest_wait(env.issues[q], s)
            env.check(wait <= 1, f"q{q}: slice {s} waited {wait} picks behind the other")

    # a saturated lane beside both slices
    start = [len(issues) for issues in env.issues]
    for q in range(QUADS):
        for i in range(300):
            row = rng.randrange(env.rows)
            if i % 2:
                env.read(q, row)
            else:
                env.write(q, row, FULL, rand256(rng))
        for _ in range(120):
            for s in range(SLICES):
                if rng.random() < 0.5:
                    env.read(q, rng.choice(rows[s]), internal=1, cache=True, slice=s)
                else:
                    env.write(q, rng.choice(rows[s]), FULL, rand256(rng), internal=1, cache=True,
                              slice=s)
    await env.drain()
    for q in range(QUADS):
        issues = env.issues[q][start[q]:]
        full = [picked for _, picked, waiting in issues if len(waiting) == 3]
        env.check(len(full) >= 200, f"q{q}: all three heads waited at {len(full)} picks only")
        for source in ("lane", 0, 1):
            share = full.count(source) / max(1, len(full))
            want = 0.5 if source == "lane" else 0.25
            env.check(abs(share - want) < 0.03,
                      f"q{q}: {source} took {share:.3f} of the picks, expected {want}")
        for s in range(SLICES):
            wait = longest_wait(issues, s)
            env.check(wait <= 3, f"q{q}: slice {s} waited {wait} picks")
        dut._log.info("q%d: %d picks with all three heads waiting", q, len(full))
    env.finish()


@cocotb.test()
async def slice_returns(dut):
    """Internal reads, writes and atomics of both slices come back on their own slice's valid
    with the slice in the port field, beside hits of both slices answered to the ports, under
    reserved owners, scrub and backpressure."""
    env = BankEnv(dut, 14)
    await env.start(scrub_interval=40)
    rng = env.rng
    env.random_owners(0.25, 991)
    env.throttle(7, 6)
    rows = env.slice_rows(0)[:6] + env.slice_rows(1)[:6]
    for _ in range(500):
        for q in range(QUADS):
            random_op(env, q, rows, internal_share=0.4, hit_share=0.4)
            if rng.random() < 0.4:
                random_op(env, q, rows)
        await env.run(1)
    await env.drain()
    for s in range(SLICES):
        for name in ("int_rd", "int_ack"):
            count = env.returned[(name, s)]
            want = env.requested[(name, s)]
            env.check(count == want and want > 50,
                      f"slice {s}: {count} {name} results for {want} requests")
        hits = hits_issued(env, s)
        env.check(hits > 100, f"slice {s}: {hits} hits issued")
    dut._log.info("internal results %s", dict(env.returned))
    env.quiesce()
    await read_back(env, rows)
    env.finish()


@cocotb.test()
async def refusals_both_slices(dut):
    """Lane requests to rows in hand-over are refused while both slices issue hits and internal
    accesses. A waiting refusal holds back the hits that answer into its queue, and no refused
    request reaches the bank."""
    env = BankEnv(dut, 15)
    await env.start()
    rng = env.rng
    rows = list(range(env.rows))
    mask = handover_mask(env)
    refused = [row for row in rows if mask >> (row >> env.set_w) & 1]
    served = [[row for row in env.slice_rows(s) if not mask >> (row >> env.set_w) & 1][:16]
              for s in range(SLICES)]
    dut.handover_ways.value = mask
    await env.run(2)

    def refused_op(q, read):
        row = rng.choice(refused)
        if read:
            refused_read(env, q, row)
        else:
            expect_refused_write(env, q, env.write(q, row, rng.getrandbits(32), rand256(rng)))

    def slice_op(q, read):
        s = rng.randrange(SLICES)
        row = rng.choice(served[s])
        if rng.random() < 0.3:
            random_op(env, q, [row], internal_share=1.0)
        elif read:
            env.read(q, row, cache=True, slice=s)
        else:
            env.write(q, row, rng.getrandbits(32), rand256(rng), cache=True, slice=s)

    # Refusals and hits of the other response queue, in order, then of the same queue, whose
    # order is free, so that the refusal holds the hits back.
    for same in (False, True):
        env.unordered = same
        for read in (True, False):
            stop = env.cycle + 100
            env.rrsp_ready = lambda q, t: t > stop or t % 4 == 0
            env.wrsp_ready = lambda q, t: t > stop or t % 3 == 0
            for _ in range(80):
                for q in range(QUADS):
                    if rng.random() < 0.4:
                        refused_op(q, read)
                    slice_op(q, read == same)
                await env.run(rng.randrange(2))
            await env.drain()
    env.unordered = False
    env.open_responses()
    for s in range(SLICES):
        hits = hits_issued(env, s)
        env.check(hits >= 200, f"slice {s}: {hits} hits issued")
    env.check(not any(source == "lane" for source, _, _ in env.issued),
              "a refused lane request reached the bank")
    dut.handover_ways.value = 0
    await env.run(2)
    await read_back(env, served[0] + served[1])
    env.finish()


@cocotb.test()
async def rmw_rows_both_slices(dut):
    """Partial writes and atomics of the lane and both slices on a few rows: one read-merge-write
    is open at a time, nothing reaches its row until its write, each source keeps its order,
    and the array ends as the model's."""
    env = BankEnv(dut, 16)
    await env.start(scrub_interval=30)
    rng = env.rng
    env.random_owners(0.2, 983)
    env.rrsp_ready = lambda q, t: (t + q) % 3 != 0
    env.wrsp_ready = lambda q, t: (t * 3 + q) % 5 < 3
    rows = env.slice_rows(0)[:2] + env.slice_rows(1)[:2]
    for _ in range(400):
        for q in range(QUADS):
            for s in range(SLICES):
                if rng.random() < 0.6:
                    random_op(env, q, rows[2 * s:2 * s + 2], internal_share=0.5, hit_share=1.0)
            if rng.random() < 0.5:
                random_op(env, q, rows)
        await env.run(1)
    await env.drain()
    for s in range(SLICES):
        rmws = sum(n for (source, op, _), n in env.issued.items() if source == s and op == BANK_RMW)
        env.check(rmws >= 200, f"slice {s}: {rmws} read-merge-writes issued")
    env.quiesce()
    await read_back(env, rows)
    check_rows(env, rows)
    env.finish()
