from collections import Counter

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from glg_env import GlgEnv, TestFailure, dram_line_addr, sector_count_errors
from glg_model import FIXED, INCR, WRAP, amo_compute
from glg_model.addrmap import DECERR, OKAY, SLVERR
from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE, SCRATCH_BASE, SCRATCH_WINDOW, SRAM_CUBE_BASE
from glg_model.regs import CHAN_RESET_WORDS, CHAN_SOURCE, chan_reg

# register offsets
REG_ID = 0x000
REG_BUILD = 0x004
REG_STATUS = 0x008
REG_ARM = 0x00C
REG_SCRUB_INTERVAL = 0x010
REG_PORT_CLASS = 0x018
REG_ERR_STATUS = 0x040
REG_ERR_ADDR_LO = 0x048
REG_ERR_ADDR_HI = 0x04C
REG_ERR_COUNT_DECERR = 0x050
REG_ERR_COUNT_ECC_SINGLE = 0x058
REG_ERR_COUNT_ECC_DOUBLE = 0x05C
PART_BASE = 0x2000
PART_STRIDE = 0x800
PART_SLOT_CTRL = 0x020
PART_SLOT = 0x100


def scratch(part, n, byte=0):
    return SCRATCH_BASE + part * SCRATCH_WINDOW + 32 * n + byte


def lane_image(rng):
    return rng.getrandbits(256)


async def started(dut, seed, backpressure=True):
    env = GlgEnv(dut, seed=seed)
    await env.start()
    await env.wait_init()
    if backpressure:
        env.set_backpressure(0.25, 0.25)
    return env


@cocotb.test()
async def smoke_scratchpad(dut):
    """single-sector writes and reads in every partition's scratchpad"""
    env = await started(dut, 11, backpressure=False)
    for part in range(env.build.parts):
        for n in (0, 1, 2, 3, 5, 100):
            port = env.ports[(part + n) % len(env.ports)]
            await env.wait_txn(port.write(scratch(part, n), [lane_image(env.rng)]))
            await env.wait_txn(port.read(scratch(part, n)))
    await env.drain()
    await env.check_dram_model()


def random_burst(rng, base, span):
    """A legal burst of random type, size, length and alignment inside [base, base + span)."""
    burst = rng.choice((FIXED, INCR, INCR, WRAP))
    size = rng.randrange(6)
    nbytes = 1 << size
    if burst == WRAP:
        length = rng.choice((1, 3, 7, 15))
        total = nbytes * (length + 1)
        addr = base + rng.randrange(0, span - total, nbytes)
    elif burst == FIXED:
        length = rng.randrange(16)
        addr = base + rng.randrange(0, span - 32)
        addr -= addr % nbytes if rng.random() < 0.5 else 0
    else:
        length = rng.choice((0, 1, 2, 3, 7, 15, 31, rng.randrange(64), 255)) if rng.random() < 0.9 else 255
        length = min(length, (span - 64) // nbytes - 1)
        total = nbytes * (length + 1) + 32
        addr = base + rng.randrange(0, max(1, span - total))
    return addr, length, size, burst


@cocotb.test()
async def bursts_every_type(dut):
    """INCR, WRAP and FIXED bursts of every size, many lengths and alignments, under backpressure"""
    env = await started(dut, 21)
    ports = env.ports
    span = 0x2000
    for rnd in range(6):
        for p, port in enumerate(ports):
            part = p % env.build.parts
            base = scratch(part, 0) + (p // env.build.parts) * span
            for txid in range(3):
                addr, length, size, burst = random_burst(env.rng, base, span)
                beats = [lane_image(env.rng) for _ in range(length + 1)]
                port.write(addr, beats, length=length, size=size, burst=burst, txid=txid)
        await env.drain()
        for p, port in enumerate(ports):
            part = p % env.build.parts
            base = scratch(part, 0) + (p // env.build.parts) * span
            for txid in range(4):
                addr, length, size, burst = random_burst(env.rng, base, span)
                port.read(addr, length=length, size=size, burst=burst, txid=txid)
        await env.drain()
    await env.check_dram_model()


@cocotb.test()
async def decode_errors(dut):
    """every kind of DECERR, alone and inside a burst with good beats"""
    env = await started(dut, 31)
    b = env.build
    port = env.ports[0]
    bad = [
        1 << b.dram_linear_log2,  # above the dram linear window
        SCRATCH_BASE - 32,
        scratch(b.parts, 0),  # scratchpad window past the last partition
        scratch(0, 4 * 16 * b.sets),  # past the scratchpad
        SRAM_CUBE_BASE + 3 * CUBE_WINDOW,  # order 3
        SRAM_CUBE_BASE + 4 * b.parts * CUBE_WINDOW,  # partition past the build
        DRAM_CUBE_BASE + 3 * CUBE_WINDOW,
        0x40_0000_0000,
        0xFF_FFFF_FFE0,
    ]
    # reset layout: 128 bins of 4 bytes (16 range sectors), 64 chirps, 4 channels
    bad.append(SRAM_CUBE_BASE + (1 << 30) - 32)  # upper bits set
    bad.append(SRAM_CUBE_BASE + ((16 * 4 * 64) << 5))  # first sector beyond the cube
    for addr in bad:
        port.write(addr, [lane_image(env.rng)])
        port.read(addr)
    # mixed burst: good beats then DECERR beats at the end of the scratchpad
    last = scratch(0, 4 * 16 * b.sets - 2)
    await env.wait_txn(port.write(last, [lane_image(env.rng) for _ in range(4)], length=3, txid=1))
    port.read(last, length=3, txid=1)
    await env.drain()
    count = await env.apb.read_ok(REG_ERR_COUNT_DECERR)
    if count == 0:
        raise TestFailure("ERR_COUNT_DECERR stayed zero after DECERR responses")
    status = await env.apb.read_ok(REG_ERR_STATUS)
    if not status & 1:
        raise TestFailure("ERR_STATUS.DECERR not set")


@cocotb.test()
async def register_reset_values(dut):
    """reset values and access types of the global registers through APB"""
    env = GlgEnv(dut, seed=41)
    await env.start()
    b = env.build
    build_value = b.ports | b.parts << 8 | b.sets << 16
    expect = {REG_ID: 0x474C_4701, REG_BUILD: build_value, REG_SCRUB_INTERVAL: 0x1000, REG_PORT_CLASS: 0}
    for k in range(b.parts):
        base = PART_BASE + PART_STRIDE * k
        expect.update({base: 0x10, base + 4: 0x467, base + 8: 0x400, base + 0xC: 0x40, base + 0x10: 0x0033_0004,
                       base + PART_SLOT_CTRL: 0x3F, base + 0x24: 0xFF00_00FF, base + 0x28: 0x0060_2000,
                       base + 0x2C: 0x400, base + 0x400: 0x10, base + 0x400 + PART_SLOT_CTRL: 0x3F})
    for chan in range(b.chans):
        expect.update({chan_reg(chan, 4 * n): word for n, word in enumerate(CHAN_RESET_WORDS)})
    errors = []
    for addr, value in expect.items():
        data, err = await env.apb.read(addr)
        if err or data != value:
            errors.append("0x%04x reads 0x%08x (err %d), expected 0x%08x" % (addr, data, err, value))
    # read-only registers reject writes, unmapped addresses answer PSLVERR and zero
    for addr in (REG_ID, REG_BUILD, PART_BASE + 0x400):
        if not await env.apb.write(addr, 0x5A5A5A5A):
            errors.append("write to read-only 0x%04x not rejected" % addr)
    for addr in (0x1000, chan_reg(b.chans)):
        data, err = await env.apb.read(addr)
        if not err or data:
            errors.append("unmapped 0x%04x read 0x%x err %d" % (addr, data, err))
    # rw with strobes, odd split rejected
    await env.apb.write_ok(REG_SCRUB_INTERVAL, 0x00AB_CDEF, strb=0x3)
    data = await env.apb.read_ok(REG_SCRUB_INTERVAL)
    if data != 0x1000 & ~0xFFFF | 0xCDEF:
        errors.append("SCRUB_INTERVAL with PSTRB 0x3 reads 0x%x" % data)
    if not await env.apb.write(PART_BASE, 3):
        errors.append("odd SPLIT not rejected")
    if errors:
        raise TestFailure("\n".join(errors))


def serializations_exist(initial, final, ops, nbytes):
    """ops: per port, list of (op, operand, swap_value, old). True when some interleaving
    that keeps each port's order reproduces every old value and ends at final."""
    seen = set()

    def search(value, positions):
        key = (value, positions)
        if key in seen:
            return False
        seen.add(key)
        if all(positions[p] == len(ops[p]) for p in range(len(ops))):
            return value == final
        for p in range(len(ops)):
            i = positions[p]
            if i < len(ops[p]):
                op, operand, swap_value, old = ops[p][i]
                if old == value:
                    new = amo_compute(op, nbytes, value, operand, swap_value)
                    nxt = positions[:p] + (i + 1,) + positions[p + 1 :]
                    if search(new, nxt):
                        return True
        return False

    return search(initial, tuple(0 for _ in ops))


@cocotb.test()
async def atomics_contention(dut):
    """every opcode, 32 and 64 bit, every port contending on one word"""
    env = await started(dut, 51)
    rng = env.rng
    addr = scratch(0, 7, 8)
    for size in (2, 3):
        nbytes = 1 << size
        for op in range(1, 8):
            initial = rng.getrandbits(8 * nbytes)
            await env.wait_txn(env.ports[0].write(addr, [initial << 64], size=size))
            sent = []
            for port in env.ports:
                mine = []
                for _ in range(3):
                    operand = rng.getrandbits(8 * nbytes) if op != 7 or rng.random() < 0.5 else initial
                    swap_value = rng.getrandbits(8 * nbytes)
                    image = operand << 64 | swap_value << (8 * 24)
                    txn = port.write(addr, [image], size=size, user=op, txid=rng.randrange(4))
                    # other ports race on this word, so the model's old value is not checked here
                    txn.expected_old = None
                    mine.append((op, operand, swap_value, txn))
                sent.append(mine)
            await env.drain()
            ops = [[(o, a, s, t.old & ((1 << 8 * nbytes) - 1)) for o, a, s, t in mine] for mine in sent]
            bad_resp = [t.resp for mine in sent for _, _, _, t in mine if t.resp != OKAY]
            if bad_resp:
                raise TestFailure("atomic op %d size %d answered %s" % (op, size, bad_resp))
            final = env.ports[0].read(addr, size=size)
            final.expected = [(b, None) for b, _ in final.expected]
            await env.wait_txn(final)
            value = final.beats[0][0] >> 64 & ((1 << 8 * nbytes) - 1)
            if not serializations_exist(initial, value, ops, nbytes):
                raise TestFailure("op %d size %d: old values and final 0x%x fit no serialization: %s" % (op, size, value, ops))
            # keep the model in step with the block
            env.model.write(0, addr, value << 64, ((1 << nbytes) - 1) << 8)
    # malformed atomics: bad opcode, size, alignment, length
    port = env.ports[1]
    port.write(addr, [0], size=2, user=9)
    port.write(addr, [0], size=1, user=1)
    port.write(addr + 2, [0], size=2, user=1)
    port.write(addr, [0, 0], size=2, user=1)
    await env.drain()


@cocotb.test()
async def rmw_ordering(dut):
    """same-ID partial write then full write to one sector, atomic then store, and
    partial writes from every port to disjoint bytes of one row"""
    env = await started(dut, 61)
    rng = env.rng
    for rnd in range(20):
        n = rng.randrange(64)
        port = env.ports[rnd % len(env.ports)]
        part = rnd % env.build.parts
        port.write(scratch(part, n, 2), [lane_image(rng)], size=0, txid=3)
        port.write(scratch(part, n), [lane_image(rng)], txid=3)
        port.write(scratch(part, n + 1, 8), [rng.getrandbits(64) << 64], size=3, user=1, txid=2)
        port.write(scratch(part, n + 1), [lane_image(rng)], txid=2)
        await env.drain()
        port.read(scratch(part, n), length=1, txid=0)
        await env.drain()
    # every port writes its own bytes of the same four sectors (one row)
    for rnd in range(10):
        row = rng.randrange(16)
        for p, port in enumerate(env.ports):
            for s in range(4):
                strb = 0
                for g in range(8):
                    if g % len(env.ports) == p:
                        strb |= rng.choice((0x1, 0x3, 0x6, 0xF, 0x8)) << (4 * g)
                port.write(scratch(0, 4 * row + s), [lane_image(rng)], strbs=[strb], txid=s)
        await env.drain()
        for s in range(4):
            env.ports[0].read(scratch(0, 4 * row + s))
        await env.drain()


@cocotb.test()
async def reset_mid_traffic(dut):
    """reset in mid-traffic, then an access presented in the first cycle after reset ends"""
    env = await started(dut, 71)
    for rnd in range(2):
        for p, port in enumerate(env.ports):
            for k in range(8):
                port.write(scratch(p % env.build.parts, 64 * p + 4 * k), [lane_image(env.rng)] * 4, length=3, txid=k % 4)
                port.read(scratch(p % env.build.parts, 64 * p + 32 + 4 * k), length=3, txid=k % 4)
        await env.clocks(40 + 13 * rnd)
        env.assert_reset()
        await env.clocks(4)
        env.release_reset()
        # presented in the first cycle after reset: the port must hold it until init is done
        txn_w = env.ports[0].write(scratch(0, 3), [lane_image(env.rng)])
        txn_r = env.ports[1].read(scratch(0, 4))
        await env.wait_txn(txn_w, stall_limit=4 * env.build.rows + 2000)
        await env.wait_txn(txn_r)
        await env.wait_txn(env.ports[1].read(scratch(0, 3)))
        await env.drain()
        status = await env.apb.read_ok(REG_ERR_STATUS)
        if status:
            raise TestFailure("ERR_STATUS 0x%x after reset and zero-fill" % status)
        # sram reads zero after reset
        env.ports[2].read(scratch(1, 9), length=7)
        await env.drain()
    await env.check_dram_model()


async def count_beats(env, cycles):
    dut = env.dut
    total = 0
    names = ["s%d_axi_rvalid" % p for p in range(env.build.ports)]
    readies = ["s%d_axi_rready" % p for p in range(env.build.ports)]
    for _ in range(cycles):
        await ReadOnly()
        for v, r in zip(names, readies):
            if int(getattr(dut, v).value) and int(getattr(dut, r).value):
                total += 1
        await RisingEdge(dut.clk)
    return total


@cocotb.test()
async def four_quadrant_throughput(dut):
    """four best-effort ports on four quadrants of one partition move four sectors a cycle"""
    env = await started(dut, 81, backpressure=False)
    ports = env.ports[:4]
    for q, port in enumerate(ports):
        for k in range(512):
            row = k % 256
            n = 4 * row + (q ^ (row & 3))
            port.read(scratch(0, n), txid=k % 8)
    await env.clocks(100)
    measured = await count_beats(env, 200)
    await env.drain()
    rate = measured / 200
    env.dut._log.info("four-quadrant read rate %.2f sectors a cycle", rate)
    if rate < 3.9:
        raise TestFailure("four-quadrant read rate %.2f sectors a cycle, target 4" % rate)


@cocotb.test()
async def burst_crossing_partition(dut):
    """an INCR burst crossing a 2 KiB DRAM chunk, so a channel and partition boundary"""
    env = await started(dut, 91)
    port = env.ports[0]
    # chunks 1 and 2 are channels 1 and 2, slice 1 of partition 0 and slice 0 of partition 1
    addr = 0x1000 - 64
    first, second = env.model.decode(0, addr), env.model.decode(0, addr + 64)
    if (first.chan, first.part, second.chan, second.part) != (1, 0, 2, 1):
        raise TestFailure("burst at 0x%x crosses from %s to %s" % (addr, first, second))
    port.write(addr, [lane_image(env.rng) for _ in range(4)], length=3)
    await env.drain()
    port.read(addr, length=3)
    await env.drain()
    await env.check_dram_model()


def find_sram(dut, part, quad, bank):
    """Hierarchy lookup of one SRAM array below the top by instance names."""
    mss = dut.u_mss
    for name in ("g_part", "g_partition"):
        if hasattr(mss, name):
            holder = getattr(mss, name)[part]
            for inst in ("u_partition", "u_part"):
                if hasattr(holder, inst):
                    bank_top = getattr(holder, inst).u_bank
                    return bank_top.g_quad[quad].u_quad.g_bank[bank].u_sram.mem
    raise TestFailure("SRAM array of partition %d not found below u_mss" % part)


@cocotb.test()
async def ecc_injection(dut):
    """single- and double-bit errors through the SRAM backdoor, poison kept through RMW, and
    every event counted, back to back in one quadrant and in several quadrants and partitions"""
    env = await started(dut, 101)
    # scrub would rewrite the injected errors at times the model does not know
    await env.apb.write_ok(REG_SCRUB_INTERVAL, 0)
    port = env.ports[0]
    n = 21
    addr = scratch(0, n)
    await env.wait_txn(port.write(addr, [lane_image(env.rng)]))
    target = env.model.decode(0, addr)
    code_w = 39

    async def flip(t, granule, bits):
        mem = find_sram(dut, t.part, t.quad, granule // 2)
        word = int(mem[t.row].value)
        for b in bits:
            word ^= 1 << (code_w * (granule % 2) + b)
        mem[t.row].value = word
        env.model.inject_flips(t, granule, len(bits))
        # the deposit lands later in the time step, so a second flip of the word must wait
        await env.clocks(1)

    # single-bit error in granule 1, then a double-bit error in granule 2
    await flip(target, 1, (5,))
    await env.clocks(2)
    await env.wait_txn(port.read(addr))
    await flip(target, 2, (0, 2))
    await env.clocks(2)
    await env.wait_txn(port.read(addr))
    # partial write to the poisoned granule: SLVERR, stays poisoned
    await env.wait_txn(port.write(addr + 8, [lane_image(env.rng)], size=0))
    # partial write to another granule: RMW keeps the poison of granule 2
    await env.wait_txn(port.write(addr + 20, [lane_image(env.rng)], size=1))
    await env.wait_txn(port.read(addr))
    # atomic to the poisoned granule
    await env.wait_txn(port.write(addr + 8, [1 << 64], size=2, user=1))
    # partial over the poisoned granule and a whole granule beside it: nothing is written
    await env.wait_txn(port.write(addr, [lane_image(env.rng)], strbs=[0xF200]))
    # full-granule write clears it
    await env.wait_txn(port.write(addr + 8, [lane_image(env.rng)], size=2))
    await env.wait_txn(port.read(addr))
    await env.drain()

    # sectors 40 to 47 of both partitions cover two rows in all four quadrants
    first = 40
    for part in range(env.build.parts):
        await env.wait_txn(port.write(scratch(part, first), [lane_image(env.rng) for _ in range(8)], length=7))
    for part in range(env.build.parts):
        for k in range(8):
            t = env.model.decode(0, scratch(part, first + k))
            g = env.rng.randrange(8)
            await flip(t, g, (env.rng.randrange(code_w),))
            if k % 3 == 1:
                await flip(t, (g + 1 + env.rng.randrange(7)) % 8, env.rng.sample(range(code_w), 2))

    # the first event after a clear is logged with its first granule in error
    await env.apb.write_ok(REG_ERR_STATUS, 0x1F)
    t = env.model.decode(0, scratch(1, first + 5))
    await env.wait_txn(port.read(scratch(1, first + 5)))
    await env.drain()
    errors = env.model.sector(t.key).flips
    want = scratch(1, first + 5, 4 * min(g for g in range(8) if errors[g]))
    got = await env.apb.read_ok(REG_ERR_ADDR_LO) | (await env.apb.read_ok(REG_ERR_ADDR_HI) & 0xFF) << 32
    source = await env.apb.read_ok(REG_ERR_ADDR_HI) >> 16 & 0x1F
    if (got, source) != (want, 17):
        raise TestFailure("ERR_ADDR 0x%x from source %d, expected 0x%x from 17" % (got, source, want))

    # reads with no wait between them: a FIXED burst repeats one quadrant every cycle, INCR
    # bursts from several ports sweep the quadrants of both partitions at once
    ports = env.ports
    for rep in range(3):
        ports[0].read(scratch(0, first), length=15, burst=FIXED, txid=1)
        for i, p in enumerate(ports[1:]):
            p.read(scratch(i % env.build.parts, first), length=7, txid=2)
        ports[0].read(scratch(1, first + 3), length=15, burst=FIXED, txid=1)
    await env.drain()

    await env.clocks(8)
    single = await env.apb.read_ok(REG_ERR_COUNT_ECC_SINGLE)
    double = await env.apb.read_ok(REG_ERR_COUNT_ECC_DOUBLE)
    want = (env.model.ecc_events["single"], env.model.ecc_events["double"])
    env.dut._log.info("ECC events counted %d single and %d double, model %d and %d", single, double, *want)
    if (single, double) != want:
        raise TestFailure("ECC counters single %d double %d, model %d and %d" % ((single, double) + want))


ALLOC = 0b1111
NO_ALLOC = 0b0011


def dram_addr(build, chan, line, sector=0, byte=0):
    """DRAM linear address of a sector of a cache line of one channel."""
    return dram_line_addr(build, chan, line, sector) | byte


def check_dram_traffic(env):
    """DRAM column commands per sector against the model's fetches and writes."""
    model, seen = env.model, env.dram_monitor
    errors = []
    if seen.unknown_rows:
        errors.append("%d column commands to a bank with no row open" % seen.unknown_rows)
    # the model takes every non-allocating atomic as a miss entry of its own, and only the lookup
    # monitor knows which of them joined an entry still in flight
    writes = Counter(model.dram_writes)
    if env.lookup_monitor is not None:
        writes.subtract(env.lookup_monitor.absorbed)
    errors += sector_count_errors(model.dram_fetches, seen.reads, writes, seen.writes)
    if errors:
        for cycle, chan, cmd, dsec in seen.log:
            env.dut._log.info("dram cycle %d channel %d %s sector 0x%x", cycle, chan, cmd, dsec)
        for lk in model.lookups:
            env.dut._log.info("lookup channel %d sector 0x%x %s alloc %d: %s way %s evicts %s writes back %s",
                              lk.chan, lk.dsec, lk.kind, lk.alloc, lk.outcome, lk.way,
                              None if lk.evicted_line is None else hex(lk.evicted_line), [hex(d) for d in lk.writebacks])
        raise TestFailure("DRAM traffic differs from the cache model:\n" + "\n".join(errors[:20]))


def outcomes(env, start):
    return [(lk.outcome, len(lk.writebacks)) for lk in env.model.lookups[start:]]


async def cached(dut, seed):
    """Environment with both partitions in cache mode: split 8, cpu ways 8 to 11, accelerator ways 12 to 15."""
    env = await started(dut, seed, backpressure=False)
    env.monitor_lookups()
    b = env.build
    for part in range(b.parts):
        await env.set_cache_mode(part, 8, 0x0F00, 0xF000)
    await env.frame_start()
    for part in range(b.parts):
        split = await env.apb.read_ok(0x2400 + 0x800 * part)
        masks = await env.apb.read_ok(0x2400 + 0x800 * part + 0x24)
        if split != 8 or masks != 0xF000_0F00:
            raise TestFailure("active SPLIT %d and WAY_MASK 0x%x of partition %d after frame start" % (split, masks, part))
    for chan in range(b.chans):
        for line in (5, 21, 0x155):
            target = env.model.decode(0, dram_addr(b, chan, line, 3))
            if (target.chan, target.dsec) != (chan, 4 * line + 3):
                raise TestFailure("dram_addr(%d, 0x%x) decodes to %s" % (chan, line, target))
    return env


class Sequential:
    """One port issuing one transaction at a time, so lookups follow issue order."""

    def __init__(self, env, port=0):
        self.env = env
        self.port = env.ports[port]

    def addr(self, line, sector=0, byte=0, chan=0):
        return dram_addr(self.env.build, chan, line, sector, byte)

    async def wr(self, a, data=None, cache=ALLOC, size=5, strb=None, user=0):
        data = lane_image(self.env.rng) if data is None else data
        strbs = None if strb is None else [strb]
        return await self.env.wait_txn(self.port.write(a, [data], strbs=strbs, size=size, cache=cache, user=user))

    async def rd(self, a, length=0, cache=ALLOC):
        return await self.env.wait_txn(self.port.read(a, length=length, cache=cache))


async def finish_dram(env):
    """Let queued DRAM writes drain, then compare responses, traffic and contents with the model."""
    failures = []
    try:
        await env.drain()
    except TestFailure as failure:
        failures.append(str(failure))
    await env.clocks(1000)
    for check in (check_dram_traffic, env.check_dram_contents, env.check_dram_model):
        try:
            result = check(env) if check is check_dram_traffic else check()
            if result is not None:
                await result
        except TestFailure as failure:
            failures.append(str(failure))
    if env.lookup_monitor is not None:
        try:
            await env.check_lookups()
        except TestFailure as failure:
            failures.append(str(failure))
    if failures:
        raise TestFailure("\n".join(failures))


@cocotb.test()
async def cache_fill_evict(dut):
    """hits, sector and line misses and LRU evictions with write-back in one set of four CPU ways"""
    env = await cached(dut, 111)
    seq = Sequential(env)
    lines = [16 * j + 5 for j in range(8)]
    await seq.wr(seq.addr(lines[0], 0))
    await seq.rd(seq.addr(lines[0], 0))
    await seq.wr(seq.addr(lines[0], 1, 3), size=2)
    await seq.rd(seq.addr(lines[0], 0), length=3)
    await seq.wr(seq.addr(lines[1], 2))
    await seq.rd(seq.addr(lines[2], 0))
    await seq.wr(seq.addr(lines[3], 3), strb=0x00FF_FF00)
    await seq.rd(seq.addr(lines[0], 0))
    await seq.wr(seq.addr(lines[4], 0))
    await seq.rd(seq.addr(lines[1], 2))
    for j in (5, 6, 7, 0, 1, 2, 3):
        await seq.wr(seq.addr(lines[j], j % 4))
        await seq.rd(seq.addr(lines[(j + 3) % 8], 1))
    seen = outcomes(env, 0)
    for want in (("hit", 0), ("sector_miss", 0), ("line_miss", 0), ("line_miss", 1)):
        if want not in seen:
            raise TestFailure("sequence never produced %s: %s" % (want, seen))
    await finish_dram(env)


@cocotb.test()
async def cache_non_allocating(dut):
    """non-allocating hit, misses straight to DRAM with byte masks, and a later allocating fill"""
    env = await cached(dut, 121)
    seq = Sequential(env)
    await seq.wr(seq.addr(0x25, 1))
    await seq.rd(seq.addr(0x25, 1), cache=NO_ALLOC)
    await seq.wr(seq.addr(0x25, 1), cache=NO_ALLOC, strb=0x0000_FFFF)
    await seq.rd(seq.addr(0x31, 2), cache=NO_ALLOC)
    await seq.wr(seq.addr(0x31, 2), cache=NO_ALLOC, strb=0xF0F0_0FF0)
    await seq.rd(seq.addr(0x31, 2), cache=NO_ALLOC)
    await seq.wr(seq.addr(0x32, 0), cache=NO_ALLOC)
    await seq.rd(seq.addr(0x32, 0), cache=ALLOC)
    await seq.wr(seq.addr(0x25, 3), cache=NO_ALLOC)
    seen = outcomes(env, 0)
    want = [("line_miss", 0), ("hit", 0), ("hit", 0), ("uncached", 0), ("uncached", 0), ("uncached", 0),
            ("uncached", 0), ("line_miss", 0), ("uncached", 0)]
    if seen != want:
        raise TestFailure("model outcomes %s, test written for %s" % (seen, want))
    await finish_dram(env)


@cocotb.test()
async def dram_atomics(dut):
    """every opcode in DRAM space: allocating miss and hit, non-allocating miss written through,
    and a non-allocating atomic to a missing sector of a resident line"""
    env = await cached(dut, 131)
    seq, rng = Sequential(env), env.rng
    for op in range(1, 8):
        size = 2 + op % 2
        operand = rng.getrandbits(8 << size)
        image = operand << 64 | rng.getrandbits(8 << size) << (8 * 24)
        await seq.wr(seq.addr(0x41, 1, 8), data=image, size=size, cache=ALLOC if op & 1 else NO_ALLOC, user=op)
    await seq.wr(seq.addr(0x42, 0), data=5, size=3, cache=NO_ALLOC, user=1)
    await seq.wr(seq.addr(0x42, 0), data=7, size=3, cache=NO_ALLOC, user=1)
    await seq.rd(seq.addr(0x42, 0), cache=NO_ALLOC)
    await seq.rd(seq.addr(0x43, 0))
    await seq.wr(seq.addr(0x43, 2, 4), data=9 << 32, size=2, cache=NO_ALLOC, user=1)
    await seq.rd(seq.addr(0x43, 2))
    # atomics from every port on one word of a cached line all take effect
    addr = seq.addr(0x44, 3, 16)
    initial = rng.getrandbits(64)
    await seq.wr(addr, data=initial << 128, size=3)
    sent = []
    for port in env.ports:
        mine = []
        for _ in range(3):
            operand = rng.getrandbits(64)
            txn = port.write(addr, [operand << 128], size=3, user=1, cache=ALLOC)
            txn.expected_old = None
            mine.append((1, operand, 0, txn))
        sent.append(mine)
    await env.drain()
    ops = [[(o, a, w, t.old) for o, a, w, t in mine] for mine in sent]
    final = env.ports[0].read(addr, size=3, cache=ALLOC)
    final.expected = [(beat, None) for beat, _ in final.expected]
    await env.wait_txn(final)
    value = final.beats[0][0] >> 128 & ((1 << 64) - 1)
    if not serializations_exist(initial, value, ops, 8):
        raise TestFailure("DRAM-space atomic adds: old values and final 0x%x fit no serialization: %s" % (value, ops))
    env.model.write(0, addr, value << 128, 0xFF << 16, alloc=True)
    await finish_dram(env)


@cocotb.test()
async def cached_burst_crossing_channel(dut):
    """INCR bursts over a 2 KiB chunk boundary in DRAM linear space, so over two channels and caches"""
    env = await cached(dut, 141)
    port, rng = env.ports[0], env.rng
    crossing = 0x800 * 7 - 64
    if env.model.decode(0, crossing).chan == env.model.decode(0, crossing + 64).chan:
        raise TestFailure("burst at 0x%x does not cross a channel" % crossing)
    await env.wait_txn(port.write(crossing, [lane_image(rng) for _ in range(4)], length=3, cache=ALLOC))
    await env.wait_txn(port.read(crossing, length=3, cache=ALLOC))
    await env.wait_txn(port.read(crossing + 32, length=1, cache=NO_ALLOC))
    await env.wait_txn(port.write(crossing - 128, [lane_image(rng) for _ in range(16)], length=15, size=4, cache=NO_ALLOC))
    await env.wait_txn(port.read(crossing - 128, length=7, cache=ALLOC))
    await finish_dram(env)


@cocotb.test()
async def dram_read_error(dut):
    """a DRAM read error fills poison that stays until a full write; uncached reads of it are poisoned"""
    env = await cached(dut, 151)
    seq = Sequential(env)
    bad = seq.addr(0x77, 1)
    bad_uncached = seq.addr(0x78, 2)
    for a in (bad, bad_uncached):
        target = env.model.decode(0, a)
        await env.dram_backdoor(target.chan, target.dsec, 2)
        if not (await env.dram_peek(target.chan, target.dsec))[2]:
            raise TestFailure("DRAM model backdoor did not set the read error of sector 0x%x" % target.dsec)
    await seq.rd(bad)
    await seq.rd(bad)
    await seq.wr(bad, size=3)
    await seq.rd(bad)
    await seq.wr(bad)
    await seq.rd(bad)
    await seq.rd(bad_uncached, cache=NO_ALLOC)
    await seq.rd(bad_uncached, cache=NO_ALLOC)
    count = await env.apb.read_ok(0x060)
    status = await env.apb.read_ok(REG_ERR_STATUS)
    if count < 3 or not status >> 4 & 1:
        raise TestFailure("ERR_COUNT_DRAM_ERR %d, ERR_STATUS 0x%x after three reads of DRAM errors" % (count, status))
    # the first error logged is the fill of the bad sector, an event of its channel with the
    # sector's DRAM linear address
    high = await env.apb.read_ok(REG_ERR_ADDR_HI)
    logged = await env.apb.read_ok(REG_ERR_ADDR_LO) | (high & 0xFF) << 32
    chan = env.model.decode(0, bad).chan
    if (logged, high >> 16 & 0x1F) != (bad & ~31, CHAN_SOURCE + chan):
        raise TestFailure("ERR_ADDR 0x%x from source %d after a DRAM read error at 0x%x on channel %d"
                          % (logged, high >> 16 & 0x1F, bad, chan))
    await finish_dram(env)


@cocotb.test()
async def cache_poison_writeback(dut):
    """a double-bit error in a dirty cached sector is written back with poison and reloads poisoned"""
    env = await cached(dut, 161)
    seq = Sequential(env)
    lines = [16 * j + 9 for j in range(5)]
    a = seq.addr(lines[0], 1)
    await seq.wr(a)
    fill = env.model.lookups[-1]
    if fill.outcome != "line_miss":
        raise TestFailure("model did not allocate the first write: %s" % fill.outcome)
    target = env.model.decode(0, a)
    set_index = env.model.caches[target.part].set_index(lines[0], target.slice)
    row = fill.way * env.build.sets + set_index
    quad = 1 ^ (set_index & 3)
    mem = find_sram(dut, 0, quad, 1)
    mem[row].value = int(mem[row].value) ^ 0b101
    env.model.poison_granules(target, 1 << 2)
    await env.clocks(2)
    await seq.rd(a)
    for line in lines[1:]:
        await seq.rd(seq.addr(line, 0))
    if not any(lk.writebacks == [target.dsec] for lk in env.model.lookups):
        raise TestFailure("model never evicted the poisoned sector")
    await env.clocks(200)
    await seq.rd(a)
    await finish_dram(env)


@cocotb.test()
async def dram_poison_partial_write(dut):
    """non-allocating partial writes to a poisoned DRAM sector and to one with a read error are
    acknowledged, merged, and leave the sector poisoned until a full write"""
    env = await cached(dut, 171)
    seq, rng = Sequential(env), env.rng
    poisoned = seq.addr(0x79, 1)
    failing = seq.addr(0x7A, 2)
    target = env.model.decode(0, poisoned)
    await env.dram_backdoor(target.chan, target.dsec, 1, data=lane_image(rng), poison=3)
    target = env.model.decode(0, failing)
    await env.dram_backdoor(target.chan, target.dsec, 2)
    reads = []
    for a in (poisoned, failing):
        for strb in (0x00FF_F000, 0x0000_000F):
            await seq.wr(a, cache=NO_ALLOC, strb=strb)
            reads.append(env.ports[0].read(a, cache=NO_ALLOC))
            await env.wait_txn(reads[-1])
    reads.append(env.ports[0].read(poisoned, cache=ALLOC))
    await env.wait_txn(reads[-1])
    if not all(txn.expected[0][1].poison for txn in reads):
        raise TestFailure("the model expects a clean read after a masked write to a poisoned sector")
    await seq.wr(failing, cache=NO_ALLOC)
    await seq.rd(failing, cache=NO_ALLOC)
    await finish_dram(env)
