import cocotb
from cocotb.triggers import RisingEdge

from glg_env import TestFailure
from glg_model import amo_compute
from glg_model.dram import dram_pins, dram_sector
from glg_model.params import SLICES
from mode_steps import cache_modes
from pkg_layout import TIMING_FIELDS, pack, unpack
from test_top import ALLOC, NO_ALLOC, dram_addr, finish_dram, lane_image, started

CPU_WAYS = 0x0300
ACC_WAYS = 0xFC00
# (valid gap, ready low) of every channel in the two passes of a test
PASSES = ((0.0, 0.0), (0.25, 0.25))
READY_ONLY = ((0.0, 0.0), (0.0, 0.25))
DRAM_DELAY = 200
SET_A_RL = 9

def timing_words(t):
    """TIMING0 to TIMING5 of a channel."""
    return [
        t["t_rcd"] | t["t_rp"] << 8 | t["t_ras"] << 16 | t["t_rc"] << 24,
        t["t_rrd_s"] | t["t_rrd_l"] << 8 | t["t_faw"] << 16 | t["t_ccd_s"] << 24,
        t["t_ccd_l"] | t["t_wtr_s"] << 8 | t["t_wtr_l"] << 16 | t["t_rtw"] << 24,
        t["t_wr"] | t["t_rtp"] << 8 | t["rl"] << 16 | t["wl"] << 24,
        t["t_rfcpb"] | t["ref_postpone"] << 16 | t["age_cap"] << 24,
        t["t_refipb"] | t["wr_high"] << 16 | t["wr_low"] << 24,
    ]


def channel_reg(chan, offset):
    return 0x400 + 0x20 * chan + offset


async def set_read_latency(env, rl):
    """Delays the DRAM read data of every channel by setting RL in the scheduler and in the DRAM
    model. T_RTW moves with it to keep read and write data apart. No read may be in flight."""
    for chan in range(env.build.chans):
        handle = env.dut.dram_timing[chan]
        timing = unpack(TIMING_FIELDS, int(handle.value))
        words = [await env.apb.read_ok(channel_reg(chan, 4 + 4 * k)) for k in range(6)]
        if words != timing_words(timing):
            raise TestFailure("channel %d timing registers %s differ from the DRAM model's %s"
                              % (chan, [hex(w) for w in words], [hex(w) for w in timing_words(timing)]))
        timing["t_rtw"] += rl - timing["rl"]
        timing["rl"] = rl
        await env.apb.write_ok(channel_reg(chan, 0), 0)
        new_words = timing_words(timing)
        await env.apb.write_ok(channel_reg(chan, 0x0C), new_words[2])
        await env.apb.write_ok(channel_reg(chan, 0x10), new_words[3])
        handle.value = pack(TIMING_FIELDS, timing)
        await env.apb.write_ok(channel_reg(chan, 0), 1)
        if [await env.apb.read_ok(channel_reg(chan, 0x0C + 4 * k)) for k in range(2)] != new_words[2:4]:
            raise TestFailure("channel %d did not take RL %d" % (chan, rl))


async def protocol_env(dut, seed, cpu=CPU_WAYS, acc=ACC_WAYS, accel_ports=0):
    """Both partitions at split 8 with the given class ways, and the lookup monitor running."""
    env = await started(dut, seed, backpressure=False)
    env.monitor_lookups()
    await cache_modes(env, cpu=cpu, acc=acc, accel=accel_ports or None)
    return env


def line_of(index, tag):
    """Line number of channel 0 in set index (modulo the slice's sets); lines of one set differ in tag."""
    return 16 * tag + index


def addr(env, line, sector=0, byte=0):
    return dram_addr(env.build, 0, line, sector, byte)


def dsec(line, sector=0):
    return 4 * line + sector


async def preload(env, line, sector):
    """Random contents for a DRAM sector of channel 0, so that old and new data differ."""
    await env.dram_backdoor(0, dsec(line, sector), 1, data=lane_image(env.rng))


async def pass_lines(env, levels, index, sectors=()):
    """The backpressure of a pass, then lines a, b and c of one set, with the sectors given of a preloaded."""
    env.set_backpressure(*levels)
    a, b, c = (line_of(index, tag) for tag in (1, 2, 3))
    for sector in sectors:
        await preload(env, a, sector)
    return a, b, c


def commands(env, kind, sector, since=0, chan=0):
    """Cycles of the column commands of one kind (RD or WR) to a sector of a channel."""
    return [cycle for cycle, c, cmd, d in env.dram_monitor.log[since:] if c == chan and cmd == kind and d == sector]


async def looked_up(env, sector, since, count=1, limit=4000, chan=0):
    """Waits until sector of a channel has been looked up count times in the trace from since on,
    and returns the cycle of the last of them."""
    trace = env.lookup_monitor.trace
    start = env.cycle
    while True:
        cycles = [cycle for cycle, c, d, _ in trace[since:] if c == chan and d == sector]
        if len(cycles) >= count:
            return cycles[count - 1]
        if env.cycle - start > limit:
            raise TestFailure("sector 0x%x looked up %d times in %d cycles, %d wanted" % (sector, len(cycles), limit, count))
        await RisingEdge(env.dut.clk)


async def accepted(env, port):
    """Waits until every address and write beat queued on a port has been taken; returns the cycle."""
    await env.requests_accepted([port])
    return env.cycle


async def steady_reads(env, ports, stop):
    """Non-allocating line reads of channel 0 to lines never cached, which keep its read queue
    busy so that queued writes are not drained."""
    lines = [line_of(index, tag) for tag in range(40, 48) for index in range(16)]
    rng = env.stream_rng("steady reads")
    count = 0
    while not stop:
        for port in ports:
            if env.ports[port].outstanding < 6:
                env.ports[port].read(addr(env, rng.choice(lines)), length=3, cache=NO_ALLOC, txid=count % 4)
                count += 1
        await RisingEdge(env.dut.clk)


def same_bank_sectors(sector, count, first_row=16):
    """Sectors of channel 0 in the bank of sector at other rows, so each is a row miss."""
    _, bank, col = dram_pins(sector)
    return [dram_sector(first_row + k, bank, col) for k in range(count)]


def sector_addr(env, sector):
    return addr(env, sector >> 2, sector & 3)


@cocotb.test()
async def sector_hit_during_miss(dut):
    """hits and writes to a valid sector while a miss to another sector of its line waits 200 cycles"""
    env = await protocol_env(dut, 301)
    rl = SET_A_RL + DRAM_DELAY
    await set_read_latency(env, rl)
    p0, p1 = env.ports[0], env.ports[1]
    for index, levels in zip((3, 9), PASSES):
        a, b, c = await pass_lines(env, levels, index, (0, 1))
        rng = env.rng

        # sector 0 valid and dirty
        since = len(env.dram_monitor.log)
        await env.wait_txn(p0.write(addr(env, a, 0), [lane_image(rng)], strbs=[0x000F_0000], cache=ALLOC))
        while not commands(env, "RD", dsec(a, 0), since):
            await RisingEdge(dut.clk)
        await env.clocks(rl + 100)

        # sector miss, then an atomic, a partial write and a read of sector 0 from another port
        mark = len(env.lookup_monitor.trace)
        miss = p0.read(addr(env, a, 1), cache=ALLOC)
        await looked_up(env, dsec(a, 1), mark)
        await env.wait_txn(p1.write(addr(env, a, 0, 16), [rng.getrandbits(32) << 128], size=2, user=1, cache=ALLOC))
        await env.wait_txn(p1.write(addr(env, a, 0), [lane_image(rng)], strbs=[0x0000_00F0], cache=ALLOC))
        await env.wait_txn(p1.read(addr(env, a, 0), cache=ALLOC))
        if miss.done.is_set():
            raise TestFailure("the fill of sector 1 returned before the accesses to sector 0 completed")
        await env.wait_txn(miss)

        # evict A, which writes back the merged sector 0
        for line in (b, c):
            await env.wait_txn(p0.read(addr(env, line, 0), cache=ALLOC))
        if env.model.lookups[-1].evicted_line != a:
            raise TestFailure("the model did not evict line 0x%x" % a)
    await finish_dram(env)


NOALLOC_RACES = (
    # size, opcode of each port
    (2, (1, 1)),
    (3, (1, 1)),
    (3, (6, 1)),
)


@cocotb.test()
async def noalloc_atomic_race(dut):
    """two ports race non-allocating atomics on one word of an uncached line"""
    env = await protocol_env(dut, 302)
    model = env.model
    for index, levels in zip((4, 10), PASSES):
        env.set_backpressure(*levels)
        rng = env.rng
        for variant, (size, opcodes) in enumerate(NOALLOC_RACES):
            line = line_of(index, 4 + variant)
            await preload(env, line, 2)
            word = addr(env, line, 2, 8)
            target = model.decode(0, word)
            nbytes = 1 << size
            mask = (1 << 8 * nbytes) - 1
            initial = model.sector(target.key).value() >> 64 & mask
            operands = [1 if op == 1 else rng.getrandbits(8 * nbytes) for op in opcodes]

            since = len(env.dram_monitor.log)
            txns = []
            for port, op, operand in zip(env.ports, opcodes, operands):
                txn = port.write(word, [operand << 64], size=size, user=op, cache=NO_ALLOC)
                txn.expected_old = None
                txns.append(txn)
            for txn in txns:
                await env.wait_txn(txn)

            # the old values fix the order in which the two took effect
            olds = [txn.old for txn in txns]
            final = None
            for order in ((0, 1), (1, 0)):
                value, expected = initial, [None, None]
                for k in order:
                    expected[k] = value
                    value = amo_compute(opcodes[k], nbytes, value, operands[k])
                if expected == olds:
                    final = value
            if final is None:
                raise TestFailure("atomics %s on 0x%x from 0x%x returned %s, which fits neither order"
                                  % (opcodes, word, initial, [hex(o) for o in olds]))
            if opcodes == (1, 1) and (final != (initial + 2) & mask or (olds[0] - olds[1]) & mask not in (1, mask)):
                raise TestFailure("two adds of 1 to 0x%x: old values %s, final 0x%x" % (word, olds, final))

            # the model applied port 0 first, so both its copies take the order seen
            sector = model.sector(target.key)
            sector.data[8 : 8 + nbytes] = final.to_bytes(nbytes, "little")
            model.dram_sector(target.chan, target.dsec).data[:] = sector.data

            # an allocated line would keep the result in the cache
            for _ in range(2000):
                if commands(env, "WR", target.dsec, since):
                    break
                await RisingEdge(dut.clk)
            else:
                raise TestFailure("the result of the atomics on sector 0x%x never reached DRAM" % target.dsec)
            await env.wait_txn(env.ports[0].read(word, size=size, cache=NO_ALLOC))
    await finish_dram(env)


@cocotb.test()
async def refetch_from_writeback(dut):
    """a dirty line evicted and read again while its write-back is still queued"""
    env = await protocol_env(dut, 303)
    p0 = env.ports[0]
    for index, levels in zip((5, 11), PASSES):
        a, b, c = await pass_lines(env, levels, index, (0, 2))
        rng = env.rng
        stop = []
        cocotb.start_soon(steady_reads(env, (2, 3), stop))
        await env.clocks(100)

        for sector in (0, 2):
            await env.wait_txn(p0.write(addr(env, a, sector), [lane_image(rng)], cache=ALLOC))
        await env.wait_txn(p0.read(addr(env, b, 0), cache=ALLOC))
        since = len(env.dram_monitor.log)
        evict = p0.read(addr(env, c, 0), cache=ALLOC)
        reload = p0.read(addr(env, a, 0), length=3, cache=ALLOC)
        await env.wait_txn(reload)
        returned = env.cycle
        await env.wait_txn(evict)
        stop.append(True)

        evicting = [lk for lk in env.model.lookups if lk.dsec == dsec(c, 0)][-1]
        if evicting.evicted_line != a or evicting.writebacks != [dsec(a, 0), dsec(a, 2)]:
            raise TestFailure("the model did not write back sectors 0 and 2 of line 0x%x" % a)
        early = [cycle for sector in (0, 2) for cycle in commands(env, "WR", dsec(a, sector), since) if cycle < returned]
        if early:
            raise TestFailure("a write-back of line 0x%x issued at cycle %d, before the read of it returned (cycle %d)"
                              % (a, early[0], returned))
    await finish_dram(env)
    for index in (5, 11):
        for sector in (0, 2):
            written = len(commands(env, "WR", dsec(line_of(index, 1), sector)))
            if written != 1:
                raise TestFailure("sector %d of line 0x%x written %d times" % (sector, line_of(index, 1), written))


@cocotb.test()
async def read_then_write_dram(dut):
    """a non-allocating write to a sector whose non-allocating read waits behind row misses"""
    env = await protocol_env(dut, 304)
    p0, p1, p2 = env.ports[:3]
    for index, levels in zip((6, 12), PASSES):
        env.set_backpressure(*levels)
        rng = env.rng
        a = line_of(index, 1)
        await preload(env, a, 1)
        target = dsec(a, 1)

        mark = len(env.lookup_monitor.trace)
        rows = same_bank_sectors(target, 12, first_row=16 + 16 * index)
        for k, sector in enumerate(rows):
            p2.read(sector_addr(env, sector), cache=NO_ALLOC, txid=k % 4)
        await looked_up(env, rows[-1], mark)
        mark = len(env.lookup_monitor.trace)
        read = p0.read(addr(env, a, 1), cache=NO_ALLOC)
        await looked_up(env, target, mark)
        write = p1.write(addr(env, a, 1), [lane_image(rng)], cache=NO_ALLOC)
        await env.wait_txn(write)
        acknowledged = env.cycle
        await env.wait_txn(read)
        await env.drain()

        issued = commands(env, "RD", target)
        if not issued or issued[-1] < acknowledged:
            raise TestFailure("the read of sector 0x%x issued at %s, before the write was taken at cycle %d"
                              % (target, issued[-1:], acknowledged))
    await finish_dram(env)


@cocotb.test()
async def noalloc_write_to_writeback(dut):
    """a non-allocating write to a sector whose write-back is still queued, then a read of it"""
    env = await protocol_env(dut, 305)
    p0, p1 = env.ports[:2]
    for index, levels in zip((7, 13), PASSES):
        a, b, c = await pass_lines(env, levels, index, (0,))
        rng = env.rng
        stop = []
        cocotb.start_soon(steady_reads(env, (2, 3), stop))
        await env.clocks(100)

        await env.wait_txn(p0.write(addr(env, a, 0), [lane_image(rng)], cache=ALLOC))
        await env.wait_txn(p0.read(addr(env, b, 0), cache=ALLOC))
        since = len(env.dram_monitor.log)
        mark = len(env.lookup_monitor.trace)
        evict = p0.read(addr(env, c, 0), cache=ALLOC)
        await looked_up(env, dsec(c, 0), mark)
        mark = len(env.lookup_monitor.trace)
        write = p1.write(addr(env, a, 0), [lane_image(rng)], cache=NO_ALLOC)
        looked = await looked_up(env, dsec(a, 0), mark)
        await env.wait_txn(write)
        await env.wait_txn(p1.read(addr(env, a, 0), cache=ALLOC))
        await env.wait_txn(evict)
        stop.append(True)

        evicting = [lk for lk in env.model.lookups if lk.dsec == dsec(c, 0)][-1]
        if evicting.evicted_line != a:
            raise TestFailure("the model did not evict line 0x%x" % a)
        early = [cycle for cycle in commands(env, "WR", dsec(a, 0), since) if cycle <= looked]
        if early:
            raise TestFailure("the write-back of sector 0x%x issued at cycle %d, before the non-allocating write was "
                              "looked up at cycle %d" % (dsec(a, 0), early[0], looked))
    await finish_dram(env)


async def issue_pair(env, port, first, second, delay):
    """Two pairs of single-sector reads; the second pair is queued delay cycles after the first."""
    for a in first:
        port.read(a, cache=ALLOC)
    await env.clocks(delay)
    for a in second:
        port.read(a, cache=ALLOC)
    await env.requests_accepted([port])


@cocotb.test()
async def tag_bypass_back_to_back(dut):
    """back-to-back lookups of lines with a miss in flight, and a write to a line right after its eviction"""
    env = await protocol_env(dut, 306)
    p0 = env.ports[0]
    spacings = set()
    victim_gaps = []
    for index, levels in zip((8, 14), READY_ONLY):
        env.set_backpressure(*levels)
        rng = env.rng
        a, b, c, d = (line_of(index, tag) for tag in (1, 2, 3, 4))

        # a miss, then a write miss and a read of the same line in the next cycles
        p0.read(addr(env, a, 0), cache=ALLOC)
        p0.write(addr(env, b, 0), [lane_image(rng)], cache=ALLOC)
        p0.read(addr(env, b, 1), cache=ALLOC)
        await env.drain()

        # with A and B evicted, misses to both and reads of both after a gap. A pair queued later
        # than back to back leaves at least two idle lookup cycles, so the round with one cycle
        # between the pairs fills it with a miss to a line of another set.
        for round_index, delay in enumerate((1, 2, 3, None)):
            for line in (c, d):
                await env.wait_txn(p0.read(addr(env, line, 0), cache=ALLOC))
            mark = len(env.lookup_monitor.trace)
            first, second = (addr(env, a, 0), addr(env, b, 0)), (addr(env, b, 0), addr(env, a, 0))
            if delay is None:
                filler = addr(env, line_of((index + 4) % 16, 1 + round_index), 0)
                await issue_pair(env, p0, first + (filler,), second, 0)
            else:
                await issue_pair(env, p0, first, second, delay)
            await env.drain()
            cycles = [cycle for cycle, chan, sector, _ in env.lookup_monitor.trace[mark:]
                      if chan == 0 and sector in (dsec(a, 0), dsec(b, 0))]
            if len(cycles) != 4:
                raise TestFailure("%d lookups of lines 0x%x and 0x%x, 4 issued" % (len(cycles), a, b))
            spacings.add(tuple(later - earlier for earlier, later in zip(cycles, cycles[1:])))

        # a write to the victim line in the cycle after the write miss that evicts it. A request to a
        # sector whose write-back is not yet queued waits, so the write goes to a clean sector.
        v, w, x = (line_of(index + 1, tag) for tag in (1, 2, 3))
        for line in (v, w):
            await env.wait_txn(p0.write(addr(env, line, 0), [lane_image(rng)], cache=ALLOC))
        mark = len(env.lookup_monitor.trace)
        p0.write(addr(env, x, 0), [lane_image(rng)], cache=ALLOC)
        p0.write(addr(env, v, 1), [lane_image(rng)], cache=ALLOC)
        await env.drain()
        cycles = [cycle for cycle, chan, sector, _ in env.lookup_monitor.trace[mark:]
                  if chan == 0 and sector in (dsec(x, 0), dsec(v, 1))]
        victim_gaps.append(cycles[-1] - cycles[0])
        for tag in (4, 5):
            await env.wait_txn(p0.read(addr(env, line_of(index + 1, tag), 0), cache=ALLOC))

    env.dut._log.info("lookup spacings of the miss pairs and their reads %s, of the evicting miss and the victim "
                      "write %s", sorted(spacings), victim_gaps)
    if not any(s[0] == 1 and s[1] == 1 and s[2] == 1 for s in spacings):
        raise TestFailure("no round looked up both pairs in consecutive cycles: %s" % sorted(spacings))
    if not any(s[1] == 2 for s in spacings):
        raise TestFailure("no round looked up the second pair one cycle after the first: %s" % sorted(spacings))
    if 1 not in victim_gaps:
        raise TestFailure("the victim write was never looked up right after the evicting miss: %s" % victim_gaps)
    await finish_dram(env)


@cocotb.test()
async def join_at_retire(dut):
    """reads joining a miss around the cycle its fill retires, over 40 DRAM read delays"""
    env = await protocol_env(dut, 307)
    p0 = env.ports[0]
    monitor = env.lookup_monitor
    stream = 7

    async def miss_and_stream(a, offset, rl):
        """A miss to a, then reads of the same sector one a cycle from offset cycles after its address
        handshake. Returns the lookup cycles of those reads and the cycle of the miss's R beat, both
        counted from the cycle its DRAM data returned."""
        since = len(env.dram_monitor.log)
        mark = len(monitor.trace)
        miss = p0.read(addr(env, a, 0), cache=ALLOC)
        handshake = await accepted(env, p0)
        await env.clocks(max(0, offset - (env.cycle - handshake)))
        for _ in range(stream):
            p0.read(addr(env, a, 0), cache=ALLOC)
        await env.wait_txn(miss)
        answered = env.cycle
        await env.drain()
        reads = commands(env, "RD", dsec(a, 0), since)
        if len(reads) != 1:
            raise TestFailure("sector 0x%x read %d times from DRAM for one miss" % (dsec(a, 0), len(reads)))
        data = reads[0] + rl
        lookups = [cycle for cycle, chan, sector, _ in monitor.trace[mark:] if chan == 0 and sector == dsec(a, 0)]
        if len(lookups) != stream + 1:
            raise TestFailure("%d lookups of sector 0x%x, %d issued" % (len(lookups), dsec(a, 0), stream + 1))
        return [cycle - data for cycle in lookups[1:]], answered - data

    for index, levels in zip((2, 15), READY_ONLY):
        env.set_backpressure(*levels)
        await set_read_latency(env, SET_A_RL)

        # place the stream so that it meets the DRAM data halfway through the sweep. A refresh can
        # delay the data of a calibration miss and so place the stream late, so the run whose data
        # came soonest after the stream of three is taken.
        first = []
        for tag in (50, 51, 52):
            calibration, _ = await miss_and_stream(line_of(index, tag), 40, SET_A_RL)
            first.append(calibration[0])
        offset = 40 + 22 - max(first)
        covered, answers = set(), []
        for delay in range(40):
            await env.clocks(20)
            await set_read_latency(env, SET_A_RL + delay)
            offsets, answered = await miss_and_stream(line_of(index, 1 + delay), offset, SET_A_RL + delay)
            covered.update(offsets)
            answers.append(answered)

        # the fill retires between its DRAM data and the R beat of the miss
        missing = [k for k in range(min(answers) + 1) if k not in covered]
        env.dut._log.info("join_at_retire: reads looked up from %d to %d cycles after the DRAM data of their miss, "
                          "which was answered %d to %d cycles after it", min(covered), max(covered),
                          min(answers), max(answers))
        if missing:
            raise TestFailure("no read was looked up %s cycles after the DRAM data of its miss" % missing)
    await finish_dram(env)


@cocotb.test()
async def target_list_full(dut):
    """nine reads to one missing sector, then 33 misses to distinct lines, with 200-cycle DRAM reads"""
    env = await protocol_env(dut, 308, cpu=0x3F00, acc=0xC000)
    await set_read_latency(env, SET_A_RL + DRAM_DELAY)
    p0 = env.ports[0]
    for pass_index, levels in enumerate(PASSES):
        env.set_backpressure(*levels)
        a = line_of(6, 1 + 4 * pass_index)
        for k in range(9):
            p0.read(addr(env, a, 2), txid=k % 4, cache=ALLOC)
        for k in range(33):
            p0.read(addr(env, line_of(k % 16, 2 + 4 * pass_index + k // 16), 0), txid=k % 4, cache=ALLOC)
        await env.drain()
    await finish_dram(env)


@cocotb.test()
async def victim_in_flight(dut):
    """a miss whose victim way still waits for its fill, with and without accelerator traffic"""
    env = await protocol_env(dut, 309, accel_ports=0b1100)
    rl = SET_A_RL + DRAM_DELAY
    await set_read_latency(env, rl)
    p0 = env.ports[0]
    tag_model = env.lookup_monitor.caches[0]
    for pass_index, levels in enumerate(PASSES):
        env.set_backpressure(*levels)
        runs = []
        for run, index in enumerate((1 + 2 * pass_index, 2 + 2 * pass_index)):
            a, b, c = (line_of(index, tag) for tag in (1, 2, 3))
            done = []
            if run:
                cocotb.start_soon(accelerators(env, index, done))
                await env.clocks(50)
            since = len(env.dram_monitor.log)
            first_event = len(tag_model.events)
            for line in (a, b, c):
                p0.read(addr(env, line, 0), cache=ALLOC)
            await env.requests_accepted([p0])
            while p0.outstanding:
                await RisingEdge(dut.clk)

            # B must still hit and A miss again
            for line in (b, a):
                await env.wait_txn(p0.read(addr(env, line, 0), cache=ALLOC))
            done.append(True)
            await env.drain()

            fill_a = commands(env, "RD", dsec(a, 0), since)
            fill_c = commands(env, "RD", dsec(c, 0), since)
            if len(fill_c) != 1 or not fill_a or fill_c[0] < fill_a[0] + rl:
                raise TestFailure("line 0x%x fetched at %s, before the fill of 0x%x (fetched at %s) returned"
                                  % (c, fill_c, a, fill_a))
            cpu = [(line >> 4, victim, None if evicted is None else evicted >> 4)
                   for accel, line, victim, evicted in tag_model.events[first_event:] if not accel]
            if cpu[2] != (3, cpu[0][1], 1):
                raise TestFailure("the model did not give line 0x%x the way of line 0x%x: %s" % (c, a, cpu))
            # the scheduler may issue the fills of A and B in either order
            fills = [d >> 2 >> 4 for _, chan, cmd, d in env.dram_monitor.log[since:]
                     if chan == 0 and cmd == "RD" and d >> 2 in (a, b, c)]
            fills[:2] = sorted(fills[:2])
            if fills != [1, 2, 3, 1]:
                raise TestFailure("CPU fills at the DRAM pins %s, expected lines A and B, then C, then A" % fills)
            runs.append((fills, cpu))
        if runs[0] != runs[1]:
            raise TestFailure("CPU fills and evictions differ with accelerator traffic: %s and %s" % tuple(runs))
    await finish_dram(env)


async def accelerators(env, index, done):
    """Allocating reads from port 2 and non-allocating writes from port 3, each to lines of its own."""
    b = env.build
    reads = [line_of(index, 20 + k) for k in range(10)]
    writes = [line_of(index, 30 + k) for k in range(10)]
    rng = env.stream_rng("accelerators", index)
    count = 0
    while not done:
        if env.ports[2].outstanding < 4:
            env.ports[2].read(dram_addr(b, 0, rng.choice(reads), rng.randrange(4)), cache=ALLOC, txid=count % 4)
        if env.ports[3].outstanding < 4:
            env.ports[3].write(dram_addr(b, 0, rng.choice(writes), rng.randrange(4)), [lane_image(rng)],
                               cache=NO_ALLOC, txid=count % 4)
        count += 1
        await env.clocks(rng.randrange(1, 4))


@cocotb.test()
async def two_writes_one_sector(dut):
    """two non-allocating writes to one sector queued behind row misses, then a read of it"""
    env = await protocol_env(dut, 310)
    p0, p2 = env.ports[0], env.ports[2]
    for pass_index, levels in enumerate(PASSES):
        env.set_backpressure(*levels)
        rng = env.rng
        for variant, second_strb in enumerate((None, 0x00FF_FF00)):
            a = line_of(10 + variant, 1 + pass_index)
            await preload(env, a, 3)
            target = dsec(a, 3)
            since = len(env.dram_monitor.log)
            rows = same_bank_sectors(target, 12, first_row=64 + 16 * (2 * pass_index + variant))
            for k, sector in enumerate(rows):
                p2.write(sector_addr(env, sector), [lane_image(rng)], cache=NO_ALLOC, txid=k % 4)
            p0.write(addr(env, a, 3), [lane_image(rng)], cache=NO_ALLOC)
            strbs = None if second_strb is None else [second_strb]
            second = p0.write(addr(env, a, 3), [lane_image(rng)], strbs=strbs, cache=NO_ALLOC)
            await env.wait_txn(second)
            taken = env.cycle
            await env.wait_txn(p0.read(addr(env, a, 3), cache=NO_ALLOC))
            await env.drain()
            written = commands(env, "WR", target, since)
            if len(written) != 2 or written[0] < taken:
                raise TestFailure("sector 0x%x written at %s, the second write was taken at cycle %d"
                                  % (target, written, taken))
    await finish_dram(env)


async def note_completion(env, txn):
    await txn.done.wait()
    txn.completed_at = env.cycle


@cocotb.test()
async def noalloc_write_behind_atomic(dut):
    """a non-allocating full write to the sector of a non-allocating atomic miss whose DRAM read is held, in each slice"""
    env = await protocol_env(dut, 311)
    rl = SET_A_RL + DRAM_DELAY
    await set_read_latency(env, rl)
    b = env.build
    p0, p1, p2 = env.ports[:3]
    figures = []
    for pass_index, levels in enumerate(PASSES):
        env.set_backpressure(*levels)
        rng = env.rng
        for slice_index in range(SLICES):
            chan = SLICES * pass_index + slice_index
            for queued, (size, opcode) in enumerate(((2, 1), (3, 6))):
                line = line_of(12 + queued, 1 + pass_index)
                sector = rng.randrange(4)
                target = dsec(line, sector)
                initial = lane_image(rng)
                await env.dram_backdoor(chan, target, 1, data=initial)
                since = len(env.dram_monitor.log)

                # in the second case the atomic's read waits behind row misses in its bank
                if queued:
                    rows = same_bank_sectors(target, 12, first_row=64 + 16 * (2 * pass_index + slice_index))
                    for k, other in enumerate(rows):
                        p2.read(dram_addr(b, chan, other >> 2, other & 3), cache=NO_ALLOC, txid=k % 4)
                    await env.requests_accepted([p2])

                # atomic miss, then the full write once the atomic is looked up and, in the first case, its read has issued
                mask = (1 << (8 << size)) - 1
                operand = rng.getrandbits(8 << size)
                mark = len(env.lookup_monitor.trace)
                atomic = p0.write(dram_addr(b, chan, line, sector, 8), [operand << 64], size=size, user=opcode,
                                  cache=NO_ALLOC)
                await looked_up(env, target, mark, chan=chan)
                if not queued:
                    for _ in range(2000):
                        if commands(env, "RD", target, since, chan):
                            break
                        await RisingEdge(dut.clk)
                mark = len(env.lookup_monitor.trace)
                write = p1.write(dram_addr(b, chan, line, sector), [lane_image(rng)], cache=NO_ALLOC)
                write_looked = await looked_up(env, target, mark, chan=chan)
                for txn in (atomic, write):
                    cocotb.start_soon(note_completion(env, txn))
                await env.wait_txn(atomic)
                await env.wait_txn(write)
                await env.clocks(1)

                for _ in range(2000):
                    if commands(env, "WR", target, since, chan):
                        break
                    await RisingEdge(dut.clk)
                else:
                    raise TestFailure("channel %d: sector 0x%x never written to DRAM" % (chan, target))
                reads = commands(env, "RD", target, since, chan)
                writes = commands(env, "WR", target, since, chan)
                case = "channel %d sector 0x%x, %s" % (chan, target, "read queued" if queued else "read issued")

                # the write must have met the atomic's miss before its data returned
                if len(reads) != 1:
                    raise TestFailure("%s: %d DRAM reads for the atomic and the write, 1 expected" % (case, len(reads)))
                data_back = reads[0] + rl
                if write_looked >= data_back or atomic.completed_at <= write_looked:
                    raise TestFailure("%s: the write was looked up at cycle %d, the DRAM data returned at %d and the "
                                      "atomic completed at %d, so the write did not meet the miss"
                                      % (case, write_looked, data_back, atomic.completed_at))
                if queued == (reads[0] < write_looked):
                    raise TestFailure("%s: the atomic's read issued at cycle %d and the write was looked up at %d"
                                      % (case, reads[0], write_looked))

                # atomic first, the write joins its entry and one whole-sector write follows the fill
                if atomic.old != atomic.expected_old or atomic.expected_old != initial >> 64 & mask:
                    raise TestFailure("%s: old value 0x%x, model 0x%x, DRAM before 0x%x"
                                      % (case, atomic.old, atomic.expected_old, initial >> 64 & mask))
                if len(writes) != 1 or writes[0] < data_back:
                    raise TestFailure("%s: DRAM writes at %s, one expected after the read data at cycle %d"
                                      % (case, writes, data_back))
                if write.completed_at < data_back:
                    raise TestFailure("%s: the write was acknowledged at cycle %d, before the atomic's DRAM data "
                                      "returned at %d" % (case, write.completed_at, data_back))
                figures.append("%s: RD %d, write looked up %d, data %d, atomic B %d, write B %d, WR %d"
                               % (case, reads[0], write_looked, data_back, atomic.completed_at, write.completed_at,
                                  writes[0]))

                await env.wait_txn(p0.read(dram_addr(b, chan, line, sector), cache=NO_ALLOC))
                await env.drain()
    for entry in figures:
        env.dut._log.info("noalloc_write_behind_atomic: %s", entry)
    await finish_dram(env)
