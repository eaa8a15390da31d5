import random

import cocotb
from cocotb.triggers import RisingEdge

from glg_env import TestFailure, part_line, part_line_addr, part_line_split
from glg_model.model import burst_beats, read_bytes, write_bytes
from glg_model.params import SCRATCH_BASE, SCRATCH_WINDOW
from mode_steps import ECC_CTRL, ERR_IRQ_EN, ERR_STATUS, SCRUB_INTERVAL, SEEDS, cache_modes, dram_load, restart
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
    """One CPU port's accesses, one at a time, to lines of partition 0 in a set of each slice.

    Returns the port's sequence in its own request order: for each request its kind, line and
    sector, the sector fetched for it and the line it evicted with the sectors written back, the
    fills and write-backs as seen at the DRAM pins. The fills of a channel come in the order of its
    requests, so the k-th CPU fill on a channel belongs to the k-th request the model has fetch
    on it. Every evicted line is never used again, so a write-back names the line, and the model
    names the request whose lookup evicted it. With disjoint masks the sequence must equal the
    model's prediction. With shared ways the model cannot know the order of CPU and accelerator
    lookups, so only the responses are checked, and the second value returned, the CPU fills of
    each channel in order and every write-back, comes from the pins alone.
    """
    b, model = env.build, env.model
    disjoint = not acc_mask & 0x0F00
    await cache_modes(env, acc=acc_mask, accel=0b1100)
    rng = random.Random(seed)
    sets = (3, b.slice_sets + 9 % b.slice_sets)
    live = cpu_lines(env, base, sets)
    fresh = [base + 16 * (20 + j) for j in range(400)]
    mine = set()
    requests = []
    log_start = len(env.dram_monitor.log)
    done = []

    async def accelerators():
        acc_lines = [base + 16 * (600 + j) + s for j in range(10) for s in sets]
        other = [base + 16 * (700 + j) + s for j in range(10) for s in sets]
        reads, writes, pacing = (env.stream_rng("accelerators", name) for name in ("reads", "writes", "pacing"))
        read_count = write_count = 0
        while not done:
            if env.ports[2].outstanding < 6:
                env.ports[2].read(part_line_addr(b, 0, reads.choice(acc_lines), reads.randrange(4)), cache=ALLOC,
                                  txid=read_count % 4)
                read_count += 1
            if env.ports[3].outstanding < 4:
                env.ports[3].write(part_line_addr(b, 0, writes.choice(other), writes.randrange(4)),
                                   [lane_image(writes)], cache=NO_ALLOC, txid=write_count % 4)
                write_count += 1
            await env.clocks(pacing.randrange(1, 4))

    if accel_traffic:
        cocotb.start_soon(accelerators())
    for _ in range(160):
        s = rng.choice(sets)
        line = rng.choice(live[s])
        sector = rng.randrange(4)
        mine.add(part_line_split(b, line))
        port = env.ports[0]
        write = rng.random() < 0.5
        if write:
            txn = port.write(part_line_addr(b, 0, line, sector), [rng.getrandbits(256)], cache=ALLOC)
        else:
            txn = port.read(part_line_addr(b, 0, line, sector), cache=ALLOC)
        lookup = model.lookups[-1]
        victim = None if lookup.evicted_line is None else part_line(b, lookup.slice, lookup.evicted_line)
        requests.append((lookup, "WR" if write else "RD", line, sector, victim))
        # an evicted line is never used again, so no fill can be answered from a queued write-back
        if victim is not None:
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

    # fills matched to requests per channel in request order, write-backs by the line they name
    seen = [(chan, cmd, dsec) for _, chan, cmd, dsec in env.dram_monitor.log[log_start:] if (chan, dsec >> 2) in mine]
    write_backs = sorted((part_line(b, chan, dsec >> 2) - base, dsec & 3) for chan, cmd, dsec in seen if cmd == "WR")
    fills = {}
    for chan, cmd, dsec in seen:
        if cmd == "RD":
            fills.setdefault(chan, []).append(dsec)
    pins = ({chan: [(part_line(b, chan, d >> 2) - base, d & 3) for d in dsecs] for chan, dsecs in fills.items()},
            write_backs)
    evicted_by = {victim: k for k, (_, _, _, _, victim) in enumerate(requests) if victim is not None}
    written = {}
    errors = []
    for chan, cmd, dsec in seen:
        if cmd != "WR":
            continue
        line = part_line(b, chan, dsec >> 2)
        if line not in evicted_by:
            errors.append("write-back of sector %d of line 0x%x, which no request evicted" % (dsec & 3, line - base))
            continue
        written.setdefault(evicted_by[line], []).append(dsec & 3)
    sequence, predicted = [], []
    for k, (lookup, kind, line, sector, victim) in enumerate(requests):
        fill = None
        if lookup.fetch and fills.get(lookup.chan):
            fill = fills[lookup.chan].pop(0) & 3
        elif lookup.fetch:
            errors.append("request %d (%s line 0x%x sector %d) has no fill at the pins" % (k, kind, line - base, sector))
        victim_rel = None if victim is None else victim - base
        sequence.append((kind, line - base, sector, fill, victim_rel, sorted(written.get(k, []))))
        predicted.append((kind, line - base, sector, lookup.dsec & 3 if lookup.fetch else None, victim_rel,
                          sorted(d & 3 for d in lookup.writebacks)))
    for chan, left in fills.items():
        if left:
            errors.append("channel %d fetched CPU sectors no request asked for: %s" % (chan, [hex(d) for d in left]))
    if disjoint:
        errors += ["request %d: seen %s, predicted %s" % (k, got, want)
                   for k, (got, want) in enumerate(zip(sequence, predicted)) if got != want]
        if errors:
            raise TestFailure("CPU port at the DRAM pins differs from the model in its request order:\n%s"
                              % "\n".join(errors[:20]))
    if not {lookup.slice for lookup, _, _, _, _ in requests} == {0, 1}:
        raise TestFailure("the CPU sequence did not use both slices")
    return sequence, pins


@cocotb.test()
async def cpu_isolation(dut):
    """fixed disjoint masks: one CPU port's sequence over both slices, each request with the fill and eviction it
    caused, is the same with and without accelerator traffic"""
    env = None
    for index, seed in enumerate(SEEDS):
        runs = []
        for accel_traffic in (False, True):
            if env is None:
                env = await started(dut, seed)
            else:
                await restart(env, seed)
            base = 0x4000 * (2 * index + accel_traffic + 1)
            runs.append((await isolation_run(env, base, accel_traffic, 1000 + seed))[0])
        if runs[0] != runs[1]:
            first = next(k for k, (alone, shared) in enumerate(zip(*runs)) if alone != shared)
            raise TestFailure("seed %d: the CPU sequence changes with accelerator traffic from request %d:\nalone %s\n"
                              "shared %s" % (seed, first, runs[0][first:first + 4], runs[1][first:first + 4]))
        if not any(written for *_, written in runs[0]):
            raise TestFailure("seed %d: the CPU sequence evicted no dirty line" % seed)

    # control: with ways shared between the classes the same comparison must see a difference
    await restart(env, SEEDS[0])
    _, shared = await isolation_run(env, 0x4000 * 8, True, 1000 + SEEDS[0], acc_mask=0xFF00)
    await restart(env, SEEDS[0])
    _, alone = await isolation_run(env, 0x4000 * 9, False, 1000 + SEEDS[0], acc_mask=0xFF00)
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
        await cache_modes(env)
        base = 0x8000 * (index + 1)
        for j in range(12):
            await env.wait_txn(env.ports[0].write(dram_addr(b, j % b.chans, base + j, j % 4), [lane_image(rng)],
                                                  cache=ALLOC))
        await dram_load(env, 3, 0, [base + 16 * (100 + j) for j in range(32)], 12, rng)
        for k in range(24):
            p = k % 3
            line = base + 16 * (20 + k) + rng.randrange(16)
            cache = rng.choice((ALLOC, ALLOC, NO_ALLOC))
            if rng.random() < 0.5:
                env.ports[p].write(dram_addr(b, k % b.chans, line, rng.randrange(4)), [lane_image(rng)], cache=cache,
                                   txid=k % 4)
            else:
                env.ports[p].read(dram_addr(b, k % b.chans, line, rng.randrange(4)), cache=cache, txid=k % 4)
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
