from collections import Counter

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from glg_env import NETLIST, TestFailure, dram_line_addr
from glg_model.params import SLICES
from mode_steps import HANDOVER_BUSY_BIT, HANDOVER_STATUS, STATUS, Modes, cache_mode, handover_done

ALLOC = 0b1111
NO_ALLOC = 0b0011

HANDOVER_IRQ_EN = 0x038
ERR_STATUS = 0x040
ERR_IRQ_EN = 0x044
ERR_ADDR_LO = 0x048
ERR_ADDR_HI = 0x04C
ERR_COUNT_DRAM_ERR = 0x060
ERR_DRAM = 1 << 4


def chunk_chan(build, x):
    """Channel of 2 KiB chunk x of DRAM linear space."""
    c = build.chan_log2
    fold = 0
    while x:
        fold ^= x & ((1 << c) - 1)
        x >>= c
    return fold


def chan_addr(build, chan, line, sector=0, byte=0):
    """DRAM linear address of a byte of channel-local line `line` of a channel."""
    return dram_line_addr(build, chan, line, sector) + byte


def slice_unit(env, part, slice_index):
    try:
        return env.dut.u_mss.g_part[part].u_partition.g_slice[slice_index].u_cache
    except AttributeError as exc:
        raise TestFailure("slice %d of partition %d not found below the top: %s" % (slice_index, part, exc))


class PinWatch:
    """Walk steps of every slice as they leave its compare stage, edges of HANDOVER_BUSY and of the
    error interrupt, and the column commands and data cycles of every channel, sampled every cycle.
    A netlist run watches only the pins, and asking it for walk steps or hand-over edges fails."""

    def __init__(self, env):
        self.env = env
        b = env.build
        self.internal = not NETLIST
        self.tags = [slice_unit(env, k, s).u_tag for k in range(b.parts) for s in range(SLICES)] if self.internal else []
        self.steps = [[] for _ in range(b.chans)]
        self.handover_edges = [[] for _ in range(b.parts)]
        self.irq_edges = []
        self.levels = None
        self.data = [0] * b.chans
        self.col = [0] * b.chans
        self.both_busy = [0] * b.parts
        self.last_col = [None] * b.chans
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        b = self.env.build
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            cycle = self.env.cycle
            bus = int(dut.dram_rvalid.value) | int(dut.dram_wvalid.value)
            col = int(dut.dram_col_valid.value)
            for c in range(b.chans):
                self.data[c] += bus >> c & 1
                if col >> c & 1:
                    self.col[c] += 1
                    self.last_col[c] = cycle
            for k in range(b.parts):
                if col >> (SLICES * k) & 3 == 3:
                    self.both_busy[k] += 1
            for c, tag in enumerate(self.tags):
                if int(tag.c_valid.value) and int(tag.c_advance.value) and int(tag.c_walk.value):
                    self.steps[c].append(cycle)
            handover = int(dut.u_mss.handover_busy.value) if self.internal else 0
            levels = [handover >> k & 1 for k in range(b.parts)] + [int(dut.irq_error.value)]
            edges = self.handover_edges + [self.irq_edges]
            for n, level in enumerate(levels):
                if self.levels is None or level != self.levels[n]:
                    edges[n].append((cycle, level))
            self.levels = levels

    def snapshot(self):
        return list(self.data)

    @staticmethod
    def period(edges, start):
        """(first cycle high, first cycle low again) of the first high period that is under way
        at or begins after start; None for what has not happened."""
        level = 0
        for cycle, new in edges:
            if cycle > start:
                break
            level = new
        rise = start if level else None
        for cycle, new in edges:
            if cycle <= start:
                continue
            if new and rise is None:
                rise = cycle
            elif not new and rise is not None:
                return rise, cycle
        return rise, None

    def inside(self, what):
        if not self.internal:
            raise TestFailure("%s not visible in a netlist run" % what)

    def walk_ends(self, part, start, steps):
        """For each slice of a partition, the cycle after its walk step number `steps` from start on
        left the compare stage (None before), and the steps taken so far."""
        self.inside("walk steps")
        ends, taken = [], []
        for s in range(SLICES):
            mine = [cycle for cycle in self.steps[SLICES * part + s] if cycle > start]
            ends.append(mine[steps - 1] + 1 if len(mine) >= steps else None)
            taken.append(len(mine))
        return ends, taken

    def handover_end(self, part, start):
        self.inside("HANDOVER_BUSY edges")
        return self.period(self.handover_edges[part], start)[1]

    def first_irq(self, start):
        return self.period(self.irq_edges, start)[0]

    async def one_walk_done(self, start, steps):
        """Wait until slice 1 of partition 0 has taken its walk steps from start on while slice 0 has
        not; fail if slice 0 finishes first or neither within 40,000 cycles."""
        while True:
            ends, _ = self.walk_ends(0, start, steps)
            if ends[1] is not None and ends[0] is None:
                return
            if ends[0] is not None or self.env.cycle - start > 40000:
                raise TestFailure("slice 0 walked until cycle %s and slice 1 until %s, the stimulus wants slice 1 first"
                                  % (ends[0], ends[1]))
            await RisingEdge(self.env.dut.clk)

    async def frame_start_in_handover(self):
        """A frame start pulse; returns its cycle and whether HANDOVER_BUSY of partition 0 was still
        high in the cycle after it."""
        pin, _ = await self.env.pulse("frame_start")
        await self.env.clocks(2)
        return pin, self.period(self.handover_edges[0], pin + 1)[0] == pin + 1


async def handover_idle(env, limit=40000):
    start = env.cycle
    await env.clocks(4)
    busy = ((1 << env.build.parts) - 1) << HANDOVER_BUSY_BIT
    while await env.apb.read_ok(STATUS) & busy:
        if env.cycle - start > limit:
            raise TestFailure("a hand-over still runs %d cycles after cycle %d" % (limit, start))
        await env.clocks(16)


async def flush_caches(env):
    """Every way leaves the cache, so every dirty sector reaches DRAM and the model's DRAM image is whole."""
    modes = Modes(env)
    for part in range(env.build.parts):
        await modes.part(part, cache_mode(16, 0, 0))
    await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)
    await modes.frame()
    for part in range(env.build.parts):
        await handover_done(env, part, limit=40000)
    await env.apb.write_ok(HANDOVER_STATUS, 0xFFFF)


def per_chan(env, start=0):
    """Column commands of every channel in the DRAM monitor's log from a position on: (reads, writes)."""
    reads, writes = Counter(), Counter()
    for _, chan, cmd, _ in env.dram_monitor.log[start:]:
        (writes if cmd == "WR" else reads)[chan] += 1
    chans = range(env.build.chans)
    return [reads[c] for c in chans], [writes[c] for c in chans]
