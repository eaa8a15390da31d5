import os

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from glg_env import TestFailure
from glg_model.params import SCRATCH_BASE
from rsv_env import RsvEnv
from rsv_load import BeLoad, DramActivity, dram_region, latency_summary, reserved_stream, scratch_region
from rsv_stim import cache_mode, one_slot_table, rand_data
from test_rsv_top import check_quiet, clear_counters, measure_leads, report_bubbles, setup

RESERVED = (0, 1, 2, 3)
BEST_EFFORT = tuple(range(4, 12))
# reserved sectors per port and direction; four ports in both directions make 100,000
SECTORS = int(os.environ.get("GLG_RSV_SECTORS", "12500"))
# best-effort load includes cached DRAM-space traffic that misses in a few sets
BE_DRAM = True
# half of every partition is scratchpad and half is cache
LOAD_SPLIT = 8


class ChannelReads:
    """Cycles with read data at the pins of every channel, so fills are seen on each."""

    def __init__(self, env):
        self.env = env
        self.cycles = [0] * env.build.chans
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            value = int(dut.dram_rvalid.value)
            if value:
                for c in range(len(self.cycles)):
                    self.cycles[c] += value >> c & 1


@cocotb.test()
async def latency_under_full_load(dut):
    """exact reserved latencies in four partitions while eight best-effort ports saturate, misses refill on all eight channels and refresh runs"""
    env = RsvEnv(dut, RESERVED, seed=404, full=True)
    tables = {p: one_slot_table((p, None, p)) for p in RESERVED}
    modes = {part: cache_mode(LOAD_SPLIT) for part in RESERVED}
    await setup(env, tables, modes=modes, reserved=RESERVED)
    await measure_leads(env, 0, 0)
    loads = []
    for i, p in enumerate(BEST_EFFORT):
        part = i % 4
        reads = scratch_region(env, part, 4096 + 256 * i, 128)
        writes = scratch_region(env, (part + 1) % 4, 8192 + 256 * i, 128)
        if BE_DRAM:
            reads += dram_region(env, 32 * i, 16)
            writes += dram_region(env, 32 * i + 16, 16)
        loads.append(BeLoad(env, p, reads, writes))
    if BE_DRAM:
        reached = {env.model.decode(p, a).chan for load in loads for _, r, w, _ in load.classes for a in r + w
                   if a < SCRATCH_BASE}
        if reached != set(range(env.build.chans)):
            raise TestFailure("the best-effort DRAM regions reach channels %s only" % sorted(reached))
    for load in loads:
        await load.fill()
    for p in RESERVED:
        for n in range(0, 1024, 256):
            env.drivers[p].write(env.scratch(p, n), [rand_data(env.rng) for _ in range(256)])
    await env.drain()
    await clear_counters(env, RESERVED)
    for t in env.timing.values():
        t.read_latencies.clear()
        t.write_latencies.clear()

    start = env.cycle
    activity = DramActivity(env)
    fills = ChannelReads(env)
    for load in loads:
        cocotb.start_soon(load.run())
    streams = [cocotb.start_soon(reserved_stream(env, p, p, 0, 1024, 1024, SECTORS,
                                                  env.stream_rng("reserved", p))) for p in RESERVED]
    for s in streams:
        await s
    while not all(t.idle() for t in env.timing.values()):
        await env.clocks(1)
    for load in loads:
        load.stop()
    await env.drain(limit=60000)
    fills.running = False
    if BE_DRAM:
        activity.finish()
        env.dut._log.info("read data cycles per channel during the load %s", fills.cycles)
        if not all(fills.cycles):
            env.errors.append("no fill on channels %s" % [c for c, n in enumerate(fills.cycles) if not n])
    summary = latency_summary(env, RESERVED)
    env.dut._log.info("%d cycles: reserved reads %d (latency %d to %d), writes %d (latency %d to %d), "
                      "best-effort requests %d", env.cycle - start, *summary, sum(load.issued for load in loads))
    if summary[1:3] != (16, 16) or summary[4:6] != (12, 12):
        env.errors.append("reserved latency not exact: %s" % (summary,))
    await check_quiet(env, RESERVED, "under full load")
    report_bubbles(env, RESERVED, "under full load")
    await env.check_dram()
    env.check()
