import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from glg_env import TestFailure
from glg_model import GlgModel, SlotTable
from glg_model.bank import operand_granules, reserved_after_atomic
from glg_model.params import SECTOR_BYTES
from pkg_layout import bank_cmd_fields, rsv_req_fields, unpack, width
from rsv_env import SCRUB_INTERVAL, RsvEnv
from rsv_stim import rand_data
from test_rsv_top import setup

BANK_RMW, BANK_RMW_WRITE = 2, 3
RMW_GAP_ATOMIC = 4
FULL_STRB = (1 << SECTOR_BYTES) - 1


class QuadMonitor:
    """Reserved writes and RMW commands at one quadrant's bank inputs, by bank cycle. A
    command at the bank input in cycle t is performed on bank cycle t + 1."""

    def __init__(self, env, part, quad):
        self.env = env
        self.quad = env.dut.u_mss.g_part[part].u_partition.u_bank.g_quad[quad].u_quad
        row_w = len(self.quad.rsv) - width(rsv_req_fields(0))
        self.cmd = bank_cmd_fields(row_w)
        self.rsv = rsv_req_fields(row_w)
        self.rsv_writes = []
        self.atomics = []
        self.open = None
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            await ReadOnly()
            bank = self.env.cycle + 1
            if int(self.quad.rsv_valid.value):
                rsv = unpack(self.rsv, int(self.quad.rsv.value))
                if rsv["write"]:
                    self.rsv_writes.append(dict(rsv, bank=bank))
            if int(self.quad.cmd_valid.value):
                cmd = unpack(self.cmd, int(self.quad.cmd.value))
                if cmd["op"] == BANK_RMW:
                    self.open = dict(cmd, read=bank) if cmd["amo"] else None
                elif cmd["op"] == BANK_RMW_WRITE and self.open is not None:
                    self.atomics.append(dict(self.open, write=bank))
                    self.open = None


def first_free(schedule, quad, cycle):
    while schedule.owner(cycle, quad) is not None:
        cycle += 1
    return cycle


@cocotb.test()
async def atomic_progress_under_rewrites(dut):
    """atomics from two ports finish within the bound while a reserved port rewrites their operand before every free cycle"""
    env = RsvEnv(dut, (0, 1), seed=61)
    # port 0 owns rotating slot 0 and port 1 slots 1 and 2, so each quadrant has one free
    # cycle in four, and it comes right after port 0's grant of that quadrant
    table = SlotTable.fixed((0, 1, 1, None))
    await setup(env, {0: table}, reserved=(0, 1))
    await env.apb.write_ok(SCRUB_INTERVAL, 0)
    rng = env.rng
    sector = env.scratch(0, 77)
    target = env.model.decode(2, sector)
    monitor = QuadMonitor(env, 0, target.quad)

    # the reference order is rebuilt from bank cycles, so the port checkers see unknown data
    order = GlgModel(env.build)
    initial = rand_data(rng)
    order.write(2, sector, initial, FULL_STRB)
    txn = env.be[2].write(sector, [initial], cache=0)
    while not txn.done.is_set():
        await env.clocks(1)
    env.model.sector(target.key).known = False

    # a reserved port writes the whole sector on every grant it has there
    stream = [rand_data(rng) for _ in range(200)]
    for data in stream:
        env.drivers[0].write(sector, [data])
    await env.clocks(60)

    # atomics to one 8-byte word, some 4-byte ones to its lower half, from two ports
    issued = {2: [], 3: []}
    for i in range(24):
        for p in (2, 3):
            size = 3 if i % 3 else 2
            op = rng.choice((1, 1, 2, 3, 4, 5, 6, 7))
            data = rand_data(rng)
            if op == 7 and rng.random() < 0.5:
                # compare value likely to match: one of the reserved port's values
                word = stream[rng.randrange(len(stream))] >> 64 & ((1 << (8 << size)) - 1)
                data = data & ~(((1 << (8 << size)) - 1) << 64) | word << 64
            txn = env.be[p].write(sector + 8, [data], length=0, size=size, user=op, cache=0)
            issued[p].append((txn, op, size, data))
    for p in (2, 3):
        for txn, *_ in issued[p]:
            while not txn.done.is_set():
                await env.clocks(1)
                if env.cycle > 20000:
                    raise TestFailure("atomic from port %d not done by cycle %d" % (p, env.cycle))
    await env.drain()
    readback = env.be[3].read(sector, cache=0)
    await env.drain()

    # every atomic writes on the first free bank cycle at least four after its read
    schedule = env.schedules.parts[0]
    q = target.quad
    for w in monitor.rsv_writes:
        if schedule.owner(w["bank"], q) != w["port"]:
            env.errors.append("reserved write of port %d on bank cycle %d owned by %s"
                              % (w["port"], w["bank"], schedule.owner(w["bank"], q)))
    rsv_at = {w["bank"]: w for w in monitor.rsv_writes if w["row"] == target.row}
    late = 0
    for a in monitor.atomics:
        bound = first_free(schedule, q, a["read"] + RMW_GAP_ATOMIC)
        if a["write"] != bound:
            env.errors.append("atomic of port %d read on bank cycle %d writes on %d, expected %d"
                              % (a["src"]["port"], a["read"], a["write"], bound))
        late += a["write"] - 1 in rsv_at
    if len(monitor.atomics) != 48:
        env.errors.append("%d atomics seen at the bank, 48 issued" % len(monitor.atomics))
    # the stimulus: every free cycle from the first atomic to the last follows a reserved write
    if monitor.atomics:
        span = range(monitor.atomics[0]["read"], monitor.atomics[-1]["write"] + 1)
        missed = [b for b in span if schedule.owner(b, q) is None and b - 1 not in rsv_at]
        if missed:
            env.errors.append("%d free cycles without a reserved write before them, first %d"
                              % (len(missed), missed[0]))
    dut._log.info("%d atomics, %d of them right after a reserved write to their operand", len(monitor.atomics), late)

    # replay in bank order, each atomic ahead of the reserved writes ordered after it; per
    # port, the bank sees atomics in issue order
    events = [(w["bank"], 0, w) for w in rsv_at.values()]
    for a in monitor.atomics:
        operand = operand_granules(a["strb"], a["amo_dword"])
        after = [b for b, w in rsv_at.items() if reserved_after_atomic(a["write"], operand, b, w["gmask"])]
        events.append((min(after + [a["write"]]), -1, a))
    taken = {2: 0, 3: 0}
    for _, kind, e in sorted(events, key=lambda x: (x[0], x[1])):
        if kind == 0:
            order.write(2, sector, e["data"], sum(0xF << 4 * g for g in range(8) if e["gmask"] >> g & 1))
            continue
        p = e["src"]["port"]
        if p not in taken or taken[p] >= len(issued[p]):
            env.errors.append("atomic from port %d at the bank has no issued transaction" % p)
            continue
        txn, op, size, data = issued[p][taken[p]]
        taken[p] += 1
        resp, old = order.atomic(p, sector + 8, op, 0, size, data)
        if (txn.resp, txn.old) != (resp, old):
            env.errors.append("atomic %d of port %d (op %d, size %d): BRESP %d old 0x%x, expected %d and 0x%x"
                              % (taken[p] - 1, p, op, 1 << size, txn.resp, txn.old, resp, old))
    got = readback.beats[0][0] if readback.beats else None
    want = order.sector(order.decode(2, sector).key).value()
    if got != want:
        env.errors.append("sector after the run 0x%x, expected 0x%x" % (got or 0, want))
    env.check()
