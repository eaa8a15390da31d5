import random
from collections import Counter, deque
from dataclasses import replace

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan_stim import (ALLOC, ERR_ADDR_HI, ERR_ADDR_LO, ERR_COUNT_DRAM_ERR, ERR_DRAM, ERR_IRQ_EN, ERR_STATUS,
                       HANDOVER_IRQ_EN, NO_ALLOC, PinWatch, chan_addr, chunk_chan, flush_caches, handover_idle,
                       per_chan, slice_unit)
from glg_env import ReadTxn, TestFailure, WriteTxn
from glg_model import CubeLayout
from glg_model.addrmap import SLVERR
from glg_model.dram import dram_pins
from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE, SLICES
from glg_model.regs import CHAN_RESET_WORDS, CHAN_SOURCE, chan_reg
from mode_steps import (ARM, HANDOVER_BUSY_BIT, HANDOVER_STATUS, SCRUB_INTERVAL, SPLIT, STATUS, WAY_MASK, Modes,
                        access, cache_mode, cache_modes, check_quiet, handover_done, part_reg, restart)
from test_random import ModeControl, Traffic, chirps, finish
from test_top import finish_dram, lane_image, scratch, started

FIXED = 0
CPU, ACC = 0x0F00, 0xF000
ACTIVE = 0x400


def row_sector(build, way, set_index, quad=0):
    """Scratchpad sector of row {way, set} in a quadrant."""
    row = way * build.sets + set_index
    return 4 * row + (quad ^ (row & 3))


async def cached(dut, seed, backpressure=True, **kwargs):
    env = await started(dut, seed, backpressure=backpressure)
    env.monitor_lookups()
    modes = await cache_modes(env, **kwargs)
    await handover_idle(env)
    return env, modes


def dram_reads(env, port, chan, lines, count, rng, txid=0):
    """Non-allocating reads of lines never cached, to keep a channel's read queue busy."""
    p = env.ports[port]
    return [p.read(chan_addr(env.build, chan, rng.choice(lines), rng.randrange(4)), cache=NO_ALLOC, txid=txid + k % 4)
            for k in range(count)]


async def fill_dirty(env, port, chan, base, sets, lines_per_set, whole=False):
    """Allocating writes one at a time, so the model sees them in lookup order: one sector of each
    line, or every sector when whole."""
    rng = env.rng
    for s in sets:
        for j in range(lines_per_set):
            line = base + env.build.slice_sets * j + s
            if whole:
                txn = env.ports[port].write(chan_addr(env.build, chan, line), [lane_image(rng) for _ in range(4)],
                                            cache=ALLOC)
            else:
                txn = env.ports[port].write(chan_addr(env.build, chan, line, rng.randrange(4)), [lane_image(rng)],
                                            cache=ALLOC)
            await env.wait_txn(txn)


async def room(env, port, limit, stall=4000):
    """Wait until a port has fewer than limit transactions outstanding."""
    progress, since = env.progress, env.cycle
    while port.outstanding >= limit:
        await RisingEdge(env.dut.clk)
        if env.progress != progress:
            progress, since = env.progress, env.cycle
        elif env.cycle - since > stall:
            raise TestFailure("port %d: nothing completed for %d cycles with %d outstanding"
                              % (port.index, stall, port.outstanding))


async def finish_flushed(env, errors=()):
    """Fail on the errors given, or flush every cache and check responses, traffic and contents."""
    if errors:
        raise TestFailure("\n".join(errors))
    await flush_caches(env)
    await finish_dram(env)


async def finish_lookups(env):
    """The untimed model counts at issue, so DRAM traffic is checked by the lookup monitor alone."""
    await flush_caches(env)
    await check_quiet(env)


# chunk crossing

def crossing_chunks(build, count=64):
    """Chunks x whose successor is the other slice of the same partition and whose second
    successor lies in another partition."""
    found = []
    for x in range(count):
        first, second, third = (chunk_chan(build, x + j) for j in range(3))
        if first // SLICES == second // SLICES and first != second and third // SLICES != first // SLICES:
            found.append(x)
    return found


@cocotb.test()
async def chunk_crossing_burst(dut):
    """bursts of one ID over a 2 KiB chunk boundary from one slice to the other and on into the other partition, reads and writes, allocating and not"""
    env, _ = await cached(dut, 201)
    b, rng, model, port = env.build, env.rng, env.model, env.ports[0]
    chunks = crossing_chunks(b)
    picks = [[x for x in chunks if chunk_chan(b, x) % SLICES == s][0] for s in range(SLICES)]
    if len(picks) != 2:
        raise TestFailure("no crossing from each slice among chunks %s" % chunks)
    bad = 1 << b.dram_linear_log2
    txid = 6
    beats_checked = 0

    for x in picks + [rng.choice(chunks) for _ in range(2)]:
        lead, tail = rng.randrange(1, 9), rng.randrange(1, 9)
        start = (x + 1) * 2048 - 32 * lead
        count = lead + 64 + tail
        chans = [model.decode(0, start + 32 * k).chan for k in range(count)]
        want = [chunk_chan(b, x)] * lead + [chunk_chan(b, x + 1)] * 64 + [chunk_chan(b, x + 2)] * tail
        if chans != want:
            raise TestFailure("burst at 0x%x decodes to channels %s, the stimulus wants %s" % (start, chans, want))

        # writes of one id, each followed by a DECERR write, so that a B out of order shows
        skip = rng.randrange(1, 4)
        port.write(start, [lane_image(rng) for _ in range(count)], cache=ALLOC, txid=txid)
        port.write(bad, [lane_image(rng)], txid=txid)
        port.write(start + 32 * skip, [lane_image(rng) for _ in range(count - skip - 1)], cache=NO_ALLOC, txid=txid)
        port.write(bad, [lane_image(rng)], txid=txid)
        narrow = (x + 1) * 2048 - 48
        port.write(narrow, [lane_image(rng) for _ in range(132)], size=4, cache=rng.choice((ALLOC, NO_ALLOC)),
                   txid=txid)
        await env.drain()

        # reads of the same id, with a DECERR read between them
        reads = [port.read(start, length=count - 1, cache=ALLOC, txid=txid),
                 port.read(bad, txid=txid),
                 port.read(start + 32, length=count - 3, cache=NO_ALLOC, txid=txid),
                 port.read(start - 64, length=count + 3, cache=ALLOC, txid=txid),
                 port.read(narrow, length=131, size=4, cache=NO_ALLOC, txid=txid)]
        await env.drain()
        beats_checked += sum(len(t.beats) for t in reads)
        env.dut._log.info("chunk 0x%x: channels %d, %d and %d, %d beats before the first boundary and %d after "
                          "the second", x, want[0], want[lead], want[-1], lead, tail)

    reads, writes = per_chan(env)
    env.dut._log.info("make -C dv/top, chunk_crossing_burst: %d read beats checked, DRAM reads per channel %s, "
                      "writes %s", beats_checked, reads, writes)
    await finish_flushed(env)


# random traffic over both slices

class SliceTraffic(Traffic):
    """The random traffic of the top-level suite, weighted towards DRAM space so that both slices
    of every partition take lookups, fills and write-backs."""

    def __init__(self, env, rng, compress=None, raw=False):
        super().__init__(env, rng, compress, raw)
        covered = set()
        for part, cube in enumerate(self.cubes):
            if cube.compress:
                covered |= {env.model.decode(0, cube.dram_linear(*coords)).chan for coords in self.dram_coords[part]}
        self.block_chans = sorted(covered)

    def hot_address(self, rng, window=None):
        window = window or rng.choices(("scratch", "sram_cube", "dram", "dram_cube", "bad"), (15, 10, 45, 25, 5))[0]
        return super().hot_address(rng, window)


@cocotb.test()
async def random_both_slices(dut):
    """random traffic with both slices of every partition busy, both DRAM cubes compressed and read raw through DRAM linear, DRAM contents and write counts of every channel checked"""
    env = await started(dut, 211, backpressure=False)
    rng = env.rng
    for port in env.ports:
        port.set_backpressure(rng.choice((0.0, 0.1, 0.3)), rng.choice((0.0, 0.2, 0.5)))
    env.monitor_lookups()
    watch = PinWatch(env)
    traffic = SliceTraffic(env, rng, compress={0: 4, 1: 8}, raw=True)
    traffic.refocus()
    control = ModeControl(env, traffic)
    await env.apb.write_ok(SCRUB_INTERVAL, rng.choice((8, 24, 64)))
    await control.change({part: (8, CPU, ACC, None) for part in range(env.build.parts)}, classes=0b1100, cubes=True)
    if traffic.block_chans != list(range(env.build.chans)):
        raise TestFailure("compressed blocks of the stimulus reach channels %s only" % traffic.block_chans)

    stop = [False]
    cocotb.start_soon(chirps(env, env.stream_rng("chirps"), stop))
    for _ in range(8):
        await traffic.run(100)
        await traffic.settle()
    stop[0] = True
    await finish(env, traffic, control)

    b = env.build
    reads, writes = per_chan(env)
    lookups = Counter(chan for _, chan, _, _ in env.lookup_monitor.trace)
    env.dut._log.info("make -C dv/top, random_both_slices: lookups per channel %s, DRAM reads %s, writes %s, "
                      "cycles with both channels of a partition commanding %s",
                      [lookups[c] for c in range(b.chans)], reads, writes, watch.both_busy)
    idle = [c for c in range(b.chans) if not (lookups[c] and reads[c] and writes[c])]
    if idle:
        raise TestFailure("channels %s lack lookups, DRAM reads or DRAM writes" % idle)
    if not all(watch.both_busy):
        raise TestFailure("a partition never had both channels busy in one cycle: %s" % watch.both_busy)


# hand-over across both slices

def bank_lines(rows, bank, low):
    """Channel-local lines of one DRAM bank, one in each row, with line bits [3:0] = low. Reads of
    them take the bank one row at a time, one every tRC."""
    lines = []
    for row in rows:
        fold, rest = 0, row
        while rest:
            fold ^= rest & 15
            rest >>= 4
        line = row << 8 | ((bank & 3) << 2 ^ bank >> 2 ^ fold) << 4 | low
        if dram_pins(4 * line)[:2] != (row, bank):
            raise TestFailure("line 0x%x is not in bank %d of row %d" % (line, bank, row))
        lines.append(line)
    return lines


async def behind_bank(env, port, chan, count, bank, misses, miss_port=1):
    """Non-allocating reads of count rows of one bank, then the misses (address, write) to other
    rows of that bank, which therefore wait about (count + position) x tRC cycles."""
    rows = range(64, 64 + count)
    for k, line in enumerate(bank_lines(rows, bank, 3)):
        env.ports[port].read(chan_addr(env.build, chan, line), cache=NO_ALLOC, txid=k % 4)
    await env.requests_accepted([env.ports[port]])
    await env.clocks(4)
    txns = []
    for j, (addr, write) in enumerate(misses):
        txns.append(access(env, miss_port, addr, write=bool(write), txid=j % 4))
    return txns


async def dirty_and_missing(env, base, heavy, load_ports=(2, 3)):
    """Partition 0 at split 8 with dirty lines in the CPU ways of both slices and allocating misses
    of both slices in flight, each held behind reads of other rows of its DRAM bank. Slice `heavy`
    has a dirty line in every set and a much longer wait, so its walk ends well after the other's.
    The caller arms the new modes first, so that the frame start follows at once. Returns the misses."""
    b, rng = env.build, env.rng
    light = 1 - heavy
    await fill_dirty(env, 0, light, base, (1, 6), 4)
    await fill_dirty(env, 0, heavy, base, range(b.slice_sets), 4, whole=True)

    misses = []
    for chan, port, queued, count in ((light, load_ports[0], 3, 2), (heavy, load_ports[1], 12, 8)):
        lines = bank_lines(range(200, 200 + count), 5, 0)
        # the misses take sets 0 to 7 of the slice in line bits [2:0]
        wanted = [(chan_addr(b, chan, line + j % b.slice_sets, rng.randrange(4)), j % 2)
                  for j, line in enumerate(lines)]
        misses += await behind_bank(env, port, chan, queued, 5, wanted)
    await env.requests_accepted(env.ports[1:])
    await env.clocks(2)
    waiting = {env.model.decode(0, t.addr).chan for t in misses if not t.done.is_set()}
    if waiting != {0, 1}:
        raise TestFailure("misses still in flight in channels %s only before the frame start" % sorted(waiting))
    return misses


async def handovers_over(env):
    """HANDOVER_BUSY clear at two reads 64 cycles apart, so that a walk that follows another
    after its one clear cycle is not missed."""
    await handover_idle(env)
    await env.clocks(64)
    await handover_idle(env)


def written_since(model, before):
    return Counter({key: n for key, n in (model.dram_writes - before).items() if n})


def pin_writes(env, start, chans):
    return Counter((chan, dsec) for cycle, chan, cmd, dsec in env.dram_monitor.log
                   if cycle >= start and cmd == "WR" and chan in chans)


async def walk_frame(env, modes):
    """A frame start; returns its cycle and the dirty sectors that the model's walks write back."""
    before = Counter(env.model.dram_writes)
    frame_cycle = await modes.frame()
    return frame_cycle, written_since(env.model, before)


async def not_written_once(env, start, walked):
    """Walked sectors, with their counts, not written exactly once at the pins of channels 0 and 1
    from start to 1,000 cycles from now."""
    await env.clocks(1000)
    seen = pin_writes(env, start, (0, 1))
    return [(key, seen[key]) for key in walked if seen[key] != 1]


async def handovers_ended(env):
    await handovers_over(env)
    env.model.end_handover(0)


def begin_split(model, split):
    """The model's hand-over of partition 0 to a new split, with its other modes kept."""
    old = model.modes[0]
    model.begin_handover(0, old, replace(old, split=split))


async def arm_split(env, split, masks=None):
    """The split of partition 0, and its way masks (cpu, acc) when given, written and armed in as few
    register writes as possible."""
    cpu, acc = masks or (CPU, ACC)
    await env.apb.write_ok(part_reg(0, SPLIT), split)
    if masks:
        await env.apb.write_ok(part_reg(0, WAY_MASK), cpu | acc << 16)
    await env.apb.write_ok(ARM, 1)
    env.lookup_monitor.arm(0, split, cpu, acc)


@cocotb.test()
async def handover_both_slices(dut):
    """a split change with dirty lines and misses in flight in both slices: each dirty sector written back once on its channel, leaving rows refused, HANDOVER_BUSY and the interrupt only after both walks"""
    env, modes = await cached(dut, 221)
    b, rng = env.build, env.rng
    watch = PinWatch(env)
    await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
    await env.apb.write_ok(HANDOVER_IRQ_EN, 1)

    await modes.part(0, cache_mode(10, CPU, ACC))
    misses = await dirty_and_missing(env, 2048, heavy=1)
    frame_cycle, walked = await walk_frame(env, modes)
    if {chan for chan, _ in walked} != {0, 1}:
        raise TestFailure("the model walks dirty sectors of channels %s only" % sorted({c for c, _ in walked}))

    # leaving rows refused until both walks have ended, and no allocation in a walked way by the
    # slice whose walk ended first
    probes = [env.ports[2].read(scratch(0, row_sector(b, way, rng.randrange(b.sets)))) for way in (8, 9)]
    late_probe = None
    fresh = list(range(4096, 4096 + 4 * b.slice_sets, b.slice_sets + 1))
    allocated = record_lookups(env, lambda r: r.chan in (0, 1) and r.dsec >> 2 in fresh)
    steps = 2 * b.slice_sets
    while True:
        ends, taken = watch.walk_ends(0, frame_cycle, steps)
        if ends[0] is not None and ends[1] is not None:
            break
        if late_probe is None and any(e is not None for e in ends):
            late_probe = env.ports[2].read(scratch(0, row_sector(b, 8 + rng.randrange(2), rng.randrange(b.sets))))
            late_probe.expected = [(beat, None) for beat, _ in late_probe.expected]
            late_probe.issue_cycle = env.cycle
            first = ends.index(next(e for e in ends if e is not None))
            for line in fresh:
                env.ports[0].write(chan_addr(b, first, line, rng.randrange(4)), [lane_image(rng)], cache=ALLOC)
            for set_index in (3, b.slice_sets + 3):
                env.ports[2].write(scratch(0, row_sector(b, 9, set_index, 2)), [lane_image(rng)])
        if env.cycle - frame_cycle > 40000:
            raise TestFailure("walks of partition 0 not both done 40,000 cycles after the frame start: ends %s" % ends)
        await RisingEdge(dut.clk)
    for txn in misses + probes:
        await env.wait_txn(txn)
    await handover_done(env, 0)
    end = watch.handover_end(0, frame_cycle)
    irq = watch.first_irq(frame_cycle)

    # the leaving rows of both slices' sets hold what the ports write there after the end
    for way in (8, 9):
        for set_index in (2, b.slice_sets + 2):
            n = row_sector(b, way, set_index, 1)
            await env.wait_txn(env.ports[2].write(scratch(0, n), [lane_image(rng)]))
            await env.wait_txn(env.ports[3].read(scratch(0, n)))
    env.dut._log.info("make -C dv/top, handover_both_slices: frame start in cycle %d, walk of slice 0 ends in "
                      "cycle %d, slice 1 in cycle %d, HANDOVER_BUSY clear from cycle %s, irq_error from cycle %s, "
                      "%d dirty sectors walked (%s per channel)", frame_cycle, ends[0], ends[1], end, irq, len(walked),
                      [sum(n for (c, _), n in walked.items() if c == chan) for chan in range(SLICES)])

    errors = []
    ends, taken = watch.walk_ends(0, frame_cycle, steps)
    if taken != [steps] * SLICES:
        errors.append("walk steps per slice %s, %d expected in each" % (taken, steps))
    if end is None or end < max(ends):
        errors.append("HANDOVER_BUSY clear from cycle %s, before both walks ended (%s)" % (end, ends))
    if irq is None or end is None or irq < end:
        errors.append("irq_error from cycle %s, HANDOVER_BUSY clear from cycle %s" % (irq, end))
    if late_probe is not None:
        await env.wait_txn(late_probe)
        resp = late_probe.beats[0][1]
        if resp != SLVERR and end is not None and end > late_probe.issue_cycle + 20:
            errors.append("a leaving row answered %d in cycle %d while a walk still ran until cycle %d"
                          % (resp, late_probe.issue_cycle, end))
    for txn in probes:
        if any(data for data, _, _ in txn.beats):
            errors.append("refused scratchpad read at 0x%x returned data" % txn.addr)
    if len(allocated) != len(fresh) or any(r.way in (8, 9) for _, r in allocated):
        shown = [(hex(r.dsec), r.outcome, r.way) for _, r in allocated]
        errors.append("allocations after the first walk ended: %s" % shown)

    # every walked dirty sector written exactly once at its channel's pins
    wrong = await not_written_once(env, frame_cycle, walked)
    if wrong:
        shown = ["channel %d sector 0x%x %d times" % (c, d, n) for (c, d), n in wrong[:8]]
        errors.append("walked sectors not written once at the pins: %s" % shown)
    await finish_flushed(env, errors)


@cocotb.test()
async def frame_start_one_walk_done(dut):
    """a frame start when one slice's walk has ended and the other's has not: the split kept back with SPLIT_DEFERRED, the masks applied, and the kept split applied by the next frame start"""
    env, modes = await cached(dut, 231)
    b, model = env.build, env.model
    watch = PinWatch(env)
    await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)

    await modes.part(0, cache_mode(10, CPU, ACC))
    misses = await dirty_and_missing(env, 4096, heavy=0)
    frame_cycle = await modes.frame()

    # armed during the walk: split 12, and way 12 moved to the cpu class
    cpu, acc = CPU | 0x1000, ACC & ~0x1000
    await arm_split(env, 12, (cpu, acc))
    steps = 2 * b.slice_sets
    await watch.one_walk_done(frame_cycle, steps)
    pin, met = await watch.frame_start_in_handover()
    model.apply_mode(0, replace(model.modes[0], split=10, cpu_mask=cpu, acc_mask=acc))
    for txn in misses:
        await env.wait_txn(txn)
    await handovers_ended(env)
    ends, _ = watch.walk_ends(0, frame_cycle, steps)
    end = watch.handover_end(0, frame_cycle)
    status = await env.apb.read_ok(HANDOVER_STATUS)
    await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
    split = await env.apb.read_ok(part_reg(0, SPLIT) + ACTIVE)
    masks = await env.apb.read_ok(part_reg(0, WAY_MASK) + ACTIVE)
    env.dut._log.info("make -C dv/top, frame_start_one_walk_done: walks from cycle %d, slice 1 done in cycle %d, "
                      "second frame start in cycle %d, slice 0 done in cycle %s, HANDOVER_BUSY first clear in cycle "
                      "%s; HANDOVER_STATUS 0x%x, active SPLIT %d, WAY_MASK 0x%08x",
                      frame_cycle, ends[1], pin, ends[0], end, status, split, masks)
    errors = []
    if not met:
        errors.append("HANDOVER_BUSY clear in the cycle after the second frame start (cycle %d)" % pin)
    if end is None or ends[0] is None or end < ends[0]:
        errors.append("HANDOVER_BUSY first clear in cycle %s, slice 0 walked until cycle %s" % (end, ends[0]))
    if not status >> 8 & 1:
        errors.append("SPLIT_DEFERRED clear after a frame start during the walk of slice 0 (HANDOVER_STATUS 0x%x)"
                      % status)
    if split != 10:
        errors.append("active SPLIT %d after the frame start during the walk, 10 expected" % split)
    if masks != cpu | acc << 16:
        errors.append("active WAY_MASK 0x%08x after the frame start during the walk, 0x%08x expected"
                      % (masks, cpu | acc << 16))
    if errors:
        raise TestFailure("\n".join(errors))

    # the walk of the new masks begins in both slices in one cycle
    second_walk = [[cycle for cycle in watch.steps[s] if cycle > frame_cycle][steps:steps + 1] for s in range(SLICES)]
    if not second_walk[0] or second_walk[0] != second_walk[1]:
        raise TestFailure("first steps of the walk of the new masks in cycles %s" % second_walk)

    # the kept split goes in at the next frame start, armed or not
    second = await env.pulse("frame_start")
    begin_split(model, 12)
    await handover_done(env, 0)
    await handovers_over(env)
    status = await env.apb.read_ok(HANDOVER_STATUS)
    split = await env.apb.read_ok(part_reg(0, SPLIT) + ACTIVE)
    env.dut._log.info("make -C dv/top, frame_start_one_walk_done: frame start in cycle %d applies split %d, "
                      "HANDOVER_STATUS 0x%x", second[0], split, status)
    if split != 12 or status >> 8 & 1:
        raise TestFailure("active SPLIT %d and HANDOVER_STATUS 0x%x after the next frame start, split 12 without "
                          "SPLIT_DEFERRED expected" % (split, status))
    await frame_start_at_end(env, modes, watch)
    await finish_flushed(env)


async def frame_start_at_end(env, modes, watch):
    """Frame starts whose next cycle is one cycle before and after the end of a hand-over of both
    slices. A walk of empty ways ends in the same cycle after the same frame start, so it is
    measured once and the second pulse placed by its length."""
    model = env.model

    async def settle(split):
        await modes.part(0, cache_mode(split, CPU, ACC))
        await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
        await modes.frame()
        await handovers_ended(env)

    await settle(8)
    await modes.part(0, cache_mode(10, CPU, ACC))
    start = await modes.frame()
    await handovers_ended(env)
    length = watch.handover_end(0, start) - start
    await settle(8)
    for offset in (-1, 1):
        await modes.part(0, cache_mode(10, CPU, ACC))
        await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
        start = await modes.frame()
        await arm_split(env, 12)
        target = start + length - 1 + offset
        if env.cycle >= target - 1:
            raise TestFailure("walk of %d cycles too short to arm the second frame start" % length)
        while env.cycle < target - 1:
            await RisingEdge(env.dut.clk)
        _, met = await watch.frame_start_in_handover()
        if not met:
            begin_split(model, 12)
        await handovers_ended(env)
        status = await env.apb.read_ok(HANDOVER_STATUS)
        split = await env.apb.read_ok(part_reg(0, SPLIT) + ACTIVE)
        env.dut._log.info("make -C dv/top, frame_start_one_walk_done: walk of %d cycles, second frame start with its "
                          "next cycle %d from the end: HANDOVER_STATUS 0x%x, active SPLIT %d", length, offset, status,
                          split)
        if met != (offset < 0) or status >> 8 & 1 != met or split != (10 if met else 12):
            raise TestFailure("second frame start %d cycles from the end of the walk: HANDOVER_BUSY %d in its next "
                              "cycle, HANDOVER_STATUS 0x%x, active SPLIT %d" % (offset, met, status, split))
        if met:
            await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
            await env.pulse("frame_start")
            begin_split(model, 12)
            await handovers_ended(env)
        await settle(8)


@cocotb.test()
async def handover_queued_fill(dut):
    """a fill of a walked way held in its quadrant's cache queue by owned bank cycles at a frame start: HANDOVER_BUSY until the fill is written, and a scratchpad write to its row after the end survives"""
    env = await started(dut, 331)
    env.monitor_lookups()
    b, rng, model = env.build, env.rng, env.model
    watch = PinWatch(env)

    # entry 0 gives every rotating slot to a port the build does not have, so no best-effort access
    # reaches a quadrant for 200 of every 400 cycles from 16 cycles after each chirp or frame start
    held = sum((0x80 | 0xF) << (8 * v) for v in range(4))
    modes = Modes(env)
    await modes.part(0, cache_mode(8, CPU, ACC), table=(2, 200, [held, 0]))
    await modes.frame()
    await handover_idle(env)
    line, sector = 5 * b.slice_sets + 6, 1
    addr = chan_addr(b, 0, line, sector)
    filled = lane_image(rng)
    await env.wait_txn(env.ports[0].write(addr, [filled], cache=NO_ALLOC))
    await env.clocks(200)

    # a read miss whose data returns while the quadrants are held, then a split that takes its way
    chirp, _ = await env.pulse("chirp_start")
    await env.clocks(20)
    miss = env.ports[0].read(addr, cache=ALLOC)
    way = model.lookups[-1].way
    split = way // 2 * 2 + 2
    await arm_split(env, split)
    await env.wait_txn(miss)
    answered = env.cycle
    if answered > chirp + 150:
        raise TestFailure("the read miss was answered in cycle %d, too late in the held window from cycle %d"
                          % (answered, chirp + 16))
    await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
    frame, _ = await env.pulse("frame_start")
    begin_split(model, split)
    end = None
    while end is None:
        if env.cycle - frame > 4000:
            raise TestFailure("hand-over not over 4,000 cycles after the frame start")
        await RisingEdge(dut.clk)
        end = watch.handover_end(0, frame)
    model.end_handover(0)

    # a scratchpad write to the fill's row at once, then its read
    n = row_sector(b, way, line % b.slice_sets, sector ^ (line % b.slice_sets & 3))
    await env.wait_txn(env.ports[1].write(scratch(0, n), [lane_image(rng)]))
    written = env.cycle
    probe = await env.wait_txn(env.ports[1].read(scratch(0, n)))
    env.dut._log.info("make -C dv/top, handover_queued_fill: read miss answered in cycle %d with the quadrants held "
                      "from cycle %d, frame start in cycle %d moving way %d, HANDOVER_BUSY clear from cycle %d, "
                      "scratchpad write to the row answered in cycle %d", answered, chirp + 16, frame, way, end, written)
    if end < frame + 200:
        env.errors.append("the hand-over ended in cycle %d, before the held bank cycles from cycle %d let the fill be "
                          "written" % (end, frame + 16))
    if probe.beats and probe.beats[0][0] == filled:
        env.errors.append("the scratchpad row holds the fill's data of DRAM sector 0x%x" % addr)
    env.check()
    await finish_flushed(env)


# ratio controller over both slices

class AccelCount:
    """Accelerator lookups of partition 0 leaving the compare stage of each slice, and the interval
    ends that the specification's count gives: both lookups of a cycle fall in the interval that
    the cycle ends. The checks themselves are the lookup monitor's."""

    def __init__(self, env, interval):
        self.env = env
        self.interval = interval
        self.tags = [slice_unit(env, 0, s).u_tag for s in range(SLICES)]
        self.count = 0
        self.lookups = [0] * SLICES
        self.pairs = 0
        self.ends = 0
        self.pair_ends = 0
        self.straddles = 0
        self.exact = 0
        self.cycles = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        monitor = self.env.lookup_monitor
        while self.running:
            await RisingEdge(self.env.dut.clk)
            await ReadOnly()
            seen = 0
            for s, tag in enumerate(self.tags):
                if int(tag.c_valid.value) and int(tag.c_advance.value) and not int(tag.c_walk.value):
                    if monitor.unpack(int(tag.c_req.value))["accel"]:
                        seen += 1
                        self.lookups[s] += 1
                        self.cycles.append(self.env.cycle)
            if not seen:
                continue
            self.pairs += seen == 2
            before = self.count
            self.count += seen
            if self.count >= self.interval:
                self.ends += 1
                if seen == 2:
                    self.pair_ends += 1
                    # the first lookup of the pair alone reaches the interval, or only both do
                    self.straddles += before + 1 == self.interval
                    self.exact += before + 2 == self.interval
                self.count = 0


async def accel_stream(env, port, chan, base, count, miss_rate, rng):
    """Allocating writes to fresh lines (misses) and FIXED read bursts hitting the last one. A read
    is sent only after the write it reads has its B, because AXI leaves reads and writes unordered."""
    p = env.ports[port]
    hot = None
    for k in range(count):
        if hot is None or rng.random() < miss_rate:
            hot = chan_addr(env.build, chan, base + k, rng.randrange(4))
            await env.wait_txn(p.write(hot, [lane_image(rng)], cache=ALLOC, txid=k % 4))
        else:
            p.read(hot, length=rng.randrange(3, 12), burst=FIXED, cache=ALLOC, txid=k % 4)
        await room(env, p, 4)


@cocotb.test()
async def ratio_two_slices_boundary(dut):
    """ratio decisions of intervals ended by lookups of both slices in one cycle, with every lookup's class ways checked against the model"""
    interval = 21
    env, _ = await cached(dut, 241, ratio=(True, 32, 96, interval), parts=[0], accel=0b1100)
    monitor = env.lookup_monitor
    b = env.build
    for chan in range(SLICES):
        await fill_dirty(env, 0, chan, 512, range(b.slice_sets), 2)

    counter = AccelCount(env, interval)
    timeline = monitor.timelines[0]
    walks_before = len(timeline.begun)
    for phase, miss_rate in enumerate((0.6, 0.05, 0.3, 0.02, 0.8, 0.15, 0.45, 0.01)):
        streams = [cocotb.start_soon(accel_stream(env, 2 + s, s, 4096 + 512 * phase, 48, miss_rate,
                                                  env.stream_rng("accelerator", phase, s))) for s in range(SLICES)]
        for stream in streams:
            await stream
        await env.drain()
        await monitor.check()
        env.check()
    counter.running = False
    decisions = monitor.caches[0].ratio.decisions
    shares = ", ".join("1:%d %d times" % ((1 << d) - 1, n) for d, n in sorted(Counter(decisions).items()))
    walks = len(timeline.begun) - walks_before
    env.dut._log.info("make -C dv/top, ratio_two_slices_boundary: %d accelerator lookups (%d slice 0, %d slice 1), "
                      "%d cycles with both, %d intervals of %d ended, %d of them in a cycle with both slices, %d with "
                      "%d lookups and %d with %d; decisions %s, %d walks",
                      sum(counter.lookups), *counter.lookups, counter.pairs, counter.ends, interval, counter.pair_ends,
                      counter.straddles, interval + 1, counter.exact, interval, shares, walks)
    if not counter.straddles or not counter.exact or not walks:
        raise TestFailure("the stimulus ended no interval with a pair of lookups one and two below its end, or made "
                          "no walk")

    await finish_lookups(env)


@cocotb.test()
async def ratio_decision_one_walk_done(dut):
    """a ratio decision whose interval ends after one slice's walk has ended and before the hand-over ends: the decision waits for the end, and the class ways of every lookup of both slices follow the mode timeline"""
    interval = 12
    env, modes = await cached(dut, 321, ratio=(True, 32, 96, interval), accel=1 << 2)
    b, rng = env.build, env.rng
    watch = PinWatch(env)
    counter = AccelCount(env, interval)
    await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)

    await modes.part(0, cache_mode(10, CPU, ACC))
    misses = await dirty_and_missing(env, 4096, heavy=0, load_ports=(3, 3))
    frame_cycle = await modes.frame()
    steps = 2 * b.slice_sets
    await watch.one_walk_done(frame_cycle, steps)

    # one interval of accelerator lookups in slice 1: a line miss, then hits and joins
    lookups = len(counter.cycles)
    burst = env.ports[2].read(chan_addr(b, 1, 6000, 1), length=interval - 1, burst=FIXED, cache=ALLOC)
    for txn in misses + [burst]:
        await env.wait_txn(txn)
    await handovers_ended(env)
    counted = counter.cycles[lookups:]
    end = watch.handover_end(0, frame_cycle)
    ends, _ = watch.walk_ends(0, frame_cycle, steps)
    later = watch.period(watch.handover_edges[0], end)[0] if end is not None else None
    decisions = env.lookup_monitor.caches[0].ratio.decisions
    env.dut._log.info("make -C dv/top, ratio_decision_one_walk_done: walks from cycle %d, slice 1 done in cycle %d, "
                      "slice 0 in cycle %s, the interval's %d lookups in cycles %s to %s, hand-over ends in cycle %s, "
                      "the decision's walk from cycle %s; decisions %s", frame_cycle, ends[1], ends[0], interval,
                      counted[0] if counted else None, counted[-1] if counted else None, end, later, decisions)
    if len(counted) != interval or counted[0] < ends[1] or end is None or counted[-1] >= end:
        raise TestFailure("the interval did not end between the end of one slice's walk and the end of the hand-over")
    if later is None or not decisions:
        raise TestFailure("no walk followed the decision after the hand-over ended")
    starts = [[cycle for cycle in watch.steps[s] if cycle > later][:1] for s in range(SLICES)]
    if not starts[0] or starts[0] != starts[1]:
        raise TestFailure("first steps of the decision's walk in cycles %s" % starts)

    await finish_lookups(env)


# cpu isolation in request order

def record_lookups(env, keep):
    """Results of the lookup monitor's tag model, in the order the lookups act, for those kept."""
    seen = []
    for cache in env.lookup_monitor.caches:
        lookup = cache.lookup

        def recorded(*args, lookup=lookup, **kwargs):
            result = lookup(*args, **kwargs)
            if keep(result):
                seen.append((env.cycle, result))
            return result

        cache.lookup = recorded
    return seen


def effect(result, base):
    """A lookup's outcome with lines taken relative to the run's base line."""
    def rel(dsec):
        return (dsec >> 2) - base, dsec & 3

    evicted = None if result.evicted_line is None else result.evicted_line - base
    return (result.chan, rel(result.dsec), result.kind, result.outcome, result.way, evicted,
            tuple(rel(d) for d in result.writebacks), result.fetch)


async def isolation_run(env, base, loaded, seed):
    """CPU port 0 with up to four requests in flight to both slices of partition 0; returns its
    sequence in request order, each request with what the design's lookup did, and the number of
    requests performed before an earlier one of the other slice."""
    b, model = env.build, env.model
    await cache_modes(env, parts=[0], accel=0b1100)
    await handover_idle(env)
    rng = random.Random(seed)
    sets = (2, 5)
    live = {(chan, s): [base + b.slice_sets * j + s for j in range(5)] for chan in range(SLICES) for s in sets}
    fresh = iter(range(base + b.slice_sets * 20, base + b.slice_sets * 400, b.slice_sets))
    mine = set()
    performed = record_lookups(env, lambda r: (r.chan, r.dsec >> 2) in mine)
    predicted, requests = [], []
    done = []

    async def accelerators():
        # misses that all wait on one DRAM bank, so that they hold the miss entries of slice 0
        # and its tag pipeline stalls now and then
        reads, k = env.stream_rng("accelerators"), 0
        while not done:
            for port, cache, limit, first in ((2, ALLOC, 20, 1024), (3, NO_ALLOC, 16, 1536)):
                if env.ports[port].outstanding < limit:
                    line = bank_lines([first + k % 512], 5, reads.randrange(16))[0]
                    env.ports[port].read(chan_addr(b, 0, line, reads.randrange(4)), cache=cache, txid=k % 4)
            k += 1
            await RisingEdge(env.dut.clk)

    if loaded:
        cocotb.start_soon(accelerators())
    # runs of reads or of writes, each run complete before the next, since AXI orders neither
    # against the other and the port's request order must be its lane order
    port = env.ports[0]
    txns = []
    write, run = False, 0
    for i in range(160):
        if not run:
            for txn in txns:
                await env.wait_txn(txn)
            write, run = rng.random() < 0.5, rng.randrange(1, 7)
        run -= 1
        chan, s = rng.randrange(SLICES), rng.choice(sets)
        line = rng.choice(live[(chan, s)])
        addr = chan_addr(b, chan, line, rng.randrange(4))
        mine.add((chan, line))
        txns.append(access(env, 0, addr, write=write, txid=i % 4, rng=rng))
        lookup = model.lookups[-1]
        predicted.append(effect(lookup, base))
        requests.append((chan, lookup.dsec))
        # an evicted line is never used again, so no fill is answered from a queued write-back
        if lookup.evicted_line is not None:
            victims = live[(chan, s)]
            victims.remove(lookup.evicted_line)
            victims.append(next(fresh) + s)
        await room(env, port, 4)
    for txn in txns:
        await env.wait_txn(txn)
    done.append(True)
    await env.drain()

    queues = {chan: deque(item for item in performed if item[1].chan == chan) for chan in range(SLICES)}
    sequence, cycles = [], []
    for i, (chan, dsec) in enumerate(requests):
        if not queues[chan]:
            raise TestFailure("request %d (channel %d sector 0x%x) never left the compare stage" % (i, chan, dsec))
        cycle, result = queues[chan].popleft()
        if result.dsec != dsec:
            raise TestFailure("request %d of channel %d is sector 0x%x, its slice looked up 0x%x next"
                              % (i, chan, dsec, result.dsec))
        sequence.append(effect(result, base))
        cycles.append(cycle)
    overtaken = sum(1 for i in range(len(requests) - 1)
                    if requests[i][0] != requests[i + 1][0] and cycles[i + 1] < cycles[i])
    if sequence != predicted:
        first = next(i for i, (x, y) in enumerate(zip(sequence, predicted)) if x != y)
        raise TestFailure("request %d of the CPU port: the design's lookup did %s, the model predicts %s"
                          % (first, sequence[first], predicted[first]))
    await finish_dram(env)
    return sequence, overtaken


@cocotb.test()
async def cpu_isolation_request_order(dut):
    """fixed masks: a CPU port's requests to both slices, each with the fill and eviction it caused, in its own request order, identical with and without accelerator traffic loading one slice"""
    env = None
    runs = []
    for loaded in (False, True):
        if env is None:
            env = await started(dut, 251)
            env.monitor_lookups()
        else:
            await restart(env, 251)
        base = 0x800 * (loaded + 1)
        runs.append(await isolation_run(env, base, loaded, 2510))
    (alone, _), (shared, overtaken) = runs
    fills = sum(1 for item in alone if item[7])
    evictions = sum(1 for item in alone if item[5] is not None)
    written = sum(len(item[6]) for item in alone)
    env.dut._log.info("make -C dv/top, cpu_isolation_request_order: %d requests, %d fills, %d evictions writing "
                      "back %d sectors; with accelerator traffic in slice 0, %d requests performed before the one "
                      "ahead of them in the other slice", len(alone), fills, evictions, written, overtaken)
    if alone != shared:
        first = next(i for i, (x, y) in enumerate(zip(alone, shared)) if x != y)
        raise TestFailure("request %d of the CPU port: %s alone, %s with accelerator traffic"
                          % (first, alone[first], shared[first]))
    if not written:
        raise TestFailure("the stimulus wrote back no dirty line")


# atomics against misses of both slices

@cocotb.test()
async def atomic_miss_each_slice(dut):
    """atomics to a sector, and to its neighbour, while a line miss to it is outstanding in each slice of a partition at once"""
    env, _ = await cached(dut, 261)
    b, rng = env.build, env.rng
    for k, first in enumerate(("rd", "wr", "wr", "rd")):
        chans = [SLICES * (k % b.parts) + s for s in range(SLICES)]

        # a read miss in one slice and a partial write miss in the other, both from port 0, each
        # held behind non-allocating reads of other rows of its DRAM bank
        for chan in chans:
            for j, line in enumerate(bank_lines(range(64 + 8 * k, 70 + 8 * k), 9, 3)):
                env.ports[3].read(chan_addr(b, chan, line), cache=NO_ALLOC, txid=j % 4)
        await env.requests_accepted([env.ports[3]])
        await env.clocks(4)
        targets, misses = [], []
        for s, chan in enumerate(chans):
            line = bank_lines([300 + 2 * k + s], 9, rng.randrange(16))[0]
            sector = rng.randrange(4)
            if (first == "rd") == (s == 0):
                misses.append(env.ports[0].read(chan_addr(b, chan, line, sector), cache=ALLOC, txid=s))
            else:
                misses.append(env.ports[0].write(chan_addr(b, chan, line, sector, 4), [lane_image(rng)], size=2,
                                                 cache=ALLOC, txid=s))
            targets.append((chan, line, sector))
        await env.requests_accepted([env.ports[0]])
        await env.clocks(2)
        if any(t.done.is_set() for t in misses):
            raise TestFailure("a line miss finished before the atomics were sent")

        # every opcode, and each sector takes the atomics of one port, so the old values follow issue order
        size = 2 + k % 2
        for op in range(1, 8):
            offset = (op % 4) << size
            for s, (chan, line, sector) in enumerate(targets):
                for port, target in ((1 + s, sector), (2 - s, sector ^ 1)):
                    env.ports[port].write(chan_addr(b, chan, line, target, offset), [rng.getrandbits(256)], size=size,
                                          user=op, cache=ALLOC, txid=op % 4)
        await env.drain()
        for chan, line, sector in targets:
            await env.wait_txn(env.ports[1].read(chan_addr(b, chan, line, sector), cache=ALLOC))
            await env.wait_txn(env.ports[2].read(chan_addr(b, chan, line, sector ^ 1), cache=NO_ALLOC))
    env.dut._log.info("make -C dv/top, atomic_miss_each_slice: 4 rounds, 28 atomics a round (every opcode to each "
                      "sector and its neighbour) behind a line miss in each slice, %d lookups joined a "
                      "non-allocating miss entry", env.lookup_monitor.joined)
    await finish_flushed(env)


# dram read errors by channel

@cocotb.test()
async def dram_error_second_channel(dut):
    """DRAM read errors on the second channel of each partition, then the first: SLVERR with poison, ERR_ADDR_HI.SOURCE 24 + c, ERR_COUNT_DRAM_ERR and the interrupt; two channels failing in one cycle"""
    env, _ = await cached(dut, 271)
    b, rng, model = env.build, env.rng, env.model
    await env.apb.write_ok(ERR_IRQ_EN, ERR_DRAM)
    order = [c for c in range(b.chans) if c % SLICES] + [c for c in range(b.chans) if not c % SLICES]
    errors = []
    figures = []
    for n, chan in enumerate(order):
        await env.apb.write_ok(ERR_STATUS, 0xFF)
        await env.apb.write_ok(ERR_COUNT_DRAM_ERR, 0)
        await env.clocks(2)
        if int(dut.irq_error.value):
            errors.append("channel %d: irq_error high with ERR_STATUS clear" % chan)
        base = 64 * (n + 1)
        cached_addr = chan_addr(b, chan, base + 1, 1)
        uncached_addr = chan_addr(b, chan, base + 2, 2)
        keys = []
        for addr in (cached_addr, uncached_addr):
            target = model.decode(0, addr)
            keys.append((target.chan, target.dsec))
            await env.dram_backdoor(target.chan, target.dsec, 2, halves=rng.choice((1, 2, 3)))
        fetched = sum(model.dram_fetches[key] for key in keys)

        first = await env.wait_txn(env.ports[0].read(cached_addr, cache=ALLOC))
        await env.clocks(4)
        status = await env.apb.read_ok(ERR_STATUS)
        high = await env.apb.read_ok(ERR_ADDR_HI)
        low = await env.apb.read_ok(ERR_ADDR_LO)
        irq = int(dut.irq_error.value)
        await env.wait_txn(env.ports[0].read(cached_addr, cache=ALLOC))
        await env.wait_txn(env.ports[1].read(uncached_addr, cache=NO_ALLOC))
        await env.wait_txn(env.ports[1].read(uncached_addr, length=1, cache=NO_ALLOC))
        await env.wait_txn(env.ports[0].write(cached_addr, [lane_image(rng)], cache=ALLOC))
        await env.wait_txn(env.ports[0].read(cached_addr, cache=ALLOC))
        await env.clocks(4)
        count = await env.apb.read_ok(ERR_COUNT_DRAM_ERR)
        want = sum(model.dram_fetches[key] for key in keys) - fetched
        source = high >> 16 & 0x1F
        logged = (high & 0xFF) << 32 | low
        figures.append("channel %d: source %d, address 0x%x, count %d" % (chan, source, logged, count))
        if not first.expected[0][1].poison or first.beats[0][1] != SLVERR:
            errors.append("channel %d: the first read of the failing sector was not answered SLVERR with poison" % chan)
        if not status & ERR_DRAM or source != CHAN_SOURCE + chan or not irq:
            errors.append("channel %d: ERR_STATUS 0x%x, SOURCE %d, irq_error %d; DRAM_ERR, SOURCE %d and the "
                          "interrupt expected" % (chan, status, source, irq, CHAN_SOURCE + chan))
        if logged >> 5 != cached_addr >> 5:
            errors.append("channel %d: ERR_ADDR 0x%x, the failing sector is at 0x%x" % (chan, logged, cached_addr))
        if count != want:
            errors.append("channel %d: ERR_COUNT_DRAM_ERR %d after %d DRAM reads of failing sectors"
                          % (chan, count, want))

    # the second channels of two partitions return their errors in one cycle: two counts, the
    # lower channel logged
    pair = [SLICES * k + 1 for k in range(2)]
    env.set_backpressure(0.0, 0.0)
    met = None
    for attempt in range(4):
        await env.apb.write_ok(ERR_STATUS, 0xFF)
        await env.apb.write_ok(ERR_COUNT_DRAM_ERR, 0)
        addrs = [chan_addr(b, chan, 512 + b.slice_sets * attempt + chan, 0) for chan in pair]
        for addr in addrs:
            target = model.decode(0, addr)
            await env.dram_backdoor(target.chan, target.dsec, 2, halves=3)
        returned = {}

        async def watch():
            for _ in range(400):
                await RisingEdge(dut.clk)
                await ReadOnly()
                valid, failed = int(dut.dram_rvalid.value), int(dut.dram_rerr.value)
                for chan in pair:
                    if valid >> chan & 1 and failed >> (2 * chan) & 3 and chan not in returned:
                        returned[chan] = env.cycle

        watcher = cocotb.start_soon(watch())
        for port, addr in enumerate(addrs):
            env.ports[port].read(addr, cache=NO_ALLOC)
        await env.drain()
        await watcher
        await env.clocks(4)
        if len(returned) == 2 and len(set(returned.values())) == 1:
            met = attempt
            count = await env.apb.read_ok(ERR_COUNT_DRAM_ERR)
            source = await env.apb.read_ok(ERR_ADDR_HI) >> 16 & 0x1F
            figures.append("channels %s in cycle %d: count %d, source %d" % (pair, returned[pair[0]], count, source))
            if count != 2 or source != CHAN_SOURCE + pair[0]:
                errors.append("errors of channels %s in one cycle: ERR_COUNT_DRAM_ERR %d and SOURCE %d, 2 and %d "
                              "expected" % (pair, count, source, CHAN_SOURCE + pair[0]))
            break
        figures.append("channels %s returned their errors in cycles %s" % (pair, returned))
    env.set_backpressure(0.25, 0.25)
    env.dut._log.info("make -C dv/top, dram_error_second_channel: %s", "; ".join(figures))
    if met is None:
        errors.append("channels %s never returned their read errors in one cycle" % pair)
    await finish_flushed(env, errors)


# a disabled channel

@cocotb.test()
async def channel_disabled(dut):
    """channel 1 disabled while the other channels run: their traffic flows, requests and the write-backs of a hand-over that need channel 1 wait and complete once it is enabled, its timing set written while disabled"""
    env, modes = await cached(dut, 281)
    b, rng = env.build, env.rng
    watch = PinWatch(env)
    await env.set_channel_enable(1, False)
    await env.clocks(4)
    commands = watch.col[1]
    disabled_at = env.cycle
    timing_errors = [await env.apb.write(chan_reg(1, 4 * n), word) for n, word in enumerate(CHAN_RESET_WORDS) if n]

    waiting = []
    for k in range(12):
        addr = chan_addr(b, 1, 64 + b.slice_sets * k + k % b.slice_sets, rng.randrange(4))
        waiting.append(access(env, 1, addr, cache=ALLOC if k % 3 else NO_ALLOC, write=k % 2 == 1, txid=k % 4))

    # the channel stops refreshing while it is disabled, and the DRAM model flags a bank that misses
    # its refresh window, so the channel stays off for well under one window
    flowed = 0
    while env.cycle - disabled_at < 400:
        # four reads or four writes, since AXI orders no read against a write and the model takes
        # the lookups in issue order
        txns = []
        write = rng.random() < 0.5
        for j in range(4):
            chan = rng.choice((0, 0, 2, 3))
            line = 64 + b.slice_sets * rng.randrange(16) + rng.randrange(b.slice_sets)
            addr = chan_addr(b, chan, line, rng.randrange(4))
            txns.append(access(env, 0, addr, cache=rng.choice((ALLOC, NO_ALLOC)), write=write, txid=j))
        for txn in txns:
            await env.wait_txn(txn)
        flowed += len(txns)
    held = [t for t in waiting if isinstance(t, ReadTxn) and t.done.is_set()]
    issued = watch.col[1] - commands
    finished = sum(t.done.is_set() for t in waiting)
    await env.set_channel_enable(1, True)
    enabled_at = env.cycle
    for txn in waiting:
        await env.wait_txn(txn)
    env.dut._log.info("make -C dv/top, channel_disabled: %d transactions of channels 0, 2 and 3 completed in %d "
                      "cycles with channel 1 disabled, %d of 12 channel 1 transactions complete then (none of its "
                      "reads may be), %d column commands on channel 1; all 12 done %d cycles after it was enabled",
                      flowed, enabled_at - disabled_at, finished, issued, env.cycle - enabled_at)
    if held or issued or flowed < 8:
        raise TestFailure("with channel 1 disabled: %d of its reads completed, %d column commands issued on it, "
                          "%d other transactions completed" % (len(held), issued, flowed))
    refused = await env.apb.write(chan_reg(1, 4), CHAN_RESET_WORDS[1])
    if any(timing_errors) or not refused:
        raise TestFailure("TIMING writes to channel 1 answered PSLVERR %s while disabled and %d while enabled"
                          % (timing_errors, refused))

    # a hand-over whose write-backs need the disabled channel ends only once it is enabled again
    await fill_dirty(env, 0, 1, 256, range(b.slice_sets), 4)
    await fill_dirty(env, 0, 0, 256, (2, 5), 4)
    await modes.part(0, cache_mode(10, CPU, ACC))
    await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
    await env.set_channel_enable(1, False)
    commands = watch.col[1]
    frame_cycle, walked = await walk_frame(env, modes)
    await env.clocks(300)
    busy = await env.apb.read_ok(STATUS) >> HANDOVER_BUSY_BIT & 1
    issued = watch.col[1] - commands
    await env.set_channel_enable(1, True)
    enabled_at = env.cycle
    await handover_done(env, 0)
    end = watch.handover_end(0, frame_cycle)
    steps, _ = watch.walk_ends(0, frame_cycle, 2 * b.slice_sets)
    wrong = await not_written_once(env, frame_cycle, walked)
    env.dut._log.info("make -C dv/top, channel_disabled: hand-over with %d dirty sectors (%d of channel 1) from "
                      "cycle %d with channel 1 disabled, walk steps done in cycles %s, channel 1 enabled in cycle %d, "
                      "HANDOVER_BUSY clear from cycle %s", len(walked), sum(1 for c, _ in walked if c == 1),
                      frame_cycle, steps, enabled_at, end)
    if not busy or issued or end is None or end < enabled_at or wrong:
        raise TestFailure("hand-over with channel 1 disabled: HANDOVER_BUSY %d after 300 cycles, %d column commands "
                          "on channel 1, end in cycle %s after enabling in cycle %d, sectors not written once %s"
                          % (busy, issued, end, enabled_at, wrong[:6]))
    await finish_flushed(env)


# reset with every channel busy

@cocotb.test()
async def reset_all_channels_busy(dut):
    """reset in mid-traffic with every channel busy, then an access to every channel presented in the first cycle after reset, the DRAM models checking the first commands of every channel, and DRAM sectors untouched by the traffic kept"""
    env = await started(dut, 291)
    b, rng = env.build, env.rng
    watch = PinWatch(env)
    handshakes = []

    async def first_handshake():
        dut_ = env.dut
        while True:
            await RisingEdge(dut_.clk)
            await ReadOnly()
            for p in range(b.ports):
                for name in ("aw", "ar", "w"):
                    if int(getattr(dut_, "s%d_axi_%svalid" % (p, name)).value) and int(
                            getattr(dut_, "s%d_axi_%sready" % (p, name)).value):
                        handshakes.append(env.cycle)

    cocotb.start_soon(first_handshake())
    for round_index in range(2):
        await cache_modes(env)
        await handover_idle(env)
        base = 2048 * (round_index + 1)

        # sectors in the DRAM of every channel that nothing in flight at the reset touches
        kept = []
        for chan in range(b.chans):
            for j in range(4):
                addr = chan_addr(b, chan, base + 768 + b.slice_sets * j + 1, j)
                await env.wait_txn(env.ports[0].write(addr, [lane_image(rng)], cache=NO_ALLOC))
                target = env.model.decode(0, addr)
                kept.append((target.chan, target.dsec))
        start = env.cycle
        while any(not env.dram_monitor.writes[key] for key in kept):
            if env.cycle - start > 4000:
                raise TestFailure("non-allocating writes not at the DRAM pins after 4,000 cycles")
            await env.clocks(8)

        for chan in range(b.chans):
            await fill_dirty(env, 0, chan, base, (chan % b.slice_sets,), 2)
        quiet = [base + 512 + b.slice_sets * j for j in range(32)]
        for chan in range(b.chans):
            dram_reads(env, 3, chan, quiet, 8, rng)
            for j in range(3):
                addr = chan_addr(b, chan, base + 64 + b.slice_sets * j + rng.randrange(b.slice_sets), rng.randrange(4))
                access(env, 1 + j % 2, addr, cache=rng.choice((ALLOC, ALLOC, NO_ALLOC)), write=j % 2 == 1, txid=j)
        await env.clocks(rng.randrange(30, 60))
        recent = [c for c in range(b.chans) if watch.last_col[c] is not None and env.cycle - watch.last_col[c] < 32]
        if len(recent) != b.chans or not any(p.outstanding for p in env.ports):
            raise TestFailure("at reset only channels %s had a column command in the last 32 cycles" % recent)
        env.assert_reset()
        await env.clocks(rng.randrange(1, 6))
        env.release_reset()
        released = env.cycle
        for key in kept:
            env.model.dram[key].known = True
            env.model.mem[("dram",) + key].known = True

        # presented in the first cycle after reset; the whole partition is scratchpad again
        first = []
        for chan in range(b.chans):
            addr = chan_addr(b, chan, base + 1024 + chan, chan % 4)
            port = env.ports[chan % b.ports]
            if chan % 2:
                first.append(port.write(addr, [lane_image(rng)], cache=rng.choice((ALLOC, NO_ALLOC))))
            else:
                first.append(port.read(addr, cache=rng.choice((ALLOC, NO_ALLOC))))
        first.append(env.ports[b.ports - 1].write(scratch(1, 40), [lane_image(rng)]))
        for txn in first:
            await env.wait_txn(txn, stall_limit=4 * b.rows + 4000)
        accepted = min(cycle for cycle in handshakes if cycle > released)
        for txn in first:
            if isinstance(txn, WriteTxn):
                await env.wait_txn(env.ports[0].read(txn.addr, cache=NO_ALLOC))
        for chan, dsec in kept:
            env.ports[1].read(chan_addr(b, chan, dsec >> 2, dsec & 3), cache=NO_ALLOC)
        await env.drain()
        status = await env.apb.read_ok(ERR_STATUS)
        env.dut._log.info("make -C dv/top, reset_all_channels_busy: round %d, rst_n high from cycle %d, first "
                          "handshake in cycle %d, column commands per channel so far %s",
                          round_index, released, accepted, watch.col)
        if status:
            raise TestFailure("ERR_STATUS 0x%x after reset" % status)
        await env.clocks(1000)
        await env.check_dram_contents()
        await env.check_dram_model()


# channel utilization of tiled cube sweeps

def sweep_cube(part):
    """One chirp of 64 range sectors a tile, so each tile is one 2 KiB chunk and consecutive chirps
    rotate over the channels."""
    return CubeLayout(bins=512, chirps=64, chans=1, elem=4, r0=0, rn=16, c0=0, cn=4, v0=0, vn=1, base_row=0,
                      dram_base=0x100000 * (part + 1), tile_r_log2=6, tile_c_log2=0, tile_v_log2=0)


async def sweep_window(env, watch, txns, beats):
    """Data cycles of every channel and completed beats of every port, from the cycle every
    channel has moved data plus 200 to the cycle the first port has 16 bursts left."""
    started_at = None
    while True:
        await RisingEdge(env.dut.clk)
        if started_at is None and all(watch.data):
            started_at = env.cycle + 200
        if started_at is not None and env.cycle == started_at:
            start_data = watch.snapshot()
            start_done = [sum(t.done.is_set() for t in mine) for mine in txns]
        if started_at is not None and env.cycle > started_at:
            if any(sum(not t.done.is_set() for t in mine) <= 16 for mine in txns):
                break
    cycles = env.cycle - started_at
    data = [(b - a) / cycles for a, b in zip(start_data, watch.snapshot())]
    done = [(sum(t.done.is_set() for t in mine) - first) * beats / cycles for mine, first in zip(txns, start_done)]
    return cycles, data, done


async def channel_sweep(dut, name, read_cache):
    """One port a channel writes the tiles of two DRAM cubes that lie in its channel, non-allocating,
    then reads them with read_cache, two tiles at once; data-bus utilization of every channel against
    the 85% target in both sweeps."""
    env = await started(dut, 301, backpressure=False)
    b, rng, model = env.build, env.rng, env.model
    watch = PinWatch(env)
    modes = Modes(env)
    for part in range(b.parts):
        cube = sweep_cube(part)
        await env.apb.write_ok(part_reg(part, 0x018), cube.dram_base & 0xFFFF_F800)
        await env.apb.write_ok(part_reg(part, 0x01C), cube.dram_base >> 32)
        await modes.part(part, cache_mode(8, CPU, ACC, base=replace(model.modes[part], cube=cube)))
    await modes.frame()
    await handover_idle(env)

    # port p takes every tile of channel p, so each channel is offered a sector a cycle
    tiles = [[] for _ in range(b.chans)]
    for part in range(b.parts):
        cube = sweep_cube(part)
        for c in range(cube.chirps):
            addr = DRAM_CUBE_BASE + 4 * part * CUBE_WINDOW + cube.encode(0, 0, c, 0)
            chan = chunk_chan(b, cube.dram_base // 2048 + c)
            ends = {model.decode(0, addr + 32 * k).chan for k in (0, 63)}
            if ends != {chan}:
                raise TestFailure("tile of chirp %d in cube %d decodes to channels %s, not %d" % (c, part, ends, chan))
            tiles[chan].append(addr)
    if b.ports < b.chans:
        raise TestFailure("%d ports for %d channels" % (b.ports, b.chans))

    # a tile is one row of one bank, and column commands to one bank group are t_ccd_l = 2 cycles
    # apart, so a channel reaches full rate only with two streams. Each port sweeps two consecutive
    # tiles of its channel at once, which the bank hash puts in different bank groups, in
    # alternating bursts of eight sectors.
    order = []
    for addrs in tiles:
        mine = []
        for first, second in zip(addrs[0::2], addrs[1::2]):
            for step in range(8):
                mine += [first + 256 * step, second + 256 * step]
        order.append(mine)

    # idle round trip of one read sector, for the outstanding reads a port needs at full rate
    latency = []
    for chan, addrs in enumerate(tiles):
        issued = env.cycle
        await env.wait_txn(env.ports[chan].read(addrs[-1] + 32 * 63, cache=NO_ALLOC))
        latency.append(env.cycle - issued)

    figures, errors = ["idle read from issue to R beat %s cycles" % latency], []
    for phase in ("write", "read"):
        txns = []
        for chan, addrs in enumerate(order):
            port = env.ports[chan]
            if phase == "write":
                txns.append([port.write(a, [lane_image(rng) for _ in range(8)], cache=NO_ALLOC, txid=n % 4)
                             for n, a in enumerate(addrs)])
            else:
                txns.append([port.read(a, length=7, cache=read_cache, txid=n % 4) for n, a in enumerate(addrs)])
        cycles, data, rates = await sweep_window(env, watch, txns, 8)
        await env.drain()
        figures.append("%s sweep over %d cycles: data-bus utilization %s, port rates %s sectors a cycle"
                       % (phase, cycles, ", ".join("channel %d %.1f%%" % (c, 100 * u) for c, u in enumerate(data)),
                          ", ".join("%.3f" % r for r in rates)))
        low = [c for c, u in enumerate(data) if u < 0.85]
        if low:
            errors.append("%s sweep: channels %s below the 85%% target" % (phase, low))
    for line in figures:
        env.dut._log.info("make -C dv/top, %s: %s", name, line)
    await env.check_dram_model()
    if errors:
        raise TestFailure("\n".join(errors + figures))


@cocotb.test()
async def channel_sweep_utilization(dut):
    """one port a channel sweeps the tiles of two DRAM cubes that lie in its channel, two tiles at once, non-allocating, writes then reads; data-bus utilization of every channel against the 85% target"""
    await channel_sweep(dut, "channel_sweep_utilization", NO_ALLOC)


@cocotb.test()
async def channel_sweep_allocating(dut):
    """the sweep of channel_sweep_utilization with allocating reads, each line a miss with a clean victim"""
    await channel_sweep(dut, "channel_sweep_allocating", ALLOC)
