import cocotb

from glg_env import TestFailure, part_line_addr
from glg_model.addrmap import SLVERR
from glg_model.model import half_granules
from rsv_env import ERR_STATUS, STATUS, RsvEnv
from rsv_stim import cache_mode, mode, one_slot_table, rand_data
from test_rsv_top import measure_leads, setup

ERR_ADDR_LO = 0x048
ERR_ADDR_HI = 0x04C
ERR_COUNT_SLVERR = 0x054
ERR_SLVERR = 1 << 1
HANDOVER_BUSY = 1 << 16


async def clear_errors(env):
    await env.apb.write_ok(ERR_STATUS, 0xFF)
    await env.apb.write_ok(ERR_COUNT_SLVERR, 0)


async def slverr_log(env):
    """(ERR_STATUS, ERR_COUNT_SLVERR, logged address, SOURCE) a few cycles after the last response."""
    await env.clocks(4)
    status = await env.apb.read_ok(ERR_STATUS)
    count = await env.apb.read_ok(ERR_COUNT_SLVERR)
    high = await env.apb.read_ok(ERR_ADDR_HI)
    low = await env.apb.read_ok(ERR_ADDR_LO)
    return status, count, (high & 0xFF) << 32 | low, high >> 16 & 0x1F


async def handover_over(env, part, limit=200):
    for _ in range(limit):
        if not await env.apb.read_ok(STATUS) & HANDOVER_BUSY << part:
            env.model.end_handover(part)
            return
        await env.clocks(16)
    raise TestFailure("hand-over of partition %d never ended" % part)


@cocotb.test()
async def poisoned_fill_handed_to_scratchpad(dut):
    """a fill with a DRAM read error in way 15, which a frame start then hands to the scratchpad: a best-effort read and a reserved read of that scratchpad sector both get SLVERR with RUSER[0], each counted as one SLVERR event"""
    env = RsvEnv(dut, (0,), seed=71)
    b = env.build
    old = cache_mode(8)
    await setup(env, {0: one_slot_table((0,))}, modes={0: old}, reserved=(0,))
    await measure_leads(env, 0, 0)
    cpu = env.be[2]

    # sector 1 of partition line 5 misses and fills way 15 of set 5 (the highest LRU rank after
    # reset), half 1 failing in DRAM
    line, sector, half = 5, 1, 1
    addr = part_line_addr(b, 0, line, sector)
    target = env.model.decode(2, addr)
    await dram_write(env, target, rand_data(env.rng))
    await dram_error(env, target, 1 << half)
    fill = cpu.read(addr, cache=0b1111)
    await fill.done.wait()
    await env.drain()
    if not fill.beats or fill.beats[0][1] != SLVERR:
        env.errors.append("the allocating read of the failing sector was not answered SLVERR")

    # every way to the scratchpad; the row keeps the poison code of the failing half
    new = cache_mode(16)
    await env.program_part(0, mode=new)
    await env.frame()
    env.model.begin_handover(0, old, new)
    await handover_over(env, 0)
    row = 15 * b.sets + line % b.sets
    scratch_addr = env.scratch(0, 4 * row + sector)
    env.model.poison_granules(env.model.decode(2, scratch_addr), half_granules(half))

    cases = []
    await clear_errors(env)
    be_read = cpu.read(scratch_addr)
    await be_read.done.wait()
    await env.drain()
    status, count, logged, source = await slverr_log(env)
    be_resp = [(resp, poison) for _, resp, poison in be_read.beats]
    if be_resp != [(SLVERR, 1)] or not status & ERR_SLVERR or count != 1 or logged != scratch_addr or source != 2:
        cases.append("best-effort read of scratchpad 0x%x (row %d, half %d poisoned by the fill): (RRESP, RUSER) %s, "
                     "ERR_STATUS 0x%x, ERR_COUNT_SLVERR %d, ERR_ADDR 0x%x SOURCE %d; SLVERR with RUSER[0], SLVERR "
                     "set, a count of 1 and 0x%x from port 2 expected"
                     % (scratch_addr, row, half, be_resp, status, count, logged, source, scratch_addr))

    rsv_read = env.drivers[0].read(scratch_addr)
    await env.drain()
    before = count
    status, count, logged, source = await slverr_log(env)
    if count != before + 1 or not status & ERR_SLVERR:
        cases.append("reserved read of scratchpad 0x%x after it: planned %s, ERR_STATUS 0x%x, ERR_COUNT_SLVERR %d, "
                     "one more than the %d before expected"
                     % (scratch_addr, [(p.resp, p.poison) for p in rsv_read.beats], status, count, before))
    env.dut._log.info("make -C dv/top_rsv, poisoned_fill_handed_to_scratchpad: scratchpad sector 0x%x, %d wrong",
                      scratch_addr, len(cases))
    await env.check_dram()
    env.errors += cases
    env.check()


@cocotb.test()
async def reserved_read_in_handover_counted(dut):
    """a reserved read of a row in hand-over gets SLVERR at the reserved latency and is one SLVERR event of its port, and so is a best-effort read of the row issued with it, each logged with its beat address"""
    env = RsvEnv(dut, (0,), seed=73)
    b = env.build
    old = mode(split=8, cpu_mask=0x0F00, acc_mask=0xF000)
    new = mode(split=12, cpu_mask=0x3000, acc_mask=0xC000)
    await setup(env, {0: one_slot_table((0,))}, modes={0: old}, reserved=(0,))
    await measure_leads(env, 0, 0)
    cpu = env.be[2]

    # a dirty line in way 11 of every set, so that the walk runs long
    for line in range(b.sets):
        txn = cpu.write(part_line_addr(b, 0, line), [rand_data(env.rng) for _ in range(4)], length=3, cache=0b1111)
        await txn.done.wait()
    await env.drain()
    await clear_errors(env)

    await env.program_part(0, mode=new)
    await env.frame()
    env.model.begin_handover(0, old, new)
    # a reserved read and a best-effort read of one row in hand-over, issued together while the walk runs
    row = 11 * b.sets + b.sets - 1
    rsv_addr, be_addr = env.scratch(0, 4 * row + 1), env.scratch(0, 4 * row + 2)
    rsv_read = env.drivers[0].read(rsv_addr)
    be_read = cpu.read(be_addr)
    await env.drain()
    status, count, logged, source = await slverr_log(env)
    planned = [(p.resp, p.poison) for p in rsv_read.beats]
    seen = [resp for _, resp, _ in be_read.beats]
    await handover_over(env, 0)
    if planned != [(SLVERR, False)]:
        env.errors.append("the model does not refuse row %d in hand-over: %s" % (row, planned))
    if (seen != [SLVERR] or not status & ERR_SLVERR or count != 2
            or (logged, source) not in ((rsv_addr, 0), (be_addr, 2))):
        env.errors.append("reserved read of 0x%x (handshake in cycle %s) and best-effort read of 0x%x, both in row %d "
                          "in hand-over: best-effort RRESP %s, ERR_STATUS 0x%x, ERR_COUNT_SLVERR %d, ERR_ADDR 0x%x "
                          "SOURCE %d; SLVERR, SLVERR set, a count of 2 and either beat address from its port expected"
                          % (rsv_addr, rsv_read.handshake, be_addr, row, seen, status, count, logged, source))
    await env.check_dram()
    env.check()


async def dram_write(env, target, data):
    await backdoor(env, target, 1, data=data)


async def dram_error(env, target, halves):
    await backdoor(env, target, 2, halves=halves)


async def backdoor(env, target, op, data=0, halves=0):
    """The DRAM model backdoor of one channel for one clock, and the reference model after it."""
    dut, b = env.dut, env.build
    chan = target.chan

    def set_field(name, value, width):
        sig = getattr(dut, name)
        mask = ((1 << width) - 1) << (width * chan)
        sig.value = int(sig.value) & ~mask | (value << (width * chan)) & mask

    await env.clocks(1)
    set_field("dram_bd_dsec", target.dsec, b.dsec_bits)
    set_field("dram_bd_data", data, 256)
    set_field("dram_bd_poison", 0, 2)
    set_field("dram_bd_halves", halves, 2)
    set_field("dram_bd_op", op, 2)
    await env.clocks(1)
    set_field("dram_bd_op", 0, 2)
    env.model.dram_backdoor(chan, target.dsec, op, data, 0, halves)
