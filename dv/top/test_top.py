import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from glg_env import GlgEnv, TestFailure
from glg_model import FIXED, INCR, WRAP, amo_compute
from glg_model.addrmap import DECERR, OKAY, SLVERR
from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE, SCRATCH_BASE, SCRATCH_WINDOW, SRAM_CUBE_BASE

# register offsets
REG_ID = 0x000
REG_BUILD = 0x004
REG_STATUS = 0x008
REG_ARM = 0x00C
REG_SCRUB_INTERVAL = 0x010
REG_PORT_CLASS = 0x018
REG_ERR_STATUS = 0x040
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
    port.write(last, [lane_image(env.rng) for _ in range(4)], length=3, txid=1)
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
    errors = []
    for addr, value in expect.items():
        data, err = await env.apb.read(addr)
        if err or data != value:
            errors.append("0x%04x reads 0x%08x (err %d), expected 0x%08x" % (addr, data, err, value))
    # read-only registers reject writes, unmapped addresses answer PSLVERR and zero
    for addr in (REG_ID, REG_BUILD, PART_BASE + 0x400):
        if not await env.apb.write(addr, 0x5A5A5A5A):
            errors.append("write to read-only 0x%04x not rejected" % addr)
    data, err = await env.apb.read(0x1000)
    if not err or data:
        errors.append("unmapped 0x1000 read 0x%x err %d" % (data, err))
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
                port.write(scratch(p % env.build.parts, 64 * p + k), [lane_image(env.rng)] * 4, length=3, txid=k % 4)
                port.read(scratch(p % env.build.parts, 64 * p + k), length=3, txid=k % 4)
        await env.clocks(40 + 13 * rnd)
        env.dut.rst_n.value = 0
        for p in env.ports:
            p.flush()
        env.model.reset()
        await env.clocks(4)
        env.dut.rst_n.value = 1
        # presented in the first cycle after reset: the port must hold it until init is done
        txn_w = env.ports[0].write(scratch(0, 3), [lane_image(env.rng)])
        txn_r = env.ports[1].read(scratch(0, 3))
        await env.wait_txn(txn_w, stall_limit=4 * env.build.rows + 2000)
        await env.wait_txn(txn_r)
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
    addr = 0x800 - 64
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
    """single- and double-bit errors through the SRAM backdoor, and poison kept through RMW"""
    env = await started(dut, 101)
    port = env.ports[0]
    n = 21
    addr = scratch(0, n)
    await env.wait_txn(port.write(addr, [lane_image(env.rng)]))
    target = env.model.decode(0, addr)
    code_w = 39
    # single-bit error in granule 1 (bank 0, upper half)
    mem = find_sram(dut, 0, target.quad, 0)
    word = int(mem[target.row].value)
    mem[target.row].value = word ^ (1 << (code_w + 5))
    await env.clocks(2)
    await env.wait_txn(port.read(addr))
    # double-bit error in granule 2 (bank 1, lower half)
    mem = find_sram(dut, 0, target.quad, 1)
    word = int(mem[target.row].value)
    mem[target.row].value = word ^ 0b101
    env.model.poison_granules(target, 1 << 2)
    await env.clocks(2)
    await env.wait_txn(port.read(addr))
    # partial write to the poisoned granule: SLVERR, stays poisoned
    await env.wait_txn(port.write(addr + 8, [lane_image(env.rng)], size=0))
    # partial write to another granule: RMW keeps the poison of granule 2
    await env.wait_txn(port.write(addr + 20, [lane_image(env.rng)], size=1))
    await env.wait_txn(port.read(addr))
    # atomic to the poisoned granule
    await env.wait_txn(port.write(addr + 8, [1 << 64], size=2, user=1))
    # full-granule write clears it
    await env.wait_txn(port.write(addr + 8, [lane_image(env.rng)], size=2))
    await env.wait_txn(port.read(addr))
    await env.drain()
    single = await env.apb.read_ok(REG_ERR_COUNT_ECC_SINGLE)
    double = await env.apb.read_ok(REG_ERR_COUNT_ECC_DOUBLE)
    if single < 1 or double < 1:
        raise TestFailure("ECC counters single %d double %d" % (single, double))
