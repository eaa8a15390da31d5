import copy
from collections import deque

import cocotb

from glg_env import GlgEnv, TestFailure, WriteTxn, dram_line_addr
from glg_model import burst_beats, merge_bresp
from glg_model.params import SCRATCH_BASE, SCRATCH_WINDOW

ALLOC = 0b1111
REG_STATUS = 0x008
HANDOVER_BUSY = 16
PART = 0
# cycles the data of the write burst bound before the frame start is held back
W_HOLD = 300


def scratch(part, n):
    return SCRATCH_BASE + part * SCRATCH_WINDOW + 32 * n


def row_sector(build, way, set_index):
    """First scratchpad sector of row {way, set}."""
    return 4 * (way * build.sets + set_index)


def data_beats(env, count):
    return [env.rng.getrandbits(256) for _ in range(count)]


def write_held(env, port, addr, beats, late):
    """AW now, W beats later: the burst binds to the modes of its address handshake.

    A hand-over already over when the data comes is noted in late.
    """
    model = env.model
    length = len(beats) - 1
    resps = [model.write(port.index, b.addr, beats[k], b.lanes) for k, b in enumerate(burst_beats(addr, length, 5, 1))]
    txn = WriteTxn(port.index, 0, addr, length, 5, 1, 0b0011, 0, merge_bresp(resps), None)
    port.writes.setdefault(0, deque()).append(txn)
    port.outstanding += 1
    aw = port.aw._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst, aw.awcache, aw.awuser = 0, addr, length, 5, 1, 0b0011, 0
    port.aw.send_nowait(aw)

    def release():
        if not int(env.dut.u_mss.g_part[PART].u_partition.handover_busy.value):
            late.append("hand-over of partition %d ended before the data of a burst bound before it" % PART)
        for k, data in enumerate(beats):
            w = port.w._transaction_obj()
            w.wdata, w.wstrb, w.wlast = data, (1 << 32) - 1, int(k == length)
            port.w.send_nowait(w)

    return txn, release


async def handshakes_done(env):
    while not all(p.ar.idle() and p.aw.idle() for p in env.ports):
        await env.clocks(1)


async def handover_idle(env, limit=20000):
    start = env.cycle
    while (await env.apb.read_ok(REG_STATUS)) >> (HANDOVER_BUSY + PART) & 1:
        if env.cycle - start > limit:
            raise TestFailure("hand-over of partition %d still busy after %d cycles" % (PART, limit))
        await env.clocks(16)
    return env.cycle


async def frame(env):
    """Frame start applying the armed modes; the model walks the ways the hand-over walks.

    Handshakes from two cycles after the pulse use the new modes.
    """
    old = copy.copy(env.model.modes[PART])
    await env.frame_start(settle=0)
    env.model.begin_handover(PART, old, env.model.modes[PART])
    await env.clocks(2)


async def handover_drain(dut, seed):
    env = GlgEnv(dut, seed=seed)
    await env.start()
    env.monitor_lookups()
    await env.wait_init()
    b = env.build
    cpu, spw, spr = env.ports[2], env.ports[1], env.ports[3]
    await env.set_cache_mode(PART, 8, 0x0F00, 0xF000)
    await frame(env)
    await handover_idle(env)

    def line_addr(line, sector=0):
        return dram_line_addr(b, PART, line, sector)

    # dirty lines in the four cpu ways of sets 0 to 3, issued one at a time
    for j in range(4):
        for s in range(4):
            await env.wait_txn(cpu.write(line_addr(16 * j + s), data_beats(env, 4), length=3, cache=ALLOC))

    # scratchpad rows of every way below the split, sets 0 to 3
    for way in range(8):
        spw.write(scratch(PART, row_sector(b, way, 0)), data_beats(env, 16), length=15)
    await env.drain()

    env.set_backpressure(0.25, 0.25)
    spr.set_backpressure(0.1, 0.6)

    # ways 4 to 7 join the cpu class, and way 11 moves to the accelerator class
    await env.set_cache_mode(PART, 4, 0x07F0, 0xF800)

    # in flight at the frame start: a write burst to the joining way 7 whose data is held
    # back, reads of scratchpad rows, hits on dirty lines of the walked way and misses
    late = []
    held, release = write_held(env, spw, scratch(PART, row_sector(b, 7, 0)), data_beats(env, 16), late)
    # the held burst's rows are left alone, because a read racing it may see either data
    reads = [spr.read(scratch(PART, row_sector(b, way, first)), length=15)
             for way, first in ((7, 4), (6, 0), (5, 0), (4, 0), (2, 0), (0, 0))]
    hits = [cpu.read(line_addr(16 * j + s), length=3, cache=ALLOC) for j in (0, 2) for s in range(4)]
    misses = [cpu.read(line_addr(16 * j + s + 4), cache=ALLOC) for j in range(2) for s in range(4)]
    await handshakes_done(env)
    frame_cycle = env.cycle
    await frame(env)

    # fills after the frame start, first into ways 8 to 10, later into the joining ways
    fresh = []
    for j in range(4, 10):
        for s in range(4):
            line = 16 * j + s
            fresh.append(line)
            cpu.write(line_addr(line), data_beats(env, 4), length=3, cache=ALLOC)
            await env.clocks(env.rng.randrange(4, 24))
        if env.cycle - frame_cycle > W_HOLD and release is not None:
            release()
            release = None
    if release is not None:
        while env.cycle < frame_cycle + W_HOLD:
            await env.clocks(1)
        release()
    await env.wait_txn(held)
    for txn in reads + hits + misses:
        await env.wait_txn(txn)
    await env.drain()
    end = await handover_idle(env)
    dut._log.info("frame start at cycle %d, held data released after %d cycles, hand-over idle by cycle %d",
                  frame_cycle, W_HOLD, end)

    # fills into the joining ways, then every line read back
    for j in range(10, 14):
        for s in range(4):
            line = 16 * j + s
            fresh.append(line)
            cpu.write(line_addr(line), data_beats(env, 4), length=3, cache=ALLOC)
    await env.drain()
    for line in fresh:
        cpu.read(line_addr(line), length=3, cache=ALLOC)
    for way in range(4):
        spr.read(scratch(PART, row_sector(b, way, 0)), length=15)
    await env.drain()

    # every way leaves the cache, so every dirty sector reaches DRAM
    await env.set_cache_mode(PART, 16, 0, 0)
    await frame(env)
    await handover_idle(env)
    env.model.end_handover(PART)
    await env.clocks(1000)
    await env.check_dram_contents()
    await env.check_dram_model()
    env.errors += late
    env.check()
    await env.check_lookups()


@cocotb.test()
async def handover_drain_seed1(dut):
    """write burst and reads bound before a frame start that shrinks the split, seed 1"""
    await handover_drain(dut, 1)


@cocotb.test()
async def handover_drain_seed2(dut):
    """write burst and reads bound before a frame start that shrinks the split, seed 2"""
    await handover_drain(dut, 2)


@cocotb.test()
async def handover_drain_seed3(dut):
    """write burst and reads bound before a frame start that shrinks the split, seed 3"""
    await handover_drain(dut, 3)
