import random

import cocotb
from cocotb.triggers import RisingEdge

from glg_env import TestFailure
from glg_model.model import burst_beats, read_bytes, write_bytes
from glg_model.params import SCRATCH_BASE, SCRATCH_WINDOW
from mode_steps import ECC_CTRL, ERR_IRQ_EN, ERR_STATUS, SCRUB_INTERVAL, SEEDS, Modes, cache_mode, dram_load, restart
from test_top import ALLOC, NO_ALLOC, dram_addr, find_sram, finish_dram, lane_image, random_burst, scratch, started

CHIRP_TIME_LO, CHIRP_TIME_HI, FRAME_TIME_LO, FRAME_TIME_HI, CHIRP_COUNT = 0x020, 0x024, 0x028, 0x02C, 0x030
ERR_ADDR_LO, ERR_ADDR_HI, ERR_COUNT_ECC_SINGLE = 0x048, 0x04C, 0x058
DL_STATUS, DL_IRQ_EN, QUOTA_STATUS = 0x080, 0x084, 0x088
RD_QUOTA, WR_QUOTA, RD_BYTES, WR_BYTES = 0x00, 0x04, 0x08, 0x0C
DL_QUOTA = 1 << 3
ECC_SINGLE = 1 << 2
CODE_W = 39


def port_reg(port, offset):
    return 0x200 + 0x20 * port + offset


async def each_seed(dut, body):
    env = None
    for index, seed in enumerate(SEEDS):
        if env is None:
            env = await started(dut, seed)
        else:
            await restart(env, seed)
        await body(env, index)


def cpu_lines(env, base, sets):
    return {s: [base + 16 * j + s for j in range(5)] for s in sets}


async def isolation_run(env, base, accel_traffic, seed, acc_mask=0xF000):
    """One CPU port's accesses, one at a time; returns the fills and write-backs of its lines at the DRAM pins.

    With disjoint masks these must equal the model's prediction. With shared ways the model cannot
    know the order of CPU and accelerator lookups, so only the responses are checked.
    """
    b, model = env.build, env.model
    disjoint = not acc_mask & 0x0F00
    modes = Modes(env)
    for part in range(b.parts):
        await modes.part(part, cache_mode(8, 0x0F00, acc_mask))
    await modes.port_classes(accel=0b1100)
    await modes.frame()
    rng = random.Random(seed)
    sets = (3, 9)
    live = cpu_lines(env, base, sets)
    fresh = [base + 16 * (20 + j) for j in range(400)]
    mine = set()
    predicted_reads, predicted_writes = [], []
    log_start = len(env.dram_monitor.log)
    done = []

    async def accelerators():
        acc_lines = [base + 16 * (600 + j) + s for j in range(10) for s in sets]
        other = [base + 16 * (700 + j) + s for j in range(10) for s in sets]
        reads, writes, pacing = (env.stream_rng("accelerators", name) for name in ("reads", "writes", "pacing"))
        read_count = write_count = 0
        while not done:
            if env.ports[2].outstanding < 6:
                env.ports[2].read(dram_addr(b, 0, reads.choice(acc_lines), reads.randrange(4)), cache=ALLOC,
                                  txid=read_count % 4)
                read_count += 1
            if env.ports[3].outstanding < 4:
                env.ports[3].write(dram_addr(b, 0, writes.choice(other), writes.randrange(4)), [lane_image(writes)],
                                   cache=NO_ALLOC, txid=write_count % 4)
                write_count += 1
            await env.clocks(pacing.randrange(1, 4))

    if accel_traffic:
        cocotb.start_soon(accelerators())
    for _ in range(160):
        s = rng.choice(sets)
        line = rng.choice(live[s])
        addr = dram_addr(b, 0, line, rng.randrange(4))
        mine.add(line)
        port = env.ports[0]
        if rng.random() < 0.5:
            txn = port.write(addr, [rng.getrandbits(256)], cache=ALLOC)
        else:
            txn = port.read(addr, cache=ALLOC)
        lookup = model.lookups[-1]
        if lookup.fetch:
            predicted_reads.append(lookup.dsec)
        predicted_writes.extend(lookup.writebacks)
        # an evicted line is never used again, so no fill can be answered from a queued write-back
        if lookup.evicted_line is not None:
            victim = lookup.evicted_line
            for lines in live.values():
                if victim in lines:
                    lines.remove(victim)
                    lines.append(fresh.pop(0) + s)
        await env.wait_txn(txn)
    done.append(True)
    if disjoint:
        await finish_dram(env)
    else:
        await env.drain()
        await env.clocks(1000)
    seen = [(cmd, dsec) for _, chan, cmd, dsec in env.dram_monitor.log[log_start:] if chan == 0 and dsec >> 2 in mine]
    seen_reads = [dsec for cmd, dsec in seen if cmd == "RD"]
    seen_writes = sorted(dsec for cmd, dsec in seen if cmd == "WR")
    if disjoint and (seen_reads != predicted_reads or seen_writes != sorted(predicted_writes)):
        raise TestFailure("CPU port at the DRAM pins differs from the model:\nfills seen %s\nfills predicted %s\n"
                          "write-backs seen %s\nwrite-backs predicted %s"
                          % ([hex(d) for d in seen_reads], [hex(d) for d in predicted_reads],
                             [hex(d) for d in seen_writes], [hex(d) for d in sorted(predicted_writes)]))
    return relative(seen_reads, base), relative(seen_writes, base)


def relative(dsecs, base):
    return [((d >> 2) - base, d & 3) for d in dsecs]


@cocotb.test()
async def cpu_isolation(dut):
    """fixed disjoint masks: one CPU port's fills and evictions are the same with and without accelerator traffic"""
    env = None
    for index, seed in enumerate(SEEDS):
        runs = []
        for accel_traffic in (False, True):
            if env is None:
                env = await started(dut, seed)
            else:
                await restart(env, seed)
            base = 0x4000 * (2 * index + accel_traffic + 1)
            runs.append(await isolation_run(env, base, accel_traffic, 1000 + seed))
        if runs[0] != runs[1]:
            raise TestFailure("seed %d: CPU fills or write-backs change with accelerator traffic:\nalone %s\nshared %s"
                              % (seed, runs[0], runs[1]))
        if not runs[0][1]:
            raise TestFailure("seed %d: the CPU sequence evicted no dirty line" % seed)

    # control: with ways shared between the classes the same comparison must see a difference
    await restart(env, SEEDS[0])
    shared = await isolation_run(env, 0x4000 * 8, True, 1000 + SEEDS[0], acc_mask=0xFF00)
    await restart(env, SEEDS[0])
    alone = await isolation_run(env, 0x4000 * 9, False, 1000 + SEEDS[0], acc_mask=0xFF00)
    if shared == alone:
        raise TestFailure("with shared ways the accelerator traffic left the CPU sequence unchanged")


async def read_time(env, lo, hi):
    low = await env.apb.read_ok(lo)
    high = await env.apb.read_ok(hi)
    return high << 32 | low


async def both_pulses(env):
    await RisingEdge(env.dut.clk)
    env.dut.chirp_start.value = 1
    env.dut.frame_start.value = 1
    await RisingEdge(env.dut.clk)
    env.dut.chirp_start.value = 0
    env.dut.frame_start.value = 0


@cocotb.test()
async def time_capture(dut):
    """chirp and frame time capture, the LO then HI holding register and the chirp count, over APB"""

    async def body(env, index):
        rng = env.rng
        env.time_offset = rng.getrandbits(62)
        errors = []

        def expect(name, got, want):
            if got != want:
                errors.append("%s 0x%x, expected 0x%x" % (name, got, want))

        _, frame_time = await env.pulse("frame_start")
        await env.clocks(2)
        expect("FRAME_TIME", await read_time(env, FRAME_TIME_LO, FRAME_TIME_HI), frame_time)
        expect("CHIRP_COUNT after a frame start", await env.apb.read_ok(CHIRP_COUNT), 0)
        chirps = []
        for k in range(3):
            await env.clocks(rng.randrange(1, 40))
            chirps.append((await env.pulse("chirp_start"))[1])
        await env.clocks(2)
        expect("CHIRP_TIME", await read_time(env, CHIRP_TIME_LO, CHIRP_TIME_HI), chirps[-1])
        expect("CHIRP_COUNT", await env.apb.read_ok(CHIRP_COUNT), 3)

        # a pulse between the LO and HI reads does not split the pair
        low = await env.apb.read_ok(CHIRP_TIME_LO)
        env.time_offset += 7 << 32
        _, later = await env.pulse("chirp_start")
        await env.clocks(2)
        high = await env.apb.read_ok(CHIRP_TIME_HI)
        expect("CHIRP_TIME across a pulse", high << 32 | low, chirps[-1])
        expect("CHIRP_TIME after it", await read_time(env, CHIRP_TIME_LO, CHIRP_TIME_HI), later)

        # a chirp start with the frame start is the first chirp of the frame
        await both_pulses(env)
        await env.clocks(2)
        expect("CHIRP_COUNT after chirp and frame together", await env.apb.read_ok(CHIRP_COUNT), 1)
        expect("CHIRP_TIME and FRAME_TIME of one cycle",
               await read_time(env, CHIRP_TIME_LO, CHIRP_TIME_HI), await read_time(env, FRAME_TIME_LO, FRAME_TIME_HI))
        if errors:
            raise TestFailure("\n".join(errors))

    await each_seed(dut, body)


@cocotb.test()
async def stream_bytes_quota(dut):
    """per-stream byte counters of random bursts against per-chirp quotas, QUOTA_STATUS and the deadline interrupt"""

    async def body(env, index):
        b, rng = env.build, env.rng
        ports = env.ports
        await env.apb.write_ok(DL_IRQ_EN, DL_QUOTA)
        quotas = {}
        for p in range(b.ports):
            quotas[p] = (rng.choice((0, rng.randrange(400, 4000))), rng.choice((0, rng.randrange(400, 4000))))
        # a chirp reads at least one byte in each of eight bursts a port, so one read
        # quota under eight goes over in every chirp, whatever the random lengths
        tight = rng.randrange(b.ports)
        quotas[tight] = (rng.randrange(1, 8), quotas[tight][1])
        for p in range(b.ports):
            await env.apb.write_ok(port_reg(p, RD_QUOTA), quotas[p][0])
            await env.apb.write_ok(port_reg(p, WR_QUOTA), quotas[p][1])
        for chirp in range(3):
            await env.pulse("chirp_start")
            await env.apb.write_ok(QUOTA_STATUS, 0xFFFF_FFFF)
            await env.apb.write_ok(DL_STATUS, 0xF)
            counts = [[0, 0] for _ in range(b.ports)]
            over_seen = 0
            for step in range(4):
                for p, port in enumerate(ports):
                    area = scratch(p % b.parts, 256 * (p // b.parts))
                    for txid in range(2):
                        addr, length, size, burst = random_burst(rng, area, 0x1000)
                        beats = [lane_image(rng) for _ in range(length + 1)]
                        strbs = [beat.lanes & rng.getrandbits(32) for beat in burst_beats(addr, length, size, burst)]
                        port.write(addr, beats, strbs=strbs, length=length, size=size, burst=burst, txid=txid)
                        counts[p][1] += write_bytes(strbs)
                        addr, length, size, burst = random_burst(rng, area + 0x1000, 0x1000)
                        port.read(addr, length=length, size=size, burst=burst, txid=txid)
                        counts[p][0] += read_bytes(addr, length, size, burst)
                await env.drain()
                await env.clocks(2)
                errors = []
                over = 0
                for p in range(b.ports):
                    got = (await env.apb.read_ok(port_reg(p, RD_BYTES)), await env.apb.read_ok(port_reg(p, WR_BYTES)))
                    if list(got) != counts[p]:
                        errors.append("port %d RD_BYTES %d WR_BYTES %d, expected %d and %d" % ((p,) + got + tuple(counts[p])))
                    for d in range(2):
                        if quotas[p][d] and counts[p][d] > quotas[p][d]:
                            over |= 1 << (16 * d + p)
                over_seen |= over
                status = await env.apb.read_ok(QUOTA_STATUS)
                if status != over_seen:
                    errors.append("QUOTA_STATUS 0x%x, expected 0x%x" % (status, over_seen))
                deadline = await env.apb.read_ok(DL_STATUS)
                if bool(deadline & DL_QUOTA) != bool(over_seen):
                    errors.append("DL_STATUS 0x%x with streams over quota 0x%x" % (deadline, over_seen))
                if int(env.dut.irq_deadline.value) != bool(over_seen):
                    errors.append("irq_deadline %d with streams over quota 0x%x" % (int(env.dut.irq_deadline.value), over_seen))
                if errors:
                    raise TestFailure("chirp %d step %d:\n%s" % (chirp, step, "\n".join(errors)))
            if not over_seen:
                raise TestFailure("chirp %d: no stream went over its quota" % chirp)
            await env.apb.write_ok(DL_STATUS, DL_QUOTA)
            await env.clocks(3)
            if int(env.dut.irq_deadline.value):
                raise TestFailure("irq_deadline stays high after DL_STATUS.QUOTA is cleared")

        # counters restart at a chirp start
        await env.pulse("chirp_start")
        await env.clocks(2)
        for p in range(b.ports):
            for offset in (RD_BYTES, WR_BYTES):
                value = await env.apb.read_ok(port_reg(p, offset))
                if value:
                    raise TestFailure("port %d counter 0x%x reads %d after a chirp start" % (p, offset, value))

    await each_seed(dut, body)


@cocotb.test()
async def scrub_under_traffic(dut):
    """background scrub corrects a single-bit error while other rows take traffic; log, count and error interrupt"""

    async def body(env, index):
        b, rng, dut_ = env.build, env.rng, env.dut
        interval = 3
        await env.apb.write_ok(SCRUB_INTERVAL, interval)
        await env.apb.write_ok(ERR_IRQ_EN, ECC_SINGLE)
        part = index % b.parts
        n = 4 * (200 + rng.randrange(40)) + rng.randrange(4)
        addr = scratch(part, n)
        await env.wait_txn(env.ports[0].write(addr, [lane_image(rng)]))
        target = env.model.decode(0, addr)
        granule = rng.randrange(8)
        bit = rng.randrange(CODE_W)
        mem = find_sram(dut_, part, target.quad, granule // 2)
        clean = int(mem[target.row].value)
        mem[target.row].value = clean ^ (1 << (CODE_W * (granule % 2) + bit))

        # traffic on rows below 160, away from the flipped row
        start = env.cycle
        while env.cycle - start < 16 * b.sets * interval * 4 + 500:
            for p, port in enumerate(env.ports):
                area = scratch(p % b.parts, 128 * (p // b.parts))
                a, length, size, burst = random_burst(rng, area, 0x800)
                port.write(a, [lane_image(rng) for _ in range(length + 1)], length=length, size=size, burst=burst, txid=1)
                a, length, size, burst = random_burst(rng, area + 0x800, 0x800)
                port.read(a, length=length, size=size, burst=burst, txid=2)
            await env.drain()
            if await env.apb.read_ok(ERR_COUNT_ECC_SINGLE):
                break
        await env.drain()
        await env.clocks(4)
        errors = []
        count = await env.apb.read_ok(ERR_COUNT_ECC_SINGLE)
        status = await env.apb.read_ok(ERR_STATUS)
        logged = await env.apb.read_ok(ERR_ADDR_LO) | (await env.apb.read_ok(ERR_ADDR_HI)) << 32
        want_addr = SCRATCH_BASE + part * SCRATCH_WINDOW + 32 * n + 4 * granule
        if count != 1:
            errors.append("ERR_COUNT_ECC_SINGLE %d, expected 1" % count)
        if status != ECC_SINGLE:
            errors.append("ERR_STATUS 0x%x, expected 0x%x" % (status, ECC_SINGLE))
        if logged & ((1 << 40) - 1) != want_addr or logged >> 48 & 0x1F != 16 + part:
            errors.append("error log address 0x%x source %d, expected 0x%x source %d"
                          % (logged & ((1 << 40) - 1), logged >> 48 & 0x1F, want_addr, 16 + part))
        if int(mem[target.row].value) != clean:
            errors.append("scrub left the SRAM word 0x%x, expected 0x%x" % (int(mem[target.row].value), clean))
        if not int(dut_.irq_error.value):
            errors.append("irq_error low with ERR_STATUS.ECC_SINGLE enabled")
        await env.apb.write_ok(ECC_CTRL, 1)
        await env.clocks(2)
        if int(dut_.irq_error.value):
            errors.append("irq_error high with SINGLE_MASK set")
        await env.apb.write_ok(ECC_CTRL, 0)
        await env.apb.write_ok(ERR_STATUS, ECC_SINGLE)
        await env.clocks(2)
        if int(dut_.irq_error.value):
            errors.append("irq_error high after ERR_STATUS is cleared")
        await env.wait_txn(env.ports[1].read(addr))
        await env.drain()
        if errors:
            raise TestFailure("\n".join(errors))

    await each_seed(dut, body)


@cocotb.test()
async def reset_with_dram_in_flight(dut):
    """reset with dirty lines, misses and DRAM commands in flight, then accesses in the first cycle after reset"""

    async def body(env, index):
        b, rng = env.build, env.rng
        modes = Modes(env)
        for part in range(b.parts):
            await modes.part(part, cache_mode(8, 0x0F00, 0xF000))
        await modes.frame()
        base = 0x8000 * (index + 1)
        for j in range(12):
            await env.wait_txn(env.ports[0].write(dram_addr(b, j % 2, base + j, j % 4), [lane_image(rng)], cache=ALLOC))
        await dram_load(env, 3, 0, [base + 16 * (100 + j) for j in range(32)], 12, rng)
        for k in range(24):
            p = k % 3
            line = base + 16 * (20 + k) + rng.randrange(16)
            cache = rng.choice((ALLOC, ALLOC, NO_ALLOC))
            if rng.random() < 0.5:
                env.ports[p].write(dram_addr(b, k % 2, line, rng.randrange(4)), [lane_image(rng)], cache=cache, txid=k % 4)
            else:
                env.ports[p].read(dram_addr(b, k % 2, line, rng.randrange(4)), cache=cache, txid=k % 4)
        env.ports[2].write(scratch(1, 8), [lane_image(rng) for _ in range(8)], length=7)
        log_before = len(env.dram_monitor.log)
        await env.clocks(rng.randrange(30, 90))
        if len(env.dram_monitor.log) == log_before or not any(p.outstanding for p in env.ports):
            raise TestFailure("no DRAM command or transaction in flight at reset")
        env.assert_reset()
        await env.clocks(rng.randrange(1, 6))
        env.release_reset()

        # presented in the first cycle after reset; DRAM space is uncached again
        fresh = base + 16 * 200
        first = [env.ports[0].read(dram_addr(b, 0, fresh, 1), cache=ALLOC),
                 env.ports[1].write(scratch(0, 40), [lane_image(rng)]),
                 env.ports[2].write(dram_addr(b, 1, fresh + 1, 2), [lane_image(rng)], cache=ALLOC)]
        for txn in first:
            await env.wait_txn(txn, stall_limit=4 * b.rows + 4000)
        await env.wait_txn(env.ports[3].read(scratch(0, 40)))
        await env.wait_txn(env.ports[3].read(dram_addr(b, 1, fresh + 1, 2), cache=NO_ALLOC))
        await env.drain()
        status = await env.apb.read_ok(ERR_STATUS)
        if status:
            raise TestFailure("ERR_STATUS 0x%x after reset" % status)
        await env.clocks(1000)
        await env.check_dram_contents()
        await env.check_dram_model()

    await each_seed(dut, body)
