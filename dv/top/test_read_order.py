import cocotb

from chan_stim import handover_idle
from glg_env import TestFailure
from mode_steps import cache_modes
from test_protocol import set_read_latency
from test_top import ALLOC, dram_addr, finish_dram, scratch, started

READ_LATENCY = 150


@cocotb.test()
async def read_burst_behind_misses(dut):
    """past 64 read sectors on one port, a burst of ID 1 whose first sector is ready early waits behind three bursts of ID 0 that miss in the cache or hold the slots it needs, and every beat returns"""
    env = await started(dut, 221, backpressure=False)
    env.monitor_lookups()
    await cache_modes(env)
    await handover_idle(env)
    await set_read_latency(env, READ_LATENCY)
    b, port = env.build, env.ports[0]

    # 2 + 6 + 55 sectors of ID 0, then 8 of ID 1 in the other partition
    reads = [port.read(dram_addr(b, 0, 40), length=1, cache=ALLOC, txid=0),
             port.read(dram_addr(b, 1, 52), length=5, cache=ALLOC, txid=0),
             port.read(scratch(0, 64), length=54, txid=0),
             port.read(scratch(1, 64), length=7, txid=1)]
    await finish_dram(env)
    for txn in reads:
        if len(txn.beats) != txn.length + 1:
            raise TestFailure("read of 0x%x id %d: %d of %d beats" % (txn.addr, txn.id, len(txn.beats), txn.length + 1))
    env.dut._log.info("make -C dv/top, read_burst_behind_misses: %d R beats of 4 reads at RL %d, port idle by cycle %d",
                      sum(len(txn.beats) for txn in reads), READ_LATENCY, env.cycle)
