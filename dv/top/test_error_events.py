import cocotb

from glg_env import TestFailure
from glg_model.regs import CHAN_SOURCE
from test_top import (NO_ALLOC, REG_ERR_ADDR_HI, REG_ERR_ADDR_LO, REG_ERR_STATUS,
                      REG_SCRUB_INTERVAL, Sequential, cached, find_sram, finish_dram, lane_image,
                      scratch, started)

REG_ERR_COUNT_SLVERR = 0x054
REG_ERR_COUNT_DRAM_ERR = 0x060
STATUS_SLVERR = 1 << 1
STATUS_DRAM_ERR = 1 << 4
CODE_W = 39
POISON_CODE = 0x7F << 32


async def error_log(env):
    status = await env.apb.read_ok(REG_ERR_STATUS)
    slverr = await env.apb.read_ok(REG_ERR_COUNT_SLVERR)
    high = await env.apb.read_ok(REG_ERR_ADDR_HI)
    addr = await env.apb.read_ok(REG_ERR_ADDR_LO) | (high & 0xFF) << 32
    return status, slverr, addr, high >> 16 & 0x1F


@cocotb.test()
async def uncached_dram_error_events(dut):
    """uncached reads of DRAM sectors with a read error on one half: each R beat is SLVERR with
    RUSER[0], a DRAM_ERR event of its channel and a SLVERR event of the port"""
    env = await cached(dut, 191)
    seq = Sequential(env)
    reads = []
    for line, halves in ((0x7B, 1), (0x7C, 2)):
        bad = seq.addr(line, 1)
        target = env.model.decode(0, bad)
        await env.dram_backdoor(target.chan, target.dsec, 2, halves=halves)
        reads.append((bad, target.chan))

    for n, (bad, chan) in enumerate(reads):
        txn = await seq.rd(bad, cache=NO_ALLOC)
        if not txn.expected[0][1].poison:
            raise TestFailure("the model expects a clean read of 0x%x" % bad)
        await env.clocks(4)
        status, slverr, logged, source = await error_log(env)
        dram = await env.apb.read_ok(REG_ERR_COUNT_DRAM_ERR)
        env.dut._log.info("read %d of 0x%x: ERR_STATUS 0x%x, ERR_COUNT_SLVERR %d, "
                          "ERR_COUNT_DRAM_ERR %d, ERR_ADDR 0x%x from source %d",
                          n, bad, status, slverr, dram, logged, source)
        if status & (STATUS_SLVERR | STATUS_DRAM_ERR) != STATUS_SLVERR | STATUS_DRAM_ERR:
            raise TestFailure("ERR_STATUS 0x%x after an uncached read with a DRAM read error" % status)
        if (slverr, dram) != (n + 1, n + 1):
            raise TestFailure("ERR_COUNT_SLVERR %d and ERR_COUNT_DRAM_ERR %d after %d reads"
                              % (slverr, dram, n + 1))
        # the channel reports the read before its data reaches the port
        if (logged, source) != (bad & ~31, CHAN_SOURCE + chan):
            raise TestFailure("ERR_ADDR 0x%x from source %d, expected the channel's 0x%x from %d"
                              % (logged, source, bad & ~31, CHAN_SOURCE + chan))
        await env.apb.write_ok(REG_ERR_STATUS, 0x1F)
    await finish_dram(env)


@cocotb.test()
async def scratchpad_poison_read_events(dut):
    """reads of a scratchpad granule that holds the poison code log no ECC event, so the port's
    SLVERR event is the first error, with the beat address of every read"""
    env = await started(dut, 193)
    await env.apb.write_ok(REG_SCRUB_INTERVAL, 0)
    port = env.ports[0]
    addr = scratch(1, 37)
    await env.wait_txn(port.write(addr, [lane_image(env.rng)]))
    target = env.model.decode(0, addr)
    granule = 5
    mem = find_sram(dut, target.part, target.quad, granule // 2)
    shift = CODE_W * (granule % 2)
    word = int(mem[target.row].value) & ~(((1 << CODE_W) - 1) << shift)
    mem[target.row].value = word | POISON_CODE << shift
    env.model.poison_granules(target, 1 << granule)
    await env.clocks(2)

    for n, (beat, size) in enumerate(((addr, 5), (addr + 16, 3), (addr + 20, 2))):
        txn = await env.wait_txn(port.read(beat, size=size))
        if not txn.expected[0][1].poison:
            raise TestFailure("the model expects a clean read of 0x%x" % beat)
        await env.clocks(4)
        status, slverr, logged, source = await error_log(env)
        env.dut._log.info("read %d of 0x%x: ERR_STATUS 0x%x, ERR_COUNT_SLVERR %d, ERR_ADDR 0x%x "
                          "from source %d", n, beat, status, slverr, logged, source)
        if (status, slverr, logged, source) != (STATUS_SLVERR, n + 1, beat, 0):
            raise TestFailure("ERR_STATUS 0x%x, ERR_COUNT_SLVERR %d, ERR_ADDR 0x%x from source %d, "
                              "expected 0x%x, %d, 0x%x from port 0"
                              % (status, slverr, logged, source, STATUS_SLVERR, n + 1, beat))
        await env.apb.write_ok(REG_ERR_STATUS, 0x1F)
    await env.drain()
