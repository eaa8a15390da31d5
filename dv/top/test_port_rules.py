import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan_stim import ERR_ADDR_HI, ERR_ADDR_LO, ERR_COUNT_DRAM_ERR, ERR_DRAM, ERR_IRQ_EN, ERR_STATUS, chan_addr
from glg_env import TestFailure, derived_rng
from glg_model.addrmap import SLVERR
from glg_model.regs import CHAN_RESET_WORDS, CHAN_SOURCE
from mode_steps import cache_modes
from pkg_layout import TIMING_FIELDS, pack, unpack
from test_protocol import set_read_latency
from test_top import ALLOC, NO_ALLOC, lane_image, scratch, started

ERR_COUNT_SLVERR = 0x054
ERR_SLVERR = 1 << 1
LONG_RL = 150


async def preload_dram(env, addrs, rng):
    """Random contents for the DRAM sectors of the given addresses, written through the backdoor."""
    for addr in addrs:
        target = env.model.decode(0, addr)
        await env.dram_backdoor(target.chan, target.dsec, 1, data=lane_image(rng))


async def preload_scratch(env, port, part, first, count, rng):
    txn = env.ports[port].write(scratch(part, first), [lane_image(rng) for _ in range(count)])
    await env.wait_txn(txn)


async def all_done(env, txns, bound, what):
    """Every transaction done within bound cycles of now, or a failure naming what is missing."""
    start = env.cycle
    while not all(t.done.is_set() for t in txns):
        await RisingEdge(env.dut.clk)
        if env.cycle - start > bound:
            env.check()
            missing = ["id %d at 0x%x: %d of %d beats" % (t.id, t.addr, len(t.beats), t.length + 1)
                       for t in txns if not t.done.is_set()]
            raise TestFailure("%s: not done within %d cycles (watchdog), outstanding %s"
                              % (what, bound, "; ".join(missing)))
    env.check()
    return env.cycle - start


# read sectors past 64 with a burst of another id

@cocotb.test()
async def read_sectors_past_64_other_id(dut):
    """one port: two allocating DRAM read misses, a 55-beat scratchpad read on id 0 and an 8-beat scratchpad read on id 1 (71 sectors) with RL 150; every beat returns with the model's data in per-id order"""
    env = await started(dut, 401, backpressure=False)
    b, rng = env.build, env.rng
    await cache_modes(env)
    first_miss = [chan_addr(b, 0, 64 + 16 * 3, s) for s in range(2)]
    second_miss = [chan_addr(b, 1, 64 + 16 * 5, 0) + 32 * s for s in range(6)]
    await preload_dram(env, first_miss + second_miss, rng)
    await preload_scratch(env, 2, 0, 0, 55, rng)
    await preload_scratch(env, 2, 1, 0, 8, rng)
    await set_read_latency(env, LONG_RL)

    port = env.ports[0]
    txns = [
        port.read(first_miss[0], length=1, txid=0, cache=ALLOC),
        port.read(second_miss[0], length=5, txid=0, cache=ALLOC),
        port.read(scratch(0, 0), length=54, txid=0),
        port.read(scratch(1, 0), length=7, txid=1),
    ]
    took = await all_done(env, txns, 3000, "71 read sectors on port 0")
    env.dut._log.info("make -C dv/top, read_sectors_past_64_other_id: 71 sectors in 4 bursts returned in %d cycles "
                      "with RL %d", took, LONG_RL)
    await env.drain()
    await env.check_dram_model()


@cocotb.test()
async def read_sectors_past_64_random(dut):
    """rounds of random bursts on one port with RL 150: missing DRAM reads (allocating or not) and scratchpad reads on one id, then a scratchpad burst of another id that takes the port past 64 read sectors; every beat returns with the model's data in per-id order"""
    env = await started(dut, 402, backpressure=False)
    b = env.build
    rng = derived_rng(env.seed, "bursts")
    await cache_modes(env)
    await preload_scratch(env, 2, 0, 0, 128, rng)
    await preload_scratch(env, 3, 1, 0, 128, rng)

    # fresh lines every time, so that each DRAM read misses, two lines a burst inside one chunk
    rounds = []
    next_line = [64] * b.chans
    for _ in range(12):
        first, second = rng.sample(range(4), 2)
        plans = []
        for _ in range(rng.randrange(1, 4)):
            chan = rng.randrange(b.chans)
            line = next_line[chan]
            next_line[chan] += 2
            length = rng.randrange(1, 9)
            addrs = [chan_addr(b, chan, line) + 32 * s for s in range(length)]
            plans.append((addrs[0], length, first, rng.choice((ALLOC, NO_ALLOC)), addrs))
        target = rng.randrange(48, 64)
        while sum(plan[1] for plan in plans) < target:
            length = min(rng.randrange(4, 40), target - sum(plan[1] for plan in plans))
            plans.append((scratch(rng.randrange(b.parts), rng.randrange(0, 128 - length)), length, first, NO_ALLOC, []))
        length = rng.randrange(66 - sum(plan[1] for plan in plans), 33)
        plans.append((scratch(rng.randrange(b.parts), rng.randrange(0, 128 - length)), length, second, NO_ALLOC, []))
        rounds.append(plans)
    await preload_dram(env, [a for plans in rounds for plan in plans for a in plan[4]], rng)
    await set_read_latency(env, LONG_RL)

    env.ports[0].set_backpressure(0.0, 0.1)
    figures = []
    for n, plans in enumerate(rounds):
        txns = [env.ports[0].read(addr, length=length - 1, txid=txid, cache=cache)
                for addr, length, txid, cache, _ in plans]
        sectors = sum(plan[1] for plan in plans)
        took = await all_done(env, txns, 4000, "round %d, %d read sectors in %d bursts on port 0" % (n, sectors, len(plans)))
        figures.append("%d sectors in %d cycles" % (sectors, took))
    env.dut._log.info("make -C dv/top, read_sectors_past_64_random: RL %d, rounds of %s", LONG_RL, ", ".join(figures))
    await env.drain()
    await env.check_dram_model()


# read beats answered SLVERR behind the port

async def clear_errors(env):
    await env.apb.write_ok(ERR_STATUS, 0xFF)
    await env.apb.write_ok(ERR_COUNT_SLVERR, 0)
    await env.apb.write_ok(ERR_COUNT_DRAM_ERR, 0)
    await env.clocks(4)


async def error_log(env):
    """(ERR_STATUS, ERR_COUNT_SLVERR, ERR_COUNT_DRAM_ERR, logged address, SOURCE, irq_error)."""
    await env.clocks(4)
    status = await env.apb.read_ok(ERR_STATUS)
    slverr = await env.apb.read_ok(ERR_COUNT_SLVERR)
    dram_err = await env.apb.read_ok(ERR_COUNT_DRAM_ERR)
    high = await env.apb.read_ok(ERR_ADDR_HI)
    low = await env.apb.read_ok(ERR_ADDR_LO)
    await ReadOnly()
    irq = int(env.dut.irq_error.value)
    await RisingEdge(env.dut.clk)
    return status, slverr, dram_err, (high & 0xFF) << 32 | low, high >> 16 & 0x1F, irq


def slverr_beats(txn):
    """Beats the model expects as SLVERR with poison, and beats seen so."""
    expected = sum(1 for _, exp in txn.expected if exp is not None and exp.poison)
    seen = sum(1 for _, resp, poison in txn.beats if resp == SLVERR and poison)
    return expected, seen


@cocotb.test()
async def dram_error_port_event(dut):
    """an uncached read of a DRAM sector failing on one half or both: SLVERR with RUSER[0], and the port's error event sets ERR_STATUS.SLVERR, counts one in ERR_COUNT_SLVERR and raises irq_error, beside the channel's DRAM_ERR event"""
    env = await started(dut, 403, backpressure=False)
    b, rng = env.build, env.rng
    await env.apb.write_ok(ERR_IRQ_EN, ERR_SLVERR)
    cases = []
    for n, halves in enumerate((1, 2, 3, 1)):
        chan, port = n % b.chans, n % b.ports
        await clear_errors(env)
        addr = chan_addr(b, chan, 96 + 16 * n, n % 4)
        target = env.model.decode(port, addr)
        await env.dram_backdoor(target.chan, target.dsec, 1, data=lane_image(rng))
        await env.dram_backdoor(target.chan, target.dsec, 2, halves=halves)
        txn = await env.wait_txn(env.ports[port].read(addr, cache=NO_ALLOC))
        status, slverr, dram_err, logged, source, irq = await error_log(env)
        expected, seen = slverr_beats(txn)
        # the channel's event comes with the DRAM data and the port's with the R beat, so either
        # may be logged first, and both carry this sector's address
        wrong = []
        if expected != 1 or seen != 1:
            wrong.append("RRESP SLVERR with RUSER[0] on %d beats, the model expects %d" % (seen, expected))
        if not status & ERR_SLVERR or not status & ERR_DRAM:
            wrong.append("ERR_STATUS 0x%x, SLVERR and DRAM_ERR expected" % status)
        if slverr != 1 or dram_err != 1:
            wrong.append("ERR_COUNT_SLVERR %d and ERR_COUNT_DRAM_ERR %d, 1 and 1 expected" % (slverr, dram_err))
        if logged != addr or source not in (port, CHAN_SOURCE + chan):
            wrong.append("ERR_ADDR 0x%x SOURCE %d, 0x%x from port %d or channel %d (%d) expected"
                         % (logged, source, addr, port, chan, CHAN_SOURCE + chan))
        if not irq:
            wrong.append("irq_error low with ERR_IRQ_EN.SLVERR set")
        if wrong:
            cases.append("port %d read of 0x%x (channel %d, read error on halves %d): %s"
                         % (port, addr, chan, halves, "; ".join(wrong)))
    env.dut._log.info("make -C dv/top, dram_error_port_event: 4 uncached reads of failing DRAM sectors, %d wrong",
                      len(cases))
    if cases:
        raise TestFailure("\n".join(cases))
    await env.drain()
    await env.check_dram_model()


@cocotb.test()
async def dram_error_burst_events(dut):
    """bursts of several beats, some of whose sectors fail in DRAM: an uncached burst, an allocating burst that fills poison and its re-read from the cache; one SLVERR event per SLVERR beat"""
    env = await started(dut, 404, backpressure=False)
    b, rng = env.build, env.rng
    await cache_modes(env)
    cases = []
    for n, (cache, failing, rereads) in enumerate(((NO_ALLOC, (1, 4, 6), 0), (ALLOC, (0, 5), 1),
                                                   (NO_ALLOC, (2, 3, 7), 0))):
        chan, port = (2 * n + 1) % b.chans, n % b.ports
        await clear_errors(env)
        addrs = [chan_addr(b, chan, 128 + 16 * n) + 32 * s for s in range(8)]
        await preload_dram(env, addrs, rng)
        keys = [(env.model.decode(port, a).chan, env.model.decode(port, a).dsec) for a in addrs]
        before = [env.model.dram_fetches[key] for key in keys]
        for s in failing:
            target = env.model.decode(port, addrs[s])
            await env.dram_backdoor(target.chan, target.dsec, 2, halves=rng.choice((1, 2, 3)))
        txns = [await env.wait_txn(env.ports[port].read(addrs[0], length=7, cache=cache))]
        for _ in range(rereads):
            txns.append(await env.wait_txn(env.ports[port].read(addrs[0], length=7, cache=cache)))
        status, slverr, dram_err, logged, source, irq = await error_log(env)
        expected = sum(slverr_beats(t)[0] for t in txns)
        seen = sum(slverr_beats(t)[1] for t in txns)
        wrong = []
        if seen != expected or expected != len(failing) * (1 + rereads):
            wrong.append("%d SLVERR beats with RUSER[0], the model expects %d" % (seen, expected))
        if not status & ERR_SLVERR:
            wrong.append("ERR_STATUS 0x%x without SLVERR" % status)
        if slverr != expected:
            wrong.append("ERR_COUNT_SLVERR %d after %d SLVERR beats" % (slverr, expected))
        failed_reads = sum(env.model.dram_fetches[keys[s]] - before[s] for s in failing)
        if dram_err != failed_reads:
            wrong.append("ERR_COUNT_DRAM_ERR %d after %d failing DRAM reads" % (dram_err, failed_reads))
        if logged >> 5 not in [addrs[s] >> 5 for s in failing]:
            wrong.append("ERR_ADDR 0x%x is no failing sector" % logged)
        if wrong:
            cases.append("port %d, %d-beat %s read of 0x%x (channel %d) read %d times, failing beats %s: %s"
                         % (port, 8, "allocating" if cache == ALLOC else "uncached", addrs[0], chan, 1 + rereads,
                            list(failing), "; ".join(wrong)))
    env.dut._log.info("make -C dv/top, dram_error_burst_events: 3 bursts of 8 beats with failing sectors, %d wrong",
                      len(cases))
    if cases:
        raise TestFailure("\n".join(cases))
    await env.drain()
    await env.check_dram_model()


# dram start-up after reset

def timing_of(words):
    """t_ras, t_wr and wl from TIMING0 to TIMING5."""
    return {"t_ras": words[0] >> 16 & 0xFF, "t_wr": words[3] & 0xFF, "wl": words[3] >> 24 & 0xFF}


def startup_wait(words):
    t = timing_of(words)
    return max(t["t_ras"], t["wl"] + 1 + t["t_wr"])


class PinLog:
    """Commands at the DRAM pins of every channel and the level of rst_n, per cycle. Each sample
    holds what the block drives in that cycle, which the next rising edge samples."""

    def __init__(self, env):
        self.env = env
        self.commands = [[] for _ in range(env.build.chans)]
        self.reset_cycles = []
        self.on_command = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut, chans = self.env.dut, self.env.build.chans
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            if not int(dut.rst_n.value):
                self.reset_cycles.append(cycle)
            row_valid, col_valid = int(dut.dram_row_valid.value), int(dut.dram_col_valid.value)
            if not (row_valid or col_valid):
                continue
            cmd, row_bank = int(dut.dram_row_cmd.value), int(dut.dram_row_bank.value)
            write, ap = int(dut.dram_col_write.value), int(dut.dram_col_ap.value)
            col_bank = int(dut.dram_col_bank.value)
            for c in range(chans):
                if row_valid >> c & 1:
                    name = ("ACT", "PRE", "REF", "ROW3")[cmd >> (2 * c) & 3]
                    self.note(c, cycle, name, row_bank >> (4 * c) & 15)
                if col_valid >> c & 1:
                    name = ("WR" if write >> c & 1 else "RD") + ("A" if ap >> c & 1 else "")
                    self.note(c, cycle, name, col_bank >> (4 * c) & 15)

    def note(self, chan, cycle, name, bank):
        self.commands[chan].append((cycle, name, bank))
        if self.on_command is not None:
            self.on_command(chan, cycle, name, bank)

    def since(self, chan, cycle):
        return [c for c in self.commands[chan] if c[0] > cycle]


def startup_errors(log, chan, reset_end, wait):
    """The start-up sequence of one channel after the last reset cycle reset_end: the first PRE no
    earlier than wait cycles later, PRE to banks 0 to 15 in order, one REF to every bank, then the
    first ACT, with no column command before it."""
    commands = log.since(chan, reset_end)
    acts = [n for n, c in enumerate(commands) if c[1] == "ACT"]
    if not acts:
        return ["no ACT after the reset ending in cycle %d (commands %s)" % (reset_end, commands[:4])]
    before = commands[:acts[0]]
    errors = []
    shown = ", ".join("%s %d @%d" % (name, bank, cycle - reset_end) for cycle, name, bank in before[:40])
    if not before or before[0][1] != "PRE" or before[0][0] - reset_end < wait:
        first = before[0] if before else commands[acts[0]]
        errors.append("first command %s to bank %d %d cycles after the reset, a PRE no earlier than %d expected"
                      % (first[1], first[2], first[0] - reset_end, wait))
    precharges = [(name, bank) for _, name, bank in before[:16]]
    if precharges != [("PRE", bank) for bank in range(16)]:
        errors.append("the first 16 commands are not PRE to banks 0 to 15 in order")
    # refresh runs on its own once the sequence is done, so later REFs may come before the first ACT
    refreshes = [(name, bank) for _, name, bank in before[16:32]]
    if sorted(refreshes) != [("REF", bank) for bank in range(16)]:
        errors.append("the 16 commands after the precharges are not one REF to each bank")
    if errors:
        errors.append("sequence (command, bank, cycles after the reset): %s, then ACT @%d"
                      % (shown, commands[acts[0]][0] - reset_end))
    return errors


def dram_timing_handles(env, words):
    """Sets the timing of every channel's DRAM model in the testbench to the register words."""
    for chan in range(env.build.chans):
        handle = env.dut.dram_timing[chan]
        fields = unpack(TIMING_FIELDS, int(handle.value))
        names = [name for name, _ in TIMING_FIELDS]
        values = []
        for word in words[1:]:
            values += [word >> (8 * k) & 0xFF for k in range(4)]
        for name, value in zip(names[:16], values[:16]):
            fields[name] = value
        fields["t_rfcpb"] = words[5] & 0x3FF
        fields["ref_postpone"] = words[5] >> 16 & 0xF
        fields["age_cap"] = words[5] >> 24 & 0xFF
        fields["t_refipb"] = words[6] & 0xFFFF
        fields["wr_high"] = words[6] >> 16 & 0x3F
        fields["wr_low"] = words[6] >> 24 & 0x3F
        handle.value = pack(TIMING_FIELDS, fields)


async def touch_every_channel(env, line, rng):
    for chan in range(env.build.chans):
        env.ports[chan % env.build.ports].read(chan_addr(env.build, chan, line, rng.randrange(4)), cache=NO_ALLOC)
    await env.drain()


@cocotb.test()
async def dram_startup_after_reset(dut):
    """after the first reset, and after a reset that follows a programmed timing set, every channel precharges banks 0 to 15 in order no earlier than max(t_ras, wl + 1 + t_wr) after the reset, refreshes every bank once and only then activates"""
    env = await started(dut, 405, backpressure=False)
    b, rng = env.build, env.rng
    log = PinLog(env)
    wait = startup_wait(CHAN_RESET_WORDS[1:])
    cases = []

    # the first reset, already over; its last cycle is in the log only if the log started in time,
    # so a second reset with the reset values follows
    env.assert_reset()
    await env.clocks(8)
    env.release_reset()
    await env.clocks(1)
    reset_end = log.reset_cycles[-1]
    await env.wait_init()
    await touch_every_channel(env, 200, rng)
    for chan in range(b.chans):
        for error in startup_errors(log, chan, reset_end, wait):
            cases.append("reset with the reset timing set, channel %d: %s" % (chan, error))

    # a programmed set with longer t_ras and t_wr, traffic under it, then a reset, after which the
    # registers hold the reset values again
    programmed = list(CHAN_RESET_WORDS)
    programmed[1] = programmed[1] & ~(0xFF << 16 | 0xFF << 24) | 30 << 16 | 40 << 24
    programmed[4] = programmed[4] & ~0xFF | 24
    for chan in range(b.chans):
        await env.write_channel_timing(chan, programmed[1:])
    dram_timing_handles(env, programmed)
    await touch_every_channel(env, 240, rng)
    for n in range(16):
        env.ports[n % b.ports].write(chan_addr(b, n % b.chans, 300 + n), [lane_image(rng)], cache=NO_ALLOC)
    await env.drain()
    await env.clocks(200)
    env.assert_reset()
    dram_timing_handles(env, CHAN_RESET_WORDS)
    await env.clocks(8)
    env.release_reset()
    await env.clocks(1)
    reset_end = log.reset_cycles[-1]
    await env.wait_init()
    words = await env.read_channel_block(0)
    if words != list(CHAN_RESET_WORDS):
        cases.append("channel 0 registers %s after reset, the reset values expected" % [hex(w) for w in words])
    await touch_every_channel(env, 280, rng)
    for chan in range(b.chans):
        for error in startup_errors(log, chan, reset_end, wait):
            cases.append("reset after a programmed set, channel %d: %s" % (chan, error))

    env.dut._log.info("make -C dv/top, dram_startup_after_reset: two resets, start-up wait %d cycles, %d wrong",
                      wait, len(cases))
    if cases:
        raise TestFailure("\n".join(cases))


async def reset_after(env, log, chan, wanted, limit=4000):
    """Pulls rst_n low for the one cycle after the first command of a channel for which wanted(name)
    holds. Returns (cycle of that command, its bank)."""
    seen = []
    log.on_command = lambda c, cycle, name, bank: seen.append((cycle, bank)) if c == chan and wanted(name) else None
    start = env.cycle
    while not seen:
        await RisingEdge(env.dut.clk)
        if env.cycle - start > limit:
            log.on_command = None
            raise TestFailure("channel %d issued no matching command within %d cycles" % (chan, limit))
    log.on_command = None

    # the command was driven in the cycle before this one, and rst_n is low in this one only
    env.assert_reset()
    await RisingEdge(env.dut.clk)
    env.release_reset()
    return seen[0]


@cocotb.test()
async def dram_timing_across_reset(dut):
    """rst_n low for one cycle right after a WR without auto-precharge of an 8-sector write, and right after the ACT of a read: the PRE of that bank comes no earlier than wl + 1 + t_wr after the WR, and t_ras after the ACT, checked at the pins"""
    env = await started(dut, 406, backpressure=False)
    b, rng = env.build, env.rng
    log = PinLog(env)
    t = timing_of(CHAN_RESET_WORDS[1:])
    wait = startup_wait(CHAN_RESET_WORDS[1:])
    cases = []

    for round_index, chan in enumerate((0, b.chans - 1)):
        # an 8-sector write to one row, so that its first WR keeps the row open
        addr = chan_addr(b, chan, 320 + 16 * round_index)
        env.ports[0].write(addr, [lane_image(rng) for _ in range(8)], cache=NO_ALLOC)
        wr_cycle, bank = await reset_after(env, log, chan, lambda name: name == "WR")
        reset_end = log.reset_cycles[-1]
        await env.wait_init()
        await touch_every_channel(env, 400 + 16 * round_index, rng)
        pre = [c for c in log.since(chan, reset_end) if c[1] == "PRE" and c[2] == bank]
        if not pre or pre[0][0] - wr_cycle < t["wl"] + 1 + t["t_wr"]:
            cases.append("channel %d: WR to bank %d in cycle %d, rst_n low in cycle %d only, PRE of the bank %s "
                         "cycles after the WR, no earlier than wl + 1 + t_wr = %d expected"
                         % (chan, bank, wr_cycle, reset_end, pre[0][0] - wr_cycle if pre else "never",
                            t["wl"] + 1 + t["t_wr"]))
        for error in startup_errors(log, chan, reset_end, wait):
            cases.append("after the reset following a WR, channel %d: %s" % (chan, error))

        # a read that opens a row just before the reset
        addr = chan_addr(b, chan, 480 + 16 * round_index, 1)
        env.ports[1].read(addr, cache=NO_ALLOC)
        act_cycle, bank = await reset_after(env, log, chan, lambda name: name == "ACT")
        reset_end = log.reset_cycles[-1]
        await env.wait_init()
        await touch_every_channel(env, 560 + 16 * round_index, rng)
        pre = [c for c in log.since(chan, reset_end) if c[1] == "PRE" and c[2] == bank]
        if not pre or pre[0][0] - act_cycle < t["t_ras"]:
            cases.append("channel %d: ACT to bank %d in cycle %d, rst_n low in cycle %d only, PRE of the bank %s "
                         "cycles after the ACT, no earlier than t_ras = %d expected"
                         % (chan, bank, act_cycle, reset_end, pre[0][0] - act_cycle if pre else "never", t["t_ras"]))
        for error in startup_errors(log, chan, reset_end, wait):
            cases.append("after the reset following an ACT, channel %d: %s" % (chan, error))

    env.dut._log.info("make -C dv/top, dram_timing_across_reset: 4 one-cycle resets, %d wrong", len(cases))
    if cases:
        raise TestFailure("\n".join(cases))
