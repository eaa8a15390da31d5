"""Lockstep tests of the quadrant arbiters: upsets, a forced pick, the COMPARE self-test and
resets. They run with +glg_faults, which turns the no-mismatch assertions off."""

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge

from bank_env import QUADS, BankEnv
from pkg_layout import SAFE_TEST_FIELDS, pack
from test_bank import rand256, random_op

PART = 1
SAFE_TEST_COMPARE, SAFE_TEST_PARITY = 0, 1
SAFE_SCHED, SAFE_ARB = 0, 1
RSP_DEPTH = 8
# fields of the ARB compared vector below the open row, in the order of the specification
FIXED_BITS = 33


def pack_test(mode, group, part, index, quad=0):
    return pack(SAFE_TEST_FIELDS, {"valid": 1, "mode": mode, "group": group, "part": part, "quad": quad,
                                   "index": index})


def quad(dut, q):
    return dut.u_be_arb.g_quad[q].u_quad


class Monitor:
    """Samples the mismatch flags and arb_error at every falling edge and runs the actions
    armed for it. An action returns True once it has acted."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0
        self.error = {}
        self.mismatch = {}
        self.actions = []
        self.fired = {}
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.count += 1
            n = self.count
            self.error[n] = int(dut.arb_error.value)
            self.mismatch[n] = [int(quad(dut, q).mismatch.value) for q in range(QUADS)]
            waiting = []
            for name, action in self.actions:
                if action(n):
                    self.fired[name] = n
                else:
                    waiting.append((name, action))
            self.actions = waiting

    def arm(self, name, action):
        self.actions.append((name, action))

    def high(self, since=0):
        """Cycles with arb_error high, and with each quadrant's mismatch high."""
        error = [n for n, v in self.error.items() if v and n >= since]
        flags = [[n for n, v in self.mismatch.items() if v[q] and n >= since] for q in range(QUADS)]
        return error, flags


async def traffic(env, cycles, reserved=True):
    rng = env.rng
    rows = env.slice_rows(0)[:4] + env.slice_rows(1)[:4]
    for _ in range(cycles):
        for q in range(QUADS):
            if rng.random() < 0.7:
                random_op(env, q, rows, internal_share=0.3, hit_share=0.2)
            if reserved and rng.random() < 0.2:
                env.reserved(q, rng.choice(rows), rng.randrange(2), rng.getrandbits(8),
                             rand256(rng))
        await env.run(1)


async def start(dut, seed):
    env = BankEnv(dut, seed)
    await env.start(scrub_interval=20)
    env.random_owners(0.25, 499)
    env.throttle(6, 5)
    return env, Monitor(dut)


async def finish(env):
    # reserved accesses still queued need the owned cycles of the table
    await env.drain()
    env.finish()


def check_report(env, mon, q, x, since):
    """mismatch of quadrant q first high in x + 1, arb_error first high in x + 2, and no other
    quadrant flagged."""
    error, flags = mon.high(since)
    env.check(flags[q] and flags[q][0] == x + 1,
              f"q{q} mismatch first high in {flags[q][:3]}, expected {x + 1}")
    env.check(error and error[0] == x + 2, f"arb_error first high in {error[:3]}, expected {x + 2}")
    for other in range(QUADS):
        if other != q:
            env.check(not flags[other], f"q{other} mismatch high in {flags[other][:3]}")


async def fault_run(dut, seed, actions):
    """Traffic with the actions armed from its 100th cycle, and the cycle the first one acted."""
    env, mon = await start(dut, seed)
    since = mon.count + 1
    await traffic(env, 100)
    for name, action in actions:
        mon.arm(name, action)
    await traffic(env, 300)
    return env, mon, since, mon.fired[actions[0][0]]


async def upset(dut, seed, q, copy, field):
    pick = quad(dut, q).u_pick_copy if copy else quad(dut, q).u_pick

    def act(n):
        if field == "rd_inflight":
            value = int(pick.rd_inflight.value)
            # one credit fewer than true, so the main copy can only hold back
            if int(quad(dut, q).rrsp_count.value) + value >= RSP_DEPTH:
                return False
            pick.rd_inflight.value = value + 1
        else:
            handle = getattr(pick, field)
            handle.value = 1 - int(handle.value)
        return True

    env, mon, since, e = await fault_run(dut, seed, [("upset", act)])
    # a wrong main value in cycle e is compared in e + 2, a wrong copy value in e
    x = e if copy else e + 2
    dut._log.info("%s %s of q%d wrong from cycle %d, compared in %d", "copy" if copy else "main",
                  field, q, e, x)
    check_report(env, mon, q, x, since)
    await finish(env)


@cocotb.test()
async def upset_main_rd_inflight(dut):
    """A wrong read credit count in the main copy is reported at x + 1 and x + 2."""
    await upset(dut, 31, 1, False, "rd_inflight")


@cocotb.test()
async def upset_main_rr_cache_first(dut):
    """A flipped round-robin flop in the main copy is reported, and traffic completes."""
    await upset(dut, 32, 2, False, "rr_cache_first")


@cocotb.test()
async def upset_copy_rd_inflight(dut):
    """A wrong read credit count in the copy is reported, and traffic is unchanged."""
    await upset(dut, 33, 3, True, "rd_inflight")


@cocotb.test()
async def upset_copy_rr_cache_first(dut):
    """A flipped round-robin flop in the copy is reported, and traffic is unchanged."""
    await upset(dut, 34, 0, True, "rr_cache_first")


@cocotb.test()
async def upset_main_slice_turn(dut):
    """A flipped slice turn in the main copy is reported, and traffic completes."""
    await upset(dut, 38, 1, False, "slice_turn")


@cocotb.test()
async def upset_copy_slice_turn(dut):
    """A flipped slice turn in the copy is reported, and traffic is unchanged."""
    await upset(dut, 39, 2, True, "slice_turn")


async def forced_pick(dut, seed, q, name, value):
    """The main copy's pick held low for one cycle in which it picks is reported at the stated
    cycles, and the request is issued later."""
    pick = quad(dut, q).u_pick
    state = {}

    def force(n):
        if int(getattr(pick, name).value) != value:
            return False
        getattr(pick, name).value = Force(0)
        state["release"] = n + 1
        return True

    def release(n):
        if state.get("release") != n:
            return False
        getattr(pick, name).value = Release()
        return True

    env, mon, since, e = await fault_run(dut, seed, [("force", force), ("release", release)])
    dut._log.info("q%d %s forced low in cycle %d", q, name, e)
    check_report(env, mon, q, e + 2, since)
    await finish(env)


@cocotb.test()
async def forced_cache_pick(dut):
    """The main copy's pick of the slice 1 cache head held low for one cycle is reported at
    the stated cycles, and the head is issued later."""
    await forced_pick(dut, 40, 3, "pick_cache", 2)


@cocotb.test()
async def forced_lane_pick(dut):
    """The main copy's lane pick held low for one cycle in which it picks is reported at the
    stated cycles, and the lane request is issued later."""
    await forced_pick(dut, 35, 2, "pick_lane", 1)


@cocotb.test()
async def compare_self_test(dut):
    """COMPARE self-test of every bit of quadrant 2's vector under traffic: one mismatch in
    w + 3 and arb_error in w + 4. Indices outside it, other groups, partitions and modes
    flag nothing."""
    env, mon = await start(dut, 36)
    width = FIXED_BITS + env.row_w
    q = 2
    cases = [(q, pack_test(SAFE_TEST_COMPARE, SAFE_ARB, PART, q * width + bit))
             for bit in range(width)]
    cases += [(None, pack_test(SAFE_TEST_COMPARE, SAFE_ARB, PART, QUADS * width)),
              (None, pack_test(SAFE_TEST_COMPARE, SAFE_ARB, PART, 0xFFFF)),
              (None, pack_test(SAFE_TEST_COMPARE, SAFE_SCHED, PART, q * width)),
              (None, pack_test(SAFE_TEST_COMPARE, SAFE_ARB, 0, q * width)),
              (None, pack_test(SAFE_TEST_PARITY, SAFE_ARB, PART, q * width)),
              (0, pack_test(SAFE_TEST_COMPARE, SAFE_ARB, PART, 0)),
              (3, pack_test(SAFE_TEST_COMPARE, SAFE_ARB, PART, QUADS * width - 1))]
    state = {}

    def drive(n):
        # test is valid in one cycle n, the cycle w + 1 of the register block's request
        if "clear" in state:
            if state["clear"] == n:
                dut.test.value = 0
                del state["clear"]
                return True
            return False
        dut.test.value = state["value"]
        state["clear"] = n + 1
        state["valid"] = n
        return False

    await traffic(env, 50)
    for target, value in cases:
        state.clear()
        state["value"] = value
        mon.arm("test", drive)
        since = mon.count + 1
        await traffic(env, 8)
        w = state["valid"] - 1
        error, flags = mon.high(since)
        for other in range(QUADS):
            want = [w + 3] if other == target else []
            env.check(flags[other] == want,
                      f"test {value:#x}: q{other} mismatch high in {flags[other]}, expected {want}")
        want = [w + 4] if target is not None else []
        env.check(error == want, f"test {value:#x}: arb_error high in {error}, expected {want}")
    dut._log.info("self-test of %d bit indices of q%d", width, q)
    await finish(env)


def randomize(dut, rng):
    """Random values in every lockstep flop except the reported flags."""
    for q in range(QUADS):
        unit = quad(dut, q)
        for pick in (unit.u_pick, unit.u_pick_copy):
            for name in ("cmd_valid", "rmw_open", "rmw_open_row", "rr_cache_first", "scrub_wait",
                         "rd_inflight", "wr_inflight", "refuse_valid", "refuse_read", "slice_turn"):
                handle = getattr(pick, name)
                handle.value = rng.getrandbits(len(handle))
        for pipe in (unit.u_in_pipe, unit.u_rst_pipe, unit.u_out_pipe):
            pipe.stage.value = rng.getrandbits(len(pipe.stage))
        unit.u_cmp.rst_history.value = rng.getrandbits(len(unit.u_cmp.rst_history))
    dut.u_be_arb.test_q.value = rng.getrandbits(len(dut.u_be_arb.test_q))


@cocotb.test()
async def resets_no_false_alarm(dut):
    """Resets of 1, 2, 3 and 20 cycles in mid-traffic, plain and from a random state of the
    lockstep flops, raise no mismatch, and traffic after each is answered as before."""
    env, mon = await start(dut, 37)
    since = mon.count + 1
    for cycles in (1, 2, 3, 20):
        for random_state in (False, True):
            await traffic(env, 120)
            if random_state:
                randomize(dut, env.rng)
            await env.reset(cycles)
            env.random_owners(0.25, 499)
            await traffic(env, 120)
            await env.drain()
            error, flags = mon.high(since)
            env.check(not error and not any(flags),
                      f"reset of {cycles} cycles (random state {random_state}): arb_error "
                      f"{error[:3]}, mismatch {[f[:3] for f in flags]}")
    await finish(env)
    error, flags = mon.high(since)
    env.check(not error and not any(flags), "lockstep flag after the last reset")
    env.finish()


@cocotb.test()
async def compare_layout(dut):
    """The ARB compared vector of every quadrant holds each decision output and state flop at
    its place in the specification's layout, under traffic with both slices."""
    env, _ = await start(dut, 41)
    row_w = env.row_w
    seen = [0] * QUADS

    def fields(pick):
        read = lambda name: int(getattr(pick, name).value)
        pick_cache = read("pick_cache")
        rmw_open = read("rmw_open")
        refuse_valid = read("refuse_valid")
        return [
            (0, 1, read("cmd_valid")),
            (1, 1, read("pick_rmw_write")),
            (2, 1, read("pick_scrub")),
            (3, 1, read("pick_lane")),
            (4, 2, pick_cache),
            (6, 1, read("lane_pop")),
            (7, 2, read("cache_pop")),
            (9, 1, read("refuse_take")),
            (10, 1, read("refuse_rd_push")),
            (11, 1, read("refuse_wr_push")),
            (12, 1, rmw_open),
            (13, 1, refuse_valid),
            (14, 1, refuse_valid & read("refuse_read")),
            (15, 1, read("rr_cache_first")),
            (16, 1, read("slice_turn")),
            (17, 4, read("rd_inflight")),
            (21, 4, read("wr_inflight")),
            (25, 8, read("scrub_wait")),
            (33, row_w, read("rmw_open_row") if rmw_open else 0),
        ]

    async def sample():
        while True:
            await FallingEdge(dut.clk)
            for q in range(QUADS):
                pick = quad(dut, q).u_pick
                vector = int(pick.compare.value)
                env.check(len(pick.compare) == FIXED_BITS + row_w,
                          f"q{q} compared vector of {len(pick.compare)} bits")
                for base, width, value in fields(pick):
                    got = (vector >> base) & ((1 << width) - 1)
                    env.check(got == value, f"q{q} compare[{base + width - 1}:{base}] = {got:#x}, "
                              f"expected {value:#x}")
                seen[q] |= vector

    task = cocotb.start_soon(sample())
    await traffic(env, 400)
    await env.drain()
    task.cancel()
    for q in range(QUADS):
        for bit in (0, 3, 4, 5, 7, 8, 12, 15, 16):
            env.check(seen[q] >> bit & 1, f"q{q} compared bit {bit} never set")
    env.finish()
