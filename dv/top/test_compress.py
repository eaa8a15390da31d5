from collections import deque
from dataclasses import replace

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from compress_stim import (ALLOC, CHANNEL, CHIRP, FORMATS, FULL_STRB, NO_ALLOC, RANGE, SHAPES,
                           block_place, bound_errors, cache_mode, compressed_cube, coords, cube_addr,
                           decoded_half, edge_blocks, encoded_half, handover_busy, pack, partner, program,
                           random_values, sector_place, sectors, unpack, window_addr)
from glg_env import TestFailure, WriteTxn
from glg_model import FIXED, INCR, WRAP, burst_beats, merge_bresp
from glg_model.addrmap import OKAY, SLVERR
from mode_steps import CUBE0, HANDOVER_STATUS, Modes, part_reg
from test_top import started

REG_ERR_STATUS = 0x040
REG_ERR_COUNT_SLVERR = 0x054
HALF_MASK = (1 << 128) - 1
COMPRESS_BIT = 21
# timing set A, which the DRAM channels use from reset
T_RC, T_RFCPB = 25, 56


def blocks(rng, elem, count):
    return [pack(random_values(rng, elem), elem) for _ in range(count)]


async def setup(env, cube, split=8, cpu=0x0F00, acc=0xF000):
    """Both partitions in cache mode with the cube layout, applied by a frame start. Cube k = 0
    is the one addressed, and its sectors fall in both DRAM channels, so both caches take part."""
    modes = Modes(env)
    mode = cache_mode(cube, split, cpu, acc)
    await apply(env, modes, mode)
    return modes, mode


async def apply(env, modes, mode):
    for part in range(env.build.parts):
        await program(env, modes, part, mode)
    await modes.frame()
    await handover_idle(env)
    word = await env.apb.read_ok(part_reg(0, CUBE0) + 0x400)
    if (word >> COMPRESS_BIT & 1) != int(mode.cube.compress):
        raise TestFailure("active CUBE0 0x%08x after a frame start applying COMPRESS %d" % (word, mode.cube.compress))


async def handover_idle(env, limit=20000):
    """Wait until no partition runs a hand-over, then let the model end them."""
    start = env.cycle
    for part in range(env.build.parts):
        while await handover_busy(env, part):
            if env.cycle - start > limit:
                raise TestFailure("hand-over of partition %d still busy after %d cycles" % (part, limit))
            await env.clocks(16)
        env.model.end_handover(part)
    await env.apb.write_ok(HANDOVER_STATUS, (1 << env.build.parts) - 1)
    return env.cycle - start


async def evict_all(env, modes, mode):
    """Every cache way to the scratchpad and back, so each dirty sector is written back."""
    await apply(env, modes, replace(mode, split=16))
    await apply(env, modes, mode)


def returned_blocks(txn):
    return [data for data, _, _ in txn.beats]


# orders
def read_burst_at(rng, cube, order, r, c, v):
    """A read of random type, size and length that starts in the sector of (r, c, v) and stays
    inside the window of an order."""
    total = 32 * sectors(cube)
    start = cube.encode(order, r, c, v)
    burst = rng.choice((INCR, INCR, WRAP, FIXED))
    size = rng.choice((0, 1, 2, 3, 4, 5, 5, 5))
    nbytes = 1 << size
    if burst == WRAP:
        length = rng.choice((1, 3, 7, 15))
        span = nbytes * (length + 1)
        offset = start + rng.randrange(0, 32, nbytes)
        if offset - offset % span + span <= total:
            return offset, length, size, burst
        burst = INCR
    if burst == FIXED:
        return start + rng.randrange(32), rng.randrange(8), size, burst
    offset = start + rng.randrange(32)
    if rng.random() < 0.5:
        offset -= offset % nbytes
    length = rng.randrange(32)
    while offset - offset % nbytes + nbytes * (length + 1) > total:
        length -= 1
    return offset, max(length, 0), size, burst


@cocotb.test()
async def compressed_write_read_orders(dut):
    """compressed cubes of every tile shape family and both element sizes, written in each order with
    INCR bursts of 1 to 16 beats from even and odd sectors, then read back in every order"""
    env = await started(dut, 301)
    rng = env.rng
    modes = None
    for k, (shape, elem) in enumerate((s, e) for s in SHAPES for e in (4, 8)):
        cube = compressed_cube(shape, elem, 0x40_0000 * (k + 1))
        if modes is None:
            modes, _ = await setup(env, cube)
        else:
            await apply(env, modes, cache_mode(cube))
        lengths = rng.sample(range(16), 16)
        starts = []
        for order in (RANGE, CHIRP, CHANNEL):
            port = env.ports[order]
            for n, length in enumerate(lengths[6 * order:6 * order + 6]):
                index = rng.randrange(sectors(cube) - 16) & ~1 | n & 1
                cache = ALLOC if rng.random() < 0.5 else NO_ALLOC
                port.write(window_addr(0, order, index), blocks(rng, elem, length + 1), length=length, cache=cache,
                           txid=n % 4)
                starts.append(coords(cube, order, index))
            await env.drain()
        for n, (r, c, v) in enumerate(starts):
            for order in (RANGE, CHIRP, CHANNEL):
                offset, length, size, burst = read_burst_at(rng, cube, order, r, c, v)
                cache = ALLOC if rng.random() < 0.5 else NO_ALLOC
                env.ports[(order + n) % len(env.ports)].read(window_addr(0, order, 0) + offset, length=length,
                                                             size=size, burst=burst, cache=cache, txid=n % 4)
        await env.drain()
        dut._log.info("tile %s, %d-byte elements: %d write bursts, %d read bursts", shape, elem, len(starts),
                      3 * len(starts))
    await env.check_dram_model()


@cocotb.test()
async def compressed_error_bound(dut):
    """blocks written through a compressed cube return within the specified error of the written
    values, computed here from each block, saturation edge included"""
    env = await started(dut, 302)
    rng = env.rng
    modes = None
    failures = []
    for elem, shape in ((4, "4x4x4"), (8, "2x4x8")):
        cube = compressed_cube(shape, elem, 0x80_0000 if elem == 4 else 0xC0_0000)
        if modes is None:
            modes, _ = await setup(env, cube)
        else:
            await apply(env, modes, cache_mode(cube))
        written = edge_blocks(elem) + [random_values(rng, elem) for _ in range(36)]
        written = written[:len(written) & ~1]
        # pairs through range-major bursts, and single beats through chirp-major ones
        port = env.ports[0]
        paired = written[:len(written) // 2]
        single = written[len(written) // 2:]
        for first in range(0, len(paired), 8):
            chunk = [pack(values, elem) for values in paired[first:first + 8]]
            port.write(window_addr(0, RANGE, first), chunk, length=len(chunk) - 1, cache=ALLOC)
        places = []
        for n, values in enumerate(single):
            r, c, v = n % cube.range_sectors, 32 + n // cube.range_sectors, 1
            places.append((r, c, v))
            port.write(cube_addr(0, CHIRP, cube, r, c, v), [pack(values, elem)], cache=NO_ALLOC if n & 1 else ALLOC)
        await env.drain()

        reads = []
        for first in range(0, len(paired), 8):
            count = min(8, len(paired) - first)
            txn = env.ports[1].read(window_addr(0, RANGE, first), length=count - 1, cache=NO_ALLOC)
            reads.append((txn, paired[first:first + count]))
        for (r, c, v), values in zip(places, single):
            reads.append((env.ports[2].read(cube_addr(0, CHANNEL, cube, r, c, v), cache=ALLOC), [values]))
        await env.drain()
        for txn, expected in reads:
            for k, (data, values) in enumerate(zip(returned_blocks(txn), expected)):
                where = "%d-byte elements, read 0x%x beat %d:" % (elem, txn.addr, k)
                failures += bound_errors(values, unpack(data, elem), elem, where)
    if failures:
        raise TestFailure("%d components outside the error bound:\n%s" % (len(failures), "\n".join(failures[:20])))
    await env.check_dram_model()


@cocotb.test()
async def compressed_raw_linear(dut):
    """the DRAM linear view of a compressed cube holds the encoded halves at the specified
    addresses, and an exponent field above the largest decodes as the largest"""
    env = await started(dut, 303)
    rng = env.rng
    modes = None
    failures = []
    for elem, shape in ((4, "2x4x8"), (8, "1x8x8"), (4, "1x64x1")):
        cube = compressed_cube(shape, elem, 0x100_0000 + 0x40_0000 * elem + 0x20_0000 * (shape == "1x64x1"))
        if modes is None:
            modes, mode = await setup(env, cube)
        else:
            mode = cache_mode(cube)
            await apply(env, modes, mode)
        values = {}
        for order, first, count in ((RANGE, 4, 16), (CHANNEL, 40, 9), (CHIRP, 129, 7)):
            data = [random_values(rng, elem) for _ in range(count)]
            env.ports[order].write(window_addr(0, order, first), [pack(x, elem) for x in data], length=count - 1,
                                   cache=ALLOC if order == CHANNEL else NO_ALLOC)
            for k, x in enumerate(data):
                values[coords(cube, order, first + k)] = x
            await env.drain()
        # half the cached sectors reach DRAM by a walk, the rest are read from the cache
        if elem == 8:
            await evict_all(env, modes, mode)

        reads = []
        for place, x in values.items():
            addr, half = block_place(cube, *place)
            reads.append((env.ports[3].read(addr, cache=NO_ALLOC), half, x, place))
        await env.drain()
        for txn, half, x, place in reads:
            seen = txn.beats[0][0] >> (128 * half) & HALF_MASK
            want = encoded_half(x, elem)
            if seen != want:
                failures.append("%d-byte block %s at 0x%x half %d: 0x%032x, expected 0x%032x"
                                % (elem, place, txn.addr, half, seen, want))
            if seen >> FORMATS[elem].used:
                failures.append("%d-byte block %s: unused bits 0x%x set" % (elem, place, seen >> FORMATS[elem].used))

        # halves written through DRAM linear with exponent fields above the largest
        f = FORMATS[elem]
        checks = []
        for n, field in enumerate(range(f.emax + 1, 1 << f.exp_bits)):
            place = (n % cube.range_sectors, 48 + n // cube.range_sectors, 0)
            other = partner(cube, *place)
            addr, half = block_place(cube, *place)
            if block_place(cube, *other) != (addr, half ^ 1):
                failures.append("blocks %s and %s do not share a sector" % (place, other))
            mantissas = rng.getrandbits(128) & ~((1 << f.exp_bits) - 1)
            raw = field | mantissas
            neighbour = encoded_half(random_values(rng, elem), elem)
            sector = raw << (128 * half) | neighbour << (128 * (half ^ 1))
            await env.wait_txn(env.ports[0].write(addr, [sector], cache=ALLOC if n & 1 else NO_ALLOC))
            txn = env.ports[1].read(cube_addr(0, rng.randrange(3), cube, *place), cache=NO_ALLOC if n & 1 else ALLOC)
            checks.append((txn, raw, field))
            # The next write rewrites this sector from another port, where the order is free, so
            # the read must be answered first.
            await env.wait_txn(txn)
        await env.drain()
        for txn, raw, field in checks:
            got = unpack(txn.beats[0][0], elem)
            want = decoded_half(raw, elem)
            if got != want:
                failures.append("%d-byte half with exponent field %d read %s, expected %s" % (elem, field, got, want))
    if failures:
        raise TestFailure("\n".join(failures[:20]))
    await env.check_dram_model()


@cocotb.test()
async def compressed_misuse(dut):
    """narrow beats, partial strobes and atomics to a compressed cube get SLVERR, write nothing, are
    counted as error events, and leave the other beats of their bursts written"""
    env = await started(dut, 304)
    rng = env.rng
    cube = compressed_cube("8x8x1", 4, 0x200_0000)
    await setup(env, cube)
    port = env.ports[0]
    for cache in (ALLOC, NO_ALLOC):
        base = 64 if cache == ALLOC else 256
        await env.wait_txn(port.write(window_addr(0, RANGE, base), blocks(rng, 4, 16), length=15, cache=cache))
        await env.drain()
        before = await env.apb.read_ok(REG_ERR_COUNT_SLVERR)
        refused = 0
        misuse = []

        # narrow beats, every one refused
        for size in (2, 4):
            count = 4
            misuse.append(port.write(window_addr(0, RANGE, base) + 8 * (size == 2), blocks(rng, 4, count),
                                     length=count - 1, size=size, cache=cache))
            refused += count
        # partial and empty strobes between full beats, which pair around them
        strbs = [FULL_STRB, 0xFFFF_FFF0, FULL_STRB, FULL_STRB, 0, FULL_STRB, 0x7FFF_FFFF, FULL_STRB]
        misuse.append(port.write(window_addr(0, RANGE, base + 2), blocks(rng, 4, 8), strbs=strbs, length=7,
                                 cache=cache))
        refused += sum(1 for s in strbs if s != FULL_STRB)
        # an unaligned full-size burst, whose first beat holds part of its sector
        misuse.append(port.write(window_addr(0, CHIRP, base) + 4, blocks(rng, 4, 3), length=2, cache=cache))
        refused += 1
        # atomics of every size and opcode kind
        for op, size in ((1, 2), (6, 3), (7, 3), (12, 3)):
            misuse.append(port.write(window_addr(0, CHANNEL, base + 1) + 8, [rng.getrandbits(256)], size=size,
                                     cache=cache, user=op))
            refused += 1
        await env.drain()
        for txn in misuse:
            if txn.resp != SLVERR:
                raise TestFailure("misused write at 0x%x answered %d, expected SLVERR" % (txn.addr, txn.resp))
        await env.clocks(4)
        after = await env.apb.read_ok(REG_ERR_COUNT_SLVERR)
        if after - before != refused:
            raise TestFailure("ERR_COUNT_SLVERR went from %d to %d for %d refused beats and atomics"
                              % (before, after, refused))
        status = await env.apb.read_ok(REG_ERR_STATUS)
        if not status >> 1 & 1:
            raise TestFailure("ERR_STATUS 0x%x, SLVERR not set" % status)

        # the old blocks and the written beats read back through every order
        for order in (RANGE, CHIRP, CHANNEL):
            for index in range(base, base + 16):
                r, c, v = coords(cube, RANGE, index)
                env.ports[1 + order].read(cube_addr(0, order, cube, r, c, v), cache=cache)
        env.ports[1].read(window_addr(0, CHIRP, base), length=2, cache=cache)
        await env.drain()
    await env.check_dram_model()


# poison per half
async def poison_case(env, modes, mode, cube, place, cache, injection):
    """Poison the half of one block, read both blocks of the sector before and after an eviction,
    rewrite the poisoned block alone and read it back clean."""
    rng = env.rng
    other = partner(cube, *place)
    addr, half = block_place(cube, *place)
    target = env.model.decode(0, addr)
    log = env.dut._log

    # both blocks written as a pair, sent to DRAM
    pair = sorted((place, other), key=lambda p: cube.encode(RANGE, *p))
    await env.wait_txn(env.ports[0].write(cube_addr(0, RANGE, cube, *pair[0]), blocks(rng, 4, 2), length=1,
                                          cache=NO_ALLOC))
    await env.clocks(400)
    if injection == "read error":
        await env.dram_backdoor(target.chan, target.dsec, 2, halves=1 << half)
    else:
        data, _, _ = await env.dram_peek(target.chan, target.dsec)
        await env.dram_backdoor(target.chan, target.dsec, 1, data=data, poison=1 << half)

    async def read_both(what):
        txns = [env.ports[1].read(cube_addr(0, order, cube, *p), cache=cache)
                for p in (place, other) for order in (RANGE, CHIRP, CHANNEL)]
        await env.drain()
        bad, good = txns[0], txns[3]
        if not bad.expected[0][1].poison or good.expected[0][1].poison:
            raise TestFailure("%s: the model does not poison exactly the block of half %d" % (what, half))
        for txn in txns[:3]:
            data, resp, poison = txn.beats[0]
            if resp != SLVERR or not poison or data:
                raise TestFailure("%s: poisoned block answered resp %d poison %d data 0x%x"
                                  % (what, resp, poison, data))
        log.info("%s: block %s poisoned, its neighbour %s clean", what, place, other)

    await read_both("%s, %s, before eviction" % (injection, "allocating" if cache == ALLOC else "non-allocating"))
    # a dirty neighbour makes the eviction write the sector back with the half's poison flag
    await env.wait_txn(env.ports[2].write(cube_addr(0, CHIRP, cube, *other), blocks(rng, 4, 1), cache=ALLOC))
    await evict_all(env, modes, mode)
    await read_both("%s after eviction" % injection)
    await env.clocks(400)
    _, poison, error = await env.dram_peek(target.chan, target.dsec)
    if not (poison | error) >> half & 1 or (poison | error) >> (half ^ 1) & 1:
        raise TestFailure("DRAM sector 0x%x poison %d error %d after the write-back of half %d poisoned"
                          % (target.dsec, poison, error, half))

    # the poisoned block rewritten alone, chirp-major, so it pairs with nothing
    await env.wait_txn(env.ports[3].write(cube_addr(0, CHIRP, cube, *place), blocks(rng, 4, 1), cache=cache))
    clean = [env.ports[1].read(cube_addr(0, order, cube, *p), cache=cache)
             for p in (place, other) for order in (RANGE, CHIRP)]
    await env.drain()
    await evict_all(env, modes, mode)
    clean += [env.ports[0].read(cube_addr(0, order, cube, *p), cache=cache)
              for p in (place, other) for order in (CHIRP, CHANNEL)]
    await env.drain()
    await env.clocks(400)
    for txn in clean:
        if txn.beats[0][1] != OKAY or txn.beats[0][2]:
            raise TestFailure("block read at 0x%x after its rewrite answered %s" % (txn.addr, txn.beats[0][1:]))
    _, poison, error = await env.dram_peek(target.chan, target.dsec)
    if poison or error:
        raise TestFailure("DRAM sector 0x%x poison %d error %d after both halves were rewritten"
                          % (target.dsec, poison, error))


@cocotb.test()
async def compressed_poison_half(dut):
    """a poisoned half costs its own block only, before and after eviction, and a rewrite of that
    block alone clears it, allocating and not"""
    env = await started(dut, 305)
    cube = compressed_cube("8x8x1", 4, 0x300_0000)
    modes, mode = await setup(env, cube)
    cases = [((2, 5, 1), NO_ALLOC, "read error"), ((7, 9, 0), ALLOC, "read error"),
             ((12, 17, 1), NO_ALLOC, "poison"), ((1, 33, 0), ALLOC, "poison")]
    for place, cache, injection in cases:
        await poison_case(env, modes, mode, cube, place, cache, injection)
    await env.check_dram_model()


# hand-over
def held_write(env, port, addr, beats, strbs=None, size=5, cache=ALLOC, txid=0):
    """AW now, W beats once release() is called; the expectation binds to the modes of now."""
    length = len(beats) - 1
    if strbs is None:
        strbs = [beat.lanes for beat in burst_beats(addr, length, size, INCR)]
    resps = env.model.write_burst(port.index, addr, length, size, INCR, beats, strbs, alloc=bool(cache & 0b1100))
    txn = WriteTxn(port.index, txid, addr, length, size, INCR, cache, 0, merge_bresp(resps), None)
    port.writes.setdefault(txid, deque()).append(txn)
    port.outstanding += 1
    aw = port.aw._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = txid, addr, length, size, INCR
    aw.awcache, aw.awuser = cache, 0
    port.aw.send_nowait(aw)

    # the W channel is paused with this burst's beats queued first, so the beats of later writes
    # cannot overtake them
    port.w.clear_pause_generator()
    port.w.pause = True
    for k, data in enumerate(beats):
        w = port.w._transaction_obj()
        w.wdata, w.wstrb, w.wlast = data, strbs[k], int(k == length)
        port.w.send_nowait(w)

    def release():
        port.set_backpressure(*port.backpressure)

    return txn, release


async def handshakes_done(env, limit=2000):
    start = env.cycle
    while not all(p.ar.idle() and p.aw.idle() for p in env.ports):
        if env.cycle - start > limit:
            raise TestFailure("address handshakes not done within %d cycles" % limit)
        await env.clocks(1)


@cocotb.test()
async def compressed_handover(dut):
    """a frame start moves ways out of the cache while pairs and refused beats of one port are
    outstanding: the hand-over ends within its bound and every request is answered once"""
    env = await started(dut, 306)
    rng = env.rng
    cube = compressed_cube("4x4x4", 4, 0x400_0000)
    modes, mode = await setup(env, cube)
    port = env.ports[0]

    # dirty compressed lines in cpu ways 8 to 11 of both partitions
    for first in range(0, 512, 16):
        port.write(window_addr(0, RANGE, first), blocks(rng, 4, 16), length=15, cache=ALLOC, txid=first // 16 % 4)
    await env.drain()
    env.set_backpressure(0.25, 0.25)

    # ways 8 to 11 leave the cache
    shrunk = replace(mode, split=12, cpu_mask=0x3000, acc_mask=0xC000)
    for part in range(env.build.parts):
        await program(env, modes, part, shrunk)
    # the first write's data is held back, so the W beats of every later write wait behind it
    txns = []
    held, release = held_write(env, port, window_addr(0, RANGE, 512), blocks(rng, 4, 8))
    txns.append(held)
    for n in range(6):
        strbs = [FULL_STRB] * 8
        strbs[rng.randrange(8)] = rng.getrandbits(32) & ~1
        txns.append(port.write(window_addr(0, RANGE, 544 + 32 * n), blocks(rng, 4, 8), strbs=strbs, length=7,
                               cache=ALLOC if n & 1 else NO_ALLOC, txid=n % 2))
        txns.append(port.read(window_addr(0, RANGE, 32 * n), length=15, cache=ALLOC if n & 1 else NO_ALLOC,
                              txid=2 + n % 2))
        txns.append(port.read(window_addr(0, CHIRP, 64 * n), length=7, cache=NO_ALLOC, txid=3))
    txns.append(port.write(window_addr(0, RANGE, 768), blocks(rng, 4, 4), length=3, size=4, txid=1))
    await env.clocks(100)
    frame_cycle = await modes.frame()
    await env.clocks(150)
    if not await handover_busy(env, 0):
        raise TestFailure("HANDOVER_BUSY of partition 0 clear while write data bound before the frame start waits")
    release()
    for txn in txns:
        await env.wait_txn(txn)
    last = env.cycle

    # walk steps take turns with lookups, and every write-back may need its own row cycle
    steps = 4 * env.build.sets
    bound = 2 * steps + 4 * steps * T_RC + T_RFCPB + 200
    while True:
        busy = [await handover_busy(env, part) for part in range(env.build.parts)]
        if not any(busy):
            break
        if env.cycle - last > bound:
            raise TestFailure("HANDOVER_BUSY %s %d cycles after the last response of a burst bound before the frame "
                              "start, bound %d" % (busy, env.cycle - last, bound))
        await env.clocks(4)
    done = await env.apb.read_ok(HANDOVER_STATUS)
    if done & 3 != 3:
        raise TestFailure("HANDOVER_STATUS 0x%x, DONE not set for both partitions" % done)
    dut._log.info("frame start at cycle %d, last response at %d, hand-over over %d cycles later (bound %d)",
                  frame_cycle, last, env.cycle - last, bound)
    await handover_idle(env)

    # nothing answered twice, and the data bound before the frame start kept
    await env.clocks(500)
    env.check()
    for n in range(8):
        port.read(window_addr(0, RANGE, 512 + 32 * n), length=7, cache=ALLOC, txid=n % 4)
        env.ports[1].read(window_addr(0, CHANNEL, 16 * n), length=15, cache=NO_ALLOC)
    await env.drain()
    await env.clocks(200)
    env.check()
    await env.check_dram_model()


@cocotb.test()
async def compressed_mode_change(dut):
    """COMPRESS toggled at frame starts between bursts: bursts bound before a frame start complete with
    the old mode, and DRAM linear shows uncompressed data as written and compressed data encoded"""
    env = await started(dut, 307)
    rng = env.rng
    cube = compressed_cube("4x4x4", 4, 0x500_0000)
    plain = replace(cube, compress=False)
    modes, mode = await setup(env, cube)
    port = env.ports[0]

    # compressed blocks in chirps 0 to 3, which fill tiles 0 to 3 compressed and 0 and 1 uncompressed
    values = {}

    def note(order, first, data):
        for k, x in enumerate(data):
            values[coords(cube, order, first + k)] = x

    first_blocks = [random_values(rng, 4) for _ in range(32)]
    port.write(window_addr(0, RANGE, 0), [pack(x, 4) for x in first_blocks[:16]], length=15, cache=ALLOC)
    port.write(window_addr(0, RANGE, 16), [pack(x, 4) for x in first_blocks[16:]], length=15, cache=NO_ALLOC)
    note(RANGE, 0, first_blocks)
    await env.drain()

    # bound to the compressed mode, performed after the frame start that ends it
    env.ports[1].set_backpressure(0.0, 0.7)
    held_blocks = [random_values(rng, 4) for _ in range(16)]
    held, release = held_write(env, port, window_addr(0, RANGE, 32), [pack(x, 4) for x in held_blocks], cache=ALLOC)
    note(RANGE, 32, held_blocks)
    early_reads = [env.ports[1].read(window_addr(0, order, 0), length=15, cache=ALLOC) for order in (RANGE, CHIRP)]
    await apply_later(env, modes, replace(mode, cube=plain))
    await handshakes_done(env)
    await modes.frame()
    release()
    await env.wait_txn(held)
    for txn in early_reads:
        await env.wait_txn(txn)
    env.ports[1].set_backpressure(0.25, 0.25)
    await handover_idle(env)

    # uncompressed sectors in chirps 4 to 7, in tiles 4 to 7, beyond every compressed byte
    raw = {}
    for first in (256, 272):
        data = [rng.getrandbits(256) for _ in range(16)]
        port.write(window_addr(0, RANGE, first), data, length=15, cache=ALLOC if first == 256 else NO_ALLOC)
        for k, word in enumerate(data):
            raw[coords(cube, RANGE, first + k)] = word
    await env.drain()

    failures = []
    linear = []
    for place, word in raw.items():
        linear.append((env.ports[2].read(sector_place(plain, *place), cache=NO_ALLOC), word, None, place))
    for place, x in values.items():
        addr, half = block_place(cube, *place)
        linear.append((env.ports[3].read(addr, cache=ALLOC), encoded_half(x, 4), half, place))
    await env.drain()
    for txn, want, half, place in linear:
        seen = txn.beats[0][0]
        if half is not None:
            seen = seen >> (128 * half) & HALF_MASK
        if seen != want:
            failures.append("sector %s through DRAM linear 0x%x: 0x%x, expected 0x%x" % (place, txn.addr, seen, want))

    # compressed again: the old blocks decode, and the uncompressed sectors read raw elsewhere
    await apply(env, modes, mode)
    checks = []
    for order in (RANGE, CHIRP, CHANNEL):
        for place, x in values.items():
            checks.append((env.ports[order].read(cube_addr(0, order, cube, *place), cache=NO_ALLOC), x))
    await env.drain()
    for txn, x in checks:
        failures += bound_errors(x, unpack(txn.beats[0][0], 4), 4, "read 0x%x" % txn.addr)
    if failures:
        raise TestFailure("\n".join(failures[:20]))
    await env.check_dram_model()


async def apply_later(env, modes, mode):
    for part in range(env.build.parts):
        await program(env, modes, part, mode)


@cocotb.test()
async def compressed_reset_in_flight(dut):
    """reset with compressed reads and writes in flight, an access in the first cycle after reset,
    then the cube set up again and written and read correctly"""
    env = await started(dut, 308)
    rng = env.rng
    cube = compressed_cube("8x8x1", 8, 0x600_0000)
    modes, mode = await setup(env, cube)
    for rnd in range(2):
        for p, port in enumerate(env.ports):
            for k in range(6):
                cache = ALLOC if k & 1 else NO_ALLOC
                port.write(window_addr(0, p % 3, 96 * p + 16 * k), blocks(rng, 8, 8), length=7, cache=cache, txid=k % 4)
                # these race the writes of other ports and are lost at reset, so their data is free
                txn = port.read(window_addr(0, (p + 1) % 3, 96 * p + 16 * k + 8), length=7, cache=cache, txid=k % 4)
                txn.expected = [(beat, None) for beat, _ in txn.expected]
        await env.clocks(60 + 23 * rnd)
        env.assert_reset()
        await env.clocks(4)
        env.release_reset()
        linear = 0x680_0000 + 0x1000 * rnd
        txn_w = env.ports[0].write(linear, [rng.getrandbits(256)])
        txn_r = env.ports[1].read(linear + 32)
        await env.wait_txn(txn_w, stall_limit=4 * env.build.rows + 2000)
        await env.wait_txn(txn_r)
        await env.wait_txn(env.ports[1].read(linear))
        await env.drain()
        status = await env.apb.read_ok(REG_ERR_STATUS)
        if status:
            raise TestFailure("ERR_STATUS 0x%x after reset" % status)
        word = await env.apb.read_ok(part_reg(0, CUBE0) + 0x400)
        if word >> COMPRESS_BIT & 1:
            raise TestFailure("active CUBE0 0x%08x keeps COMPRESS through a reset" % word)

        # the cube again, written in pairs and read in every order
        modes = Modes(env)
        await apply(env, modes, mode)
        first = 512 * (rnd + 1)
        for n in range(4):
            env.ports[n].write(window_addr(0, RANGE, first + 16 * n), blocks(rng, 8, 16), length=15,
                               cache=ALLOC if n & 1 else NO_ALLOC)
        await env.drain()
        for n in range(64):
            place = coords(cube, RANGE, first + n)
            for order in (RANGE, CHIRP, CHANNEL):
                env.ports[(n + order) % 4].read(cube_addr(0, order, cube, *place), cache=ALLOC if n & 2 else NO_ALLOC)
        env.ports[0].read(window_addr(0, RANGE, first), length=63, cache=ALLOC)
        await env.drain()
    await env.check_dram_model()


# rates
async def handshakes(env, valid, ready, record, stop):
    dut = env.dut
    valid, ready = getattr(dut, valid), getattr(dut, ready)
    while not stop:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(valid.value) and int(ready.value):
            record.append(env.cycle)


def rate(cycles):
    return len(cycles) / (cycles[-1] - cycles[0] + 1)


@cocotb.test()
async def compressed_rates(dut):
    """one port moves one W beat a cycle on a 256-beat paired write burst and one R beat a cycle on a
    256-beat paired read sweep, allocating"""
    env = await started(dut, 309, backpressure=False)
    cube = compressed_cube("8x8x1", 4, 0x700_0000)
    await setup(env, cube)
    port = env.ports[0]
    w_cycles, r_cycles, stop = [], [], []
    cocotb.start_soon(handshakes(env, "s0_axi_wvalid", "s0_axi_wready", w_cycles, stop))
    cocotb.start_soon(handshakes(env, "s0_axi_rvalid", "s0_axi_rready", r_cycles, stop))
    figures = []
    for sweep in range(2):
        first = 256 * sweep
        w_cycles.clear()
        await env.wait_txn(port.write(window_addr(0, RANGE, first), blocks(env.rng, 4, 256), length=255, cache=ALLOC))
        figures.append(("write", rate(w_cycles), len(w_cycles)))
        for _ in range(2):
            await env.clocks(50)
            r_cycles.clear()
            await env.wait_txn(port.read(window_addr(0, RANGE, first), length=255, cache=ALLOC))
            await env.clocks(2)
            figures.append(("read", rate(r_cycles), len(r_cycles)))
    stop.append(True)
    await env.drain()
    for name, value, count in figures:
        dut._log.info("compressed %s sweep: %d beats at %.3f beats a cycle", name, count, value)
    slow = [(name, value) for name, value, count in figures if value < 1.0 or count != 256]
    if slow:
        raise TestFailure("compressed sweeps below one beat a cycle: %s" % slow)


@cocotb.test()
async def compressed_dram_traffic(dut):
    """tag lookups and DRAM column commands per cube sector: paired writes and sweeps take at most
    one per two cube sectors, allocating or not, and chirp-major sweeps of 8x8x1 tiles one each"""
    env = await started(dut, 310, backpressure=False)
    monitor = env.monitor_lookups()
    cube = compressed_cube("8x8x1", 4, 0x780_0000)
    modes, mode = await setup(env, cube)
    seen = env.dram_monitor
    rng = env.rng
    failures = []

    async def phase(name, issue, count, paired, reads_exact=False):
        await monitor.check()
        lookups, reads, writes = monitor.lookups, sum(seen.reads.values()), sum(seen.writes.values())
        await issue()
        await env.drain()
        await monitor.check()
        lookups = monitor.lookups - lookups
        reads = sum(seen.reads.values()) - reads
        writes = sum(seen.writes.values()) - writes
        dut._log.info("%s: %d cube sectors, %d tag lookups, %d DRAM reads, %d DRAM writes",
                      name, count, lookups, reads, writes)
        most = count // 2 if paired else count
        if lookups != most and "walk" not in name:
            failures.append("%s: %d lookups for %d cube sectors, expected %d" % (name, lookups, count, most))
        if reads + writes > most:
            failures.append("%s: %d DRAM reads and %d writes for %d cube sectors, at most %d accesses"
                            % (name, reads, writes, count, most))
        if reads_exact and reads != count:
            failures.append("%s: %d DRAM reads for %d unpaired cube sectors" % (name, reads, count))

    def range_sweep(first, write, cache):
        async def issue():
            for n in range(8):
                if write:
                    env.ports[n % 2].write(window_addr(0, RANGE, first + 16 * n), blocks(rng, 4, 16), length=15,
                                           cache=cache, txid=n % 4)
                else:
                    env.ports[n % 2].read(window_addr(0, RANGE, first + 16 * n), length=15, cache=cache, txid=n % 4)
        return issue

    def chirp_sweep(r, v, write, cache):
        first = cube.encode(CHIRP, r, 0, v) >> 5

        async def issue():
            for n in range(4):
                if write:
                    env.ports[2].write(window_addr(0, CHIRP, first + 16 * n), blocks(rng, 4, 16), length=15,
                                       cache=cache, txid=n % 4)
                else:
                    env.ports[2].read(window_addr(0, CHIRP, first + 16 * n), length=15, cache=cache, txid=n % 4)
        return issue

    async def walk():
        await evict_all(env, modes, mode)

    await phase("paired non-allocating writes", range_sweep(0, True, NO_ALLOC), 128, True)
    await phase("paired non-allocating sweep", range_sweep(0, False, NO_ALLOC), 128, True)
    await phase("paired allocating writes", range_sweep(128, True, ALLOC), 128, True)
    await phase("walk of the allocated writes", walk, 128, True)
    # nothing of these sectors is cached or queued here, so every beat reads DRAM
    await phase("chirp-major non-allocating writes", chirp_sweep(4, 1, True, NO_ALLOC), 64, False)
    await phase("chirp-major non-allocating sweep", chirp_sweep(0, 0, False, NO_ALLOC), 64, False, reads_exact=True)
    await phase("paired allocating sweep", range_sweep(0, False, ALLOC), 128, True)
    await phase("chirp-major allocating sweep", chirp_sweep(5, 0, False, ALLOC), 64, False)
    if failures:
        raise TestFailure("\n".join(failures))
    await env.check_lookups()
    await env.check_dram_model()
