import cocotb
from cocotb.triggers import ClockCycles

from test_dram import (BANKS, DSEC_W, ROW_REF, ROW_SHIFT, SET_A, Env, Request, bank_of, feed,
                       settled_env)

# pipeline allowance for "issued at once"
REFRESH_SLACK = 8


def column_commands(env, write):
    return [c for c in env.commands if c[1] == "col" and c[2] == int(write)]


@cocotb.test()
async def test_row_hits_at_tccd(dut):
    """Row-hit reads queued in one bank issue every t_ccd_l cycles, the first t_rcd after ACT."""
    env = await settled_env(dut, 11, cycles=400)
    env.record = True

    # one row of one bank, all queued before the first command can issue
    row = 5
    group = 3
    sectors = [(row << ROW_SHIFT) | (group << 6) | col for col in range(24)]
    assert len({bank_of(s) for s in sectors}) == 1
    for dsec in sectors:
        env.push(Request(False, dsec))
    await env.drain()
    env.check()

    bank = bank_of(sectors[0])
    acts = [c[0] for c in env.commands if c[1] == "row" and c[2] == 0 and c[3] == bank]
    reads = [c[0] for c in column_commands(env, False)]
    assert len(acts) == 1, f"{len(acts)} activates for one row"
    assert len(reads) == len(sectors)
    assert reads[0] - acts[0] == SET_A["t_rcd"], \
        f"first read {reads[0] - acts[0]} cycles after ACT, t_rcd is {SET_A['t_rcd']}"
    gaps = [b - a for a, b in zip(reads, reads[1:])]
    assert all(gap == SET_A["t_ccd_l"] for gap in gaps), \
        f"read spacing {gaps}, t_ccd_l is {SET_A['t_ccd_l']}"


@cocotb.test()
async def test_refresh_idle_on_time(dut):
    """On an idle channel every per-bank refresh issues when it falls due."""
    env = Env(dut, SET_A, seed=12)
    env.record = True
    await env.start()
    period = SET_A["t_refipb"]
    await ClockCycles(dut.clk, 2000 + 20 * period)
    env.check()

    refreshes = [c[0] for c in env.commands if c[1] == "row" and c[2] == ROW_REF]
    assert len(refreshes) > BANKS + 10, f"only {len(refreshes)} refreshes"
    # start-up refreshes every bank once, and refresh timing restarts after the last of them
    start = refreshes[BANKS - 1]
    for index, cycle in enumerate(refreshes[BANKS:BANKS + 10], start=1):
        due = start + index * period
        assert due <= cycle <= due + REFRESH_SLACK, \
            f"refresh {index} after start-up at {cycle - start} cycles, due at {index * period}"


@cocotb.test()
async def test_write_drain_under_reads(dut):
    """Writes reaching the high watermark drain while reads keep the read queue full."""
    env = await settled_env(dut, 13, cycles=400)
    env.record = True
    rng = env.rng

    # reads fill their queue first, then writes far from the reads arrive, so nothing
    # forwards or promotes and only the watermark can start the writes
    high = SET_A["wr_high"]
    low = SET_A["wr_low"]
    write_rows = 1 << (DSEC_W - ROW_SHIFT - 1)

    def read():
        return Request(False, rng.randrange(write_rows << ROW_SHIFT))

    for _ in range(64):
        env.push(read())
    for index in range(high):
        dsec = ((write_rows + index) << ROW_SHIFT) | rng.randrange(1 << ROW_SHIFT)
        env.push(Request(True, dsec, rng.getrandbits(256)))
    await feed(env, read, 3000, depth=len(env.pending) + 40)
    feeding_ended = env.cycle
    await env.drain()
    env.check()

    early = [c for c in column_commands(env, True) if c[0] < feeding_ended]
    assert len(early) >= high - low, \
        f"{len(early)} writes issued while reads were queued, drain from {high} to {low} expected"
