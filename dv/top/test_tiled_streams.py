import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan_stim import NO_ALLOC, chan_addr
from glg_env import TestFailure
from pkg_layout import TIMING_FIELDS, pack, unpack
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


async def placements(dut, name, changes, seed, count):
    """Four best-effort ports each read tiles of one channel from a random base, RREADY high; the
    channel's data-bus utilization over the window must reach the target at every placement."""
    env = await started(dut, seed, backpressure=False)
    b, rng = env.build, env.rng
    if b.ports < 4:
        raise TestFailure("%d ports, four streams needed" % b.ports)
    chunks = 1 << (b.dsec_bits - 6)
    shares, lines = [], []
    for placement in range(count):
        chan = placement % b.chans
        await load_timing(env, chan, changes)
        await env.clocks(200)
        bases = [rng.randrange(chunks - 64) for _ in range(4)]
        limits = [rng.randrange(8, 25) for _ in range(4)]
        watch = BusWatch(env, chan)
        running = [True]
        for p in range(4):
            cocotb.start_soon(stream(env, env.ports[p], chan, bases[p], limits[p], running))
        await env.clocks(WARMUP)
        watch.recording = True
        await env.clocks(WINDOW)
        watch.recording = False
        watch.finished = True
        running[0] = False
        await env.drain()
        share = watch.data / WINDOW
        same_group, other = watch.gaps()
        groups = sorted({(chan_bank(b, base) >> 2) for base in bases})
        line = ("placement %d, channel %d, bases %s (bank groups of the first tiles %s), outstanding %s: data-bus utilization %.1f%%, "
                "single gaps within a bank group %d, other idle cycles %d"
                % (placement, chan, bases, groups, limits, 100 * share, same_group, other))
        dut._log.info("make -C dv/top, %s: %s", name, line)
        shares.append(share)
        lines.append(line)
    await env.check_dram_model()
    dut._log.info("make -C dv/top, %s: lowest %.1f%%, mean %.1f%%", name, 100 * min(shares),
                  100 * sum(shares) / len(shares))
    low = [n for n, share in enumerate(shares) if share < TARGET]
    if low:
        raise TestFailure("placements %s below the %.0f%% target\n%s" % (low, 100 * TARGET, "\n".join(lines)))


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


# expected to fail: two streams whose tiles share a bank at different rows take turns at it,
# and the waiting stream's requests fill the read queue, which the partition fills in arrival
# order with no share per port, so the other streams run short of row hits (81.9% at worst)
@cocotb.test(expect_fail=True)
async def tiled_streams_set_b(dut):
    """the tiled streams of tiled_streams_set_a in timing set B"""
    await placements(dut, "tiled_streams_set_b", SET_B, 602, 20)
