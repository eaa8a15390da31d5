from functools import partial

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan_stim import NO_ALLOC, chan_addr
from glg_env import TestFailure
from pkg_layout import TIMING_FIELDS, pack, unpack
from glg_model.regs import CHAN_RESET_WORDS
from test_port_rules import dram_timing_handles
from test_protocol import channel_reg, timing_words
from test_top import started

TARGET = 0.85
WARMUP = 600
WINDOW = 6000
BURST = 16
TILE_LINES = 16

# timing set B, as far as it differs from set A
SET_B = dict(t_rcd=9, t_rp=9, t_ras=18, t_rc=26, t_rrd_s=3, t_rrd_l=3, t_refipb=48)


async def load_timing(env, chan, changes):
    """Channel timing set A with the given fields changed, in the scheduler and the DRAM model."""
    handle = env.dut.dram_timing[chan]
    timing = unpack(TIMING_FIELDS, int(handle.value))
    timing.update(changes)
    await env.apb.write_ok(channel_reg(chan, 0), 0)
    for n, word in enumerate(timing_words(timing)):
        await env.apb.write_ok(channel_reg(chan, 4 + 4 * n), word)
    handle.value = pack(TIMING_FIELDS, timing)
    await env.apb.write_ok(channel_reg(chan, 0), 1)


class BusWatch:
    """Data cycles and column commands of one channel at its pins."""

    def __init__(self, env, chan):
        self.env = env
        self.chan = chan
        self.data = 0
        self.cols = []
        self.recording = False
        self.finished = False
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while not self.finished:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not self.recording:
                continue
            bus = int(dut.dram_rvalid.value) | int(dut.dram_wvalid.value)
            self.data += bus >> self.chan & 1
            if int(dut.dram_col_valid.value) >> self.chan & 1:
                bank = int(dut.dram_col_bank.value) >> (4 * self.chan) & 15
                self.cols.append((self.env.cycle, bank))

    def gaps(self):
        """(single idle cycles between two columns of one bank group, other idle cycles) of the record."""
        same_group, other = 0, 0
        for (cycle, bank), (next_cycle, next_bank) in zip(self.cols, self.cols[1:]):
            idle = next_cycle - cycle - 1
            if idle == 1 and bank >> 2 == next_bank >> 2:
                same_group += 1
            else:
                other += idle
        return same_group, other


async def stream(env, port, chan, first_chunk, limit, running):
    """Whole 2 KiB tiles of one channel in sector order, from a chunk on, in 16-beat bursts, while
    fewer than `limit` of the port's sectors are still to return."""
    chunk, part = first_chunk, 0
    txns = []
    while running[0]:
        txns = [t for t in txns if not t.done.is_set()]
        pending = sum(BURST - len(t.beats) for t in txns)
        if pending >= limit:
            await RisingEdge(env.dut.clk)
            continue
        addr = chan_addr(env.build, chan, TILE_LINES * chunk + 4 * part)
        txns.append(port.read(addr, length=BURST - 1, cache=NO_ALLOC, txid=part))
        part += 1
        if part == 4:
            part, chunk = 0, chunk + 1
        await RisingEdge(env.dut.clk)


async def measure(env, chan, starts, delay=0, warmup=WARMUP, window=WINDOW):
    """Streams started together `delay` cycles on, each by calling one of `starts` with the flag
    that keeps it running; the channel's data-bus share over the window after the warm-up, and the
    gaps between its column commands."""
    await env.clocks(delay)
    watch = BusWatch(env, chan)
    running = [True]
    for start in starts:
        cocotb.start_soon(start(running))
    await env.clocks(warmup)
    watch.recording = True
    await env.clocks(window)
    watch.recording = False
    watch.finished = True
    running[0] = False
    await env.drain()
    return watch.data / window, watch.gaps()


def tiled(env, chan, bases, limits):
    """Starts of four tiled streams, port p from chunk bases[p] with limits[p] sectors outstanding."""
    return [partial(stream, env, env.ports[p], chan, base, limit)
            for p, (base, limit) in enumerate(zip(bases, limits))]


def report(dut, name, lines, shares):
    """Log the lowest and mean share, and fail on every placement below the target."""
    dut._log.info("make -C dv/top, %s: lowest %.1f%%, mean %.1f%%", name, 100 * min(shares),
                  100 * sum(shares) / len(shares))
    low = [n for n, share in enumerate(shares) if share < TARGET]
    if low:
        raise TestFailure("placements %s below the %.0f%% target\n%s" % (low, 100 * TARGET, "\n".join(lines)))


async def placements(dut, name, changes, seed, count, delays=False, limits=range(8, 25)):
    """Four best-effort ports each read tiles of one channel from a random base, RREADY high, each
    with its limit of outstanding sectors drawn from `limits`; the channel's data-bus utilization
    over the window must reach the target at every placement. With `delays`, the streams start at
    a random cycle of a refresh rotation after the timing set is loaded."""
    env = await started(dut, seed, backpressure=False)
    b, rng = env.build, env.rng
    if b.ports < 4:
        raise TestFailure("%d ports, four streams needed" % b.ports)
    chunks = 1 << (b.dsec_bits - 6)
    refipb = unpack(TIMING_FIELDS, int(dut.dram_timing[0].value))["t_refipb"]
    refipb = changes.get("t_refipb", refipb)
    shares, lines = [], []
    for placement in range(count):
        chan = placement % b.chans
        await load_timing(env, chan, changes)
        await env.clocks(200)
        bases = [rng.randrange(chunks - 64) for _ in range(4)]
        port_limits = [rng.choice(limits) for _ in range(4)]
        delay = rng.randrange(16 * refipb) if delays else 0
        share, (same_group, other) = await measure(env, chan, tiled(env, chan, bases, port_limits), delay)
        groups = sorted({(chan_bank(b, base) >> 2) for base in bases})
        line = ("placement %d, set %s, channel %d, bases %s (bank groups of the first tiles %s), outstanding %s, "
                "start %d cycles on: data-bus utilization %.1f%%, single gaps within a bank group %d, "
                "other idle cycles %d"
                % (placement, "B" if changes else "A", chan, bases, groups, port_limits, delay, 100 * share,
                   same_group, other))
        dut._log.info("make -C dv/top, %s: %s", name, line)
        shares.append(share)
        lines.append(line)
    await env.check_dram_model()
    report(dut, name, lines, shares)


def linear_chunk(env, chan, addr):
    """Channel-local chunk of channel `chan` that starts at DRAM linear address `addr`, by the
    model's address decode."""
    target = env.model.amap.dram_linear(addr)
    if not target.dram or target.chan != chan or target.dsec % 64 or addr % 32:
        raise TestFailure("0x%x is not the first byte of a chunk of channel %d" % (addr, chan))
    return target.dsec // 64


def chan_bank(build, chunk):
    """Bank of channel-local chunk `chunk`, by the bank hash of the scheduler's address decode."""
    dsec = chunk << 6
    hash_value = dsec >> 6 & 15
    row = dsec >> 10
    k = 0
    while row:
        hash_value ^= (row & 1) << (k % 4)
        row >>= 1
        k += 1
    return (hash_value & 3) << 2 | hash_value >> 2


@cocotb.test()
async def tiled_streams_set_a(dut):
    """four best-effort ports each read whole tiles of one channel in sector order from a random base, timing set A, 20 placements; every placement must reach 85% of the channel's data bus"""
    await placements(dut, "tiled_streams_set_a", {}, 601, 20)


# expected to fail: at some placements the only queued row hits lie in one bank group while the
# other streams wait on a row change or on their outstanding limit, and the bus idles for t_ccd_l
# between column commands (83.0% at worst)
@cocotb.test(expect_fail=True)
async def tiled_streams_set_b(dut):
    """the tiled streams of tiled_streams_set_a in timing set B"""
    await placements(dut, "tiled_streams_set_b", SET_B, 602, 20)


# expected to fail for the reason of tiled_streams_set_b (84.4% at worst)
@cocotb.test(expect_fail=True)
async def tiled_streams_sweep_a(dut):
    """the tiled streams of tiled_streams_set_a at 16 other placements, each starting at a random cycle of a refresh rotation"""
    await placements(dut, "tiled_streams_sweep_a", {}, 603, 16, delays=True)


@cocotb.test()
async def tiled_streams_sweep_b(dut):
    """the tiled streams of tiled_streams_sweep_a in timing set B"""
    await placements(dut, "tiled_streams_sweep_b", SET_B, 604, 16, delays=True)


# Placements at which two streams take turns at one bank at different rows, as DRAM linear
# addresses of the first chunk of each port
BANK_CONFLICT = (
    ({}, 3, (0x549B000, 0x5F21000, 0x2797800, 0x178A800)),
    ({}, 0, (0x2D4B000, 0x407C000, 0x59A6000, 0x3B82800)),
    (SET_B, 1, (0x61F000, 0x6C88800, 0x491C800, 0x50DA000)),
)


async def bank_conflict(dut, name, limit, seed):
    """Four tiled streams with `limit` sectors outstanding per port at each placement of
    BANK_CONFLICT, every channel in that placement's timing set; each must reach the target."""
    env = await started(dut, seed, backpressure=False)
    if env.build.ports < 4 or env.build.chans < 4:
        raise TestFailure("four ports and four channels needed")
    shares, lines = [], []
    for changes, chan, addrs in BANK_CONFLICT:
        for c in range(env.build.chans):
            await load_timing(env, c, changes)
        await env.clocks(200)
        bases = [linear_chunk(env, chan, addr) for addr in addrs]
        share, (same_group, other) = await measure(env, chan, tiled(env, chan, bases, [limit] * 4))
        line = ("channel %d, set %s, first chunks %s, outstanding %d: data-bus utilization %.1f%%, single gaps "
                "within a bank group %d, other idle cycles %d"
                % (chan, "B" if changes else "A", [hex(a) for a in addrs], limit, 100 * share, same_group, other))
        dut._log.info("make -C dv/top, %s: %s", name, line)
        shares.append(share)
        lines.append(line)
    await env.check_dram_model()
    report(dut, name, lines, shares)


@cocotb.test()
async def tiled_streams_bank_conflict_24(dut):
    """four tiled streams, 24 sectors outstanding per port, at three placements where two streams take turns at one bank; the waiting stream must not take the read queue from the others, and each placement must reach 85% of the channel's data bus"""
    await bank_conflict(dut, "tiled_streams_bank_conflict_24", 24, 605)


# expected to fail: a port with nine sectors outstanding has 8 to 24 sectors in flight, and an
# unloaded read takes some 45 cycles from AR to R, so the two streams that do not share the bank
# cannot fill the bus while the other two take turns at it (74.9% at worst)
@cocotb.test(expect_fail=True)
async def tiled_streams_bank_conflict_9(dut):
    """the streams of tiled_streams_bank_conflict_24 with nine sectors outstanding per port"""
    await bank_conflict(dut, "tiled_streams_bank_conflict_9", 9, 605)


# Placements of four streams with nine sectors outstanding per port, as DRAM linear addresses of
# the first chunk of each port. Each is measured after a reset of four cycles, with the streams'
# first ARs a fixed number of cycles after the reset ends.
LIMIT_9 = (
    ({}, 2, (0x5E7800, 0x78A1000, 0x5BEC800, 0x5EDF800)),
    ({}, 1, (0x4235800, 0x44CC800, 0x5A55800, 0x7200800)),
    ({}, 1, (0x7FAD800, 0x2AAD800, 0x3C58000, 0x65A9800)),
    ({}, 0, (0x610800, 0x1B2D000, 0x7FFF800, 0x6EBB800)),
    ({}, 0, (0x2D4B000, 0x407C000, 0x59A6000, 0x3B82800)),
    (SET_B, 0, (0x524B800, 0xBC7000, 0x6081000, 0x511A000)),
    (SET_B, 1, (0x1B87800, 0x6F1F000, 0x4B8000, 0x4157000)),
    (SET_B, 3, (0x7D18000, 0x4D27000, 0x31FE000, 0x20C7000)),
)
LIMIT_9_START = {"A": 461, "B": 717}


# expected to fail: see the reason of the low-limit sweeps below
@cocotb.test(expect_fail=True)
async def tiled_streams_limit_9(dut):
    """four tiled streams with nine sectors outstanding per port at eight placements, each after a reset of its own, set B loaded into every channel after the zero-fill, the first ARs 461 (set A) or 717 (set B) cycles after the reset; each placement must reach 85% of the channel's data bus"""
    env = await started(dut, 608, backpressure=False)
    if env.build.ports < 4 or env.build.chans < 4:
        raise TestFailure("four ports and four channels needed")
    shares, lines = [], []
    for changes, chan, addrs in LIMIT_9:
        timing_set = "B" if changes else "A"
        await env.reset(4)
        dram_timing_handles(env, CHAN_RESET_WORDS)
        released = env.cycle
        await env.wait_init()
        if changes:
            for c in range(env.build.chans):
                await load_timing(env, c, changes)
        start = released + LIMIT_9_START[timing_set]
        if env.cycle > start:
            raise TestFailure("set %s loaded %d cycles after the start cycle" % (timing_set, env.cycle - start))
        bases = [linear_chunk(env, chan, addr) for addr in addrs]
        share, (same_group, other) = await measure(env, chan, tiled(env, chan, bases, [9] * 4), start - env.cycle)
        line = ("placement %d, set %s, channel %d, first chunks %s, outstanding 9: data-bus utilization %.1f%%, "
                "single gaps within a bank group %d, other idle cycles %d"
                % (len(lines), timing_set, chan, [hex(a) for a in addrs], 100 * share, same_group, other))
        dut._log.info("make -C dv/top, tiled_streams_limit_9: %s", line)
        shares.append(share)
        lines.append(line)
    await env.check_dram_model()
    report(dut, "tiled_streams_limit_9", lines, shares)


# Sweeps of four tiled streams with 8 or 9 sectors outstanding per port, run by make -C dv/top
# tiled-sweep outside CI: 40 placements a test, eight tests a set, each placement starting at a
# random cycle of a refresh rotation. Expected to fail: such a port has 8 to 24 sectors in flight
# over a round trip of some 45 cycles, and while the current tiles of three streams lie in one bank
# group, that group takes a column every other cycle and the fourth port cannot fill the cycles
# between.
LOW_LIMIT_TESTS = 8
LOW_LIMIT_PLACEMENTS = 40


def low_limit_sweep(timing_set, part):
    changes = SET_B if timing_set == "b" else {}
    name = "tiled_streams_low_limit_%s_%d" % (timing_set, part)

    async def run(dut):
        await placements(dut, name, changes, 700 + 10 * part + (timing_set == "b"), LOW_LIMIT_PLACEMENTS,
                         delays=True, limits=(8, 9))

    run.__doc__ = ("four tiled streams in timing set %s, 8 or 9 sectors outstanding per port, at %d placements "
                   "each starting at a random cycle of a refresh rotation" % (timing_set.upper(), LOW_LIMIT_PLACEMENTS))
    globals()[name] = cocotb.test(expect_fail=True, name=name)(run)


for timing_set in "ab":
    for part in range(LOW_LIMIT_TESTS):
        low_limit_sweep(timing_set, part)


RANDOM_TARGET = 0.50
RANDOM_WARMUP = 2000
RANDOM_WINDOW = 20000
RANDOM_OUTSTANDING = 60


async def random_stream(env, port, chan, rng, running):
    """Single random sectors of one channel, non-allocating, while fewer than RANDOM_OUTSTANDING of
    the port's reads are unanswered, with IDs drawn from 0 to 15."""
    lines = 1 << (env.build.dsec_bits - 2)
    txns = []
    while running[0]:
        txns = [t for t in txns if not t.done.is_set()]
        if len(txns) < RANDOM_OUTSTANDING:
            addr = chan_addr(env.build, chan, rng.randrange(lines), rng.randrange(4))
            txns.append(port.read(addr, cache=NO_ALLOC, txid=rng.randrange(16)))
        await RisingEdge(env.dut.clk)


async def random_reads(dut, name, changes, chan, seed):
    """Four best-effort ports read single random sectors of one channel, RREADY high; the channel's
    data-bus utilization over the window against the 50% target."""
    env = await started(dut, seed, backpressure=False)
    if env.build.ports < 4 or env.build.chans <= chan:
        raise TestFailure("four ports and channel %d needed" % chan)
    await load_timing(env, chan, changes)
    await env.clocks(200)
    starts = [partial(random_stream, env, env.ports[p], chan, env.rng) for p in range(4)]
    share, _ = await measure(env, chan, starts, warmup=RANDOM_WARMUP, window=RANDOM_WINDOW)
    await env.check_dram_model()
    dut._log.info("make -C dv/top, %s: channel %d, data-bus utilization %.1f%%", name, chan, 100 * share)
    if share < RANDOM_TARGET:
        raise TestFailure("%.1f%% of the bus, below the %.0f%% target" % (100 * share, 100 * RANDOM_TARGET))


# expected to fail: a random sector read needs its own activate, and both timing sets cap the
# activate rate below what 50% of the bus needs (49.0% in set A, 31.2% in set B)
@cocotb.test(expect_fail=True)
async def random_reads_set_a(dut):
    """four best-effort ports read single random sectors of channel 2 through DRAM linear space, each with fewer than 60 reads outstanding, timing set A; the bus must reach 50% over 20,000 cycles after 2,000 of warm-up"""
    await random_reads(dut, "random_reads_set_a", {}, 2, 606)


@cocotb.test(expect_fail=True)
async def random_reads_set_b(dut):
    """the random reads of random_reads_set_a in timing set B"""
    await random_reads(dut, "random_reads_set_b", SET_B, 2, 607)
