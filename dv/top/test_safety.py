import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from glg_env import GlgEnv, TestFailure
from glg_model import safety
from glg_model.params import SCRATCH_BASE, SCRATCH_WINDOW
from glg_model.regs import ShadowSets
from glg_model.rsv_timing import slot_word
from pkg_layout import PORT_W, SLOT_ENTRIES, SLOT_W
from safety_env import SafetyWatch, flip, upset

REG_ARM = 0x00C
REG_SCRUB_INTERVAL = 0x010
PART_BASE = 0x2000
PART_STRIDE = 0x800
PART_ACTIVE = 0x400
PART_SLOT_CTRL = 0x020
PART_SLOT = 0x100
# check bit of entry 0 of slot_entry_t [SLOT_ENTRIES-1:0]
ENTRY_CHECK = SLOT_W - 1
# bit 0 of the port of rotating slot 1 in entry 0
ENTRY_OWNER_1 = PORT_W

# time_now runs above 2^32 so that SAFETY_TIME_HI is seen
TIME_OFFSET = 0x3_FFFF_F000

# fault targets in the reduced build
SCHED_PART = 1
# The copy takes the entry the main copy reads and checks it against its own index, so a wrong
# index in either copy is also a parity error of the copy in the same cycle x.
SCHED_STATE = [("slot_index", flip(0), (safety.PARITY,))]
# a valid bit of the grant broadcast: with every port best-effort nobody books it
SCHED_OUTPUT = {"main": ("grant", flip(16)), "copy": ("grant", flip(16))}
ARB_PART, ARB_QUAD = 0, 2
ARB_STATE = [("rr_cache_first", flip(0), ())]
# A wrong command valid of the main copy would write the bank, so the main copy's fault is
# placed on the command valid as its compared vector carries it.
ARB_OUTPUT = {"main": ("compare", flip(0)), "copy": ("cmd_valid", flip(0))}
# a credit count one above the responses in flight; in the main copy it would hold back a
# response credit for good
ARB_COPY_STATE = [("rd_inflight", lambda value: value + 1, ())]


def compared_widths(build):
    """Widths of the compared vectors (interface specification, Compared vectors). A crossbar
    arbiter compares its grant and its mask, 2N bits for N requesters. A partition has six request
    lanes and six response sources (four quadrants and two DRAM channels)."""
    lanes, sources, streams = 6 * build.parts, 6 * build.parts, 2 * build.ports
    row_w = (build.rows - 1).bit_length()
    return {
        safety.SCHED: build.ports + 258,
        safety.ARB: 4 * (33 + row_w),
        safety.XREQ: lanes * 2 * streams,
        safety.XRRSP: build.ports * 2 * sources,
        safety.XWRSP: build.ports * 2 * sources,
    }


def scratch(part, n):
    return SCRATCH_BASE + part * SCRATCH_WINDOW + 32 * n


def part_reg(part, offset):
    return PART_BASE + PART_STRIDE * part + offset


class PinTrace:
    """R and B handshakes of every port, in cycles from its start, to compare two runs."""

    def __init__(self, env):
        self.env = env
        self.start = env.cycle
        self.events = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        ports = range(self.env.build.ports)
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            when = self.env.cycle - self.start
            for p in ports:
                if int(getattr(dut, "s%d_axi_rvalid" % p).value) and int(getattr(dut, "s%d_axi_rready" % p).value):
                    self.events.append((when, p, "R", int(getattr(dut, "s%d_axi_rid" % p).value),
                                        int(getattr(dut, "s%d_axi_rdata" % p).value),
                                        int(getattr(dut, "s%d_axi_rresp" % p).value)))
                if int(getattr(dut, "s%d_axi_bvalid" % p).value) and int(getattr(dut, "s%d_axi_bready" % p).value):
                    self.events.append((when, p, "B", int(getattr(dut, "s%d_axi_bid" % p).value),
                                        int(getattr(dut, "s%d_axi_bresp" % p).value)))

    def stop(self):
        self.running = False
        return self.events


async def started(dut, seed, reset_cycles=8):
    env = GlgEnv(dut, seed=seed)
    env.time_offset = TIME_OFFSET
    await env.start(reset_cycles)
    watch = SafetyWatch(dut, lambda: env.cycle, env.build.parts, compared_widths(env.build))
    await env.wait_init()
    env.set_backpressure(0.2, 0.2)
    return env, watch


async def prepare(env, irq=True):
    """Every port's read half written and drained, scrub off so that no RMW opens, and every
    safety interrupt enabled. The backpressure restarts from the seed, so that a run after a reset
    repeats the one before it cycle for cycle."""
    env.reseed(env.seed)
    await env.apb.write_ok(REG_SCRUB_INTERVAL, 0)
    if irq:
        await env.apb.write_ok(safety.SAFETY_IRQ_EN, safety.implemented_bits(env.build.parts))
    rng = env.stream_rng("prefill")
    for p, port in enumerate(env.ports):
        for part in range(env.build.parts):
            port.write(scratch(part, 128 * p + 64), [rng.getrandbits(256) for _ in range(64)], length=63)
    await env.drain()


def traffic(env, rounds=24):
    """Full-sector bursts on every port into both partitions. A port writes the low half of its
    sectors and reads the high half, so no read races a write."""
    rng = env.stream_rng("traffic")
    env.reseed(env.seed)
    parts = env.build.parts
    for k in range(rounds):
        for p, port in enumerate(env.ports):
            part = (p + k) % parts
            length = rng.randrange(4)
            data = [rng.getrandbits(256) for _ in range(length + 1)]
            port.write(scratch(part, 128 * p + rng.randrange(60)), data, txid=k % 4)
            port.read(scratch(part, 128 * p + 64 + rng.randrange(60)), length=rng.randrange(4), txid=k % 4)


async def restart(env):
    await env.reset()
    await env.wait_init()
    await prepare(env)


async def fault_case(env, watch, what, handle, change, copy, bits, force=False, reference=None, lead=60):
    """One upset under traffic, reported at the cycles the model gives. For a fault in the copy the
    R and B handshakes must equal those of the reference run cycle for cycle."""
    pins = PinTrace(env)
    traffic(env)
    await env.clocks(lead)
    e = await upset(env.dut, lambda: env.cycle, handle, change, force)
    x = safety.detect_cycle(e, copy)
    watch.expect(x, bits, persistent=True)
    env.dut._log.info("%s: fault in cycle %d, compared in %d", what, e, x)
    await env.clocks(12)
    watch.check(what)
    await watch.check_registers(env.apb, what)
    await env.drain()
    events = pins.stop()
    if reference is not None and events != reference:
        differ = next(i for i, (a, b) in enumerate(zip(events + [None], reference + [None])) if a != b)
        raise TestFailure("%s: the R and B handshakes differ from the run without the fault from event %d "
                          "(%d against %d events)" % (what, differ, len(events), len(reference)))
    await restart(env)


async def reference_run(env, watch):
    pins = PinTrace(env)
    traffic(env)
    await env.drain()
    events = pins.stop()
    watch.check("run without a fault")
    await restart(env)
    return events


async def unit_faults(env, watch, unit, part, group, main, copy, state, outputs, copy_only=()):
    """State and output faults in the copy, then in the main copy. The signals of copy_only are
    upset in the copy alone, where a wrong value cannot change the traffic."""
    def bits(groups):
        return sum(1 << safety.status_bit(g, part) for g in (group,) + groups)

    reference = await reference_run(env, watch)
    for name, core, is_copy in (("copy", copy, True), ("main", main, False)):
        runs = reference if is_copy else None
        for signal, change, also in state:
            await fault_case(env, watch, "%s %s state %s" % (unit, name, signal), getattr(core, signal), change,
                             is_copy, bits(also), reference=runs)
        signal, change = outputs[name]
        await fault_case(env, watch, "%s %s output %s" % (unit, name, signal), getattr(core, signal), change,
                         is_copy, bits(()), force=True, reference=runs)
    for signal, change, also in copy_only:
        await fault_case(env, watch, "%s copy state %s" % (unit, signal), getattr(copy, signal), change, True,
                         bits(also), reference=reference)


@cocotb.test()
async def lockstep_sched_faults(dut):
    """one-cycle faults in the state and an output of the slot scheduler's main copy and copy"""
    env, watch = await started(dut, 901)
    await prepare(env)
    sched = dut.u_mss.g_part[SCHED_PART].u_partition.u_slot_sched
    await unit_faults(env, watch, "slot scheduler", SCHED_PART, safety.SCHED, sched.u_main, sched.u_copy,
                      SCHED_STATE, SCHED_OUTPUT)


@cocotb.test()
async def lockstep_arb_faults(dut):
    """one-cycle faults in the state and an output of a quadrant arbiter's main copy and copy"""
    env, watch = await started(dut, 902)
    await prepare(env)
    quad = dut.u_mss.g_part[ARB_PART].u_partition.u_be_arb.g_quad[ARB_QUAD].u_quad
    await unit_faults(env, watch, "quadrant arbiter", ARB_PART, safety.ARB, quad.u_pick, quad.u_pick_copy,
                      ARB_STATE, ARB_OUTPUT, copy_only=ARB_COPY_STATE)


@cocotb.test()
async def lockstep_xbar_faults(dut):
    """a flipped round-robin mask bit in a request lane arbiter, the DRAM-space lane arbiter of a
    second slice and a read and a write response arbiter of the crossbar, main copy and copy"""
    env, watch = await started(dut, 903)
    await prepare(env)
    xbar = dut.u_mss.u_xbar
    arbiters = (
        ("request lane arbiter", xbar.u_req.g_part[1].u_part.g_lane[1].u_lock, safety.XREQ),
        ("DRAM-space lane arbiter of slice 1", xbar.u_req.g_part[1].u_part.g_lane[5].u_lock, safety.XREQ),
        ("read response arbiter", xbar.u_rrsp.g_port[2].u_lock, safety.XRRSP),
        ("write response arbiter", xbar.u_wrsp.g_port[3].u_lock, safety.XWRSP),
    )
    reference = await reference_run(env, watch)
    for what, block, group in arbiters:
        bits = 1 << safety.status_bit(group)
        await fault_case(env, watch, what + " copy", block.u_arb_copy.mask, flip(1), True, bits, reference=reference)
        await fault_case(env, watch, what + " main", block.u_arb.mask, flip(1), False, bits)


async def program_table(env, part, length, entries):
    for e, word in enumerate(entries):
        await env.apb.write_ok(part_reg(part, PART_SLOT + 4 * e), word)
    await env.apb.write_ok(part_reg(part, PART_SLOT_CTRL), length - 1)
    await env.apb.write_ok(REG_ARM, 1 << part)
    await env.pulse("frame_start")
    await env.clocks(24)


@cocotb.test()
async def lockstep_active_table_upset(dut):
    """a wrong check bit and a wrong owner in the active table, each a parity error from the cycle
    of the upset"""
    env, watch = await started(dut, 904)
    await prepare(env)
    # one entry, read in every cycle, with port 3 owning rotating slot 1
    word = slot_word((None, 3, None, None))
    for part in range(env.build.parts):
        await program_table(env, part, 1, [word])

    for what, part, bit in (("check bit", 0, ENTRY_CHECK), ("owner", 1, ENTRY_OWNER_1)):
        table = dut.u_mss.u_regs.g_part[part].u_part.slots
        traffic(env)
        await env.clocks(40)
        e = await upset(dut, lambda: env.cycle, table, flip(bit))
        watch.expect(e, 1 << safety.status_bit(safety.PARITY, part), persistent=True)
        await env.clocks(12)
        watch.check("active table %s of partition %d" % (what, part))
        await watch.check_registers(env.apb, "active table %s" % what)
        await env.drain()
        await restart(env)
        for k in range(env.build.parts):
            await program_table(env, k, 1, [word])


@cocotb.test()
async def lockstep_table_parity(dut):
    """each select line of the table read forced to the other value for one cycle, a parity error
    of the main copy in that cycle and of the copy two cycles later"""
    env, watch = await started(dut, 909)
    await prepare(env)
    word = slot_word((None, 3, None, None))
    await program_table(env, 0, 1, [word])
    sched = dut.u_mss.g_part[0].u_partition.u_slot_sched
    report = 1 << safety.status_bit(safety.PARITY, 0)
    for line in range(6):
        traffic(env, rounds=4)
        await env.clocks(20)
        e = await upset(dut, lambda: env.cycle, sched.table_read_index, flip(line), force=True)
        watch.expect(e, report)
        watch.expect(safety.detect_cycle(e), report)
        await env.clocks(12)
        watch.check("table read select line %d" % line)
        await watch.check_registers(env.apb, "select line %d" % line)
        await env.apb.write_ok(safety.SAFETY_STATUS, 0xFFFF_FFFF)
        await env.drain()
    await env.clocks(8)
    watch.check("after the select line faults")


async def chain_writes(env, writes):
    """APB writes back to back, each setup phase in the cycle after the last access cycle before it."""
    for k, (addr, data) in enumerate(writes):
        await env.apb.transfer(True, addr, data, now=k > 0)


@cocotb.test()
async def lockstep_frame_starts_four_apart(dut):
    """frame starts four cycles apart while back-to-back APB writes change and arm slot tables,
    under traffic, with no lockstep error"""
    env, watch = await started(dut, 905)
    await prepare(env)
    parts = env.build.parts
    rng = env.stream_rng("tables")
    writes = []
    for k in range(24):
        part = k % parts
        for _ in range(2):
            owners = [rng.choice((None, None, 0, 1, 2, 3, 5)) for _ in range(4)]
            writes.append((part_reg(part, PART_SLOT + 4 * rng.randrange(SLOT_ENTRIES)), slot_word(owners)))
        writes.append((REG_ARM, 1 << part))

    traffic(env, rounds=48)
    await env.clocks(30)
    since = env.cycle
    writer = cocotb.start_soon(chain_writes(env, writes))
    pulses = []
    while not writer.done():
        await RisingEdge(dut.clk)
        dut.frame_start.value = 1
        await ReadOnly()
        pulses.append(env.cycle)
        await RisingEdge(dut.clk)
        dut.frame_start.value = 0
        await env.clocks(2)
    await env.drain()
    await env.clocks(40)
    watch.check("frame starts four cycles apart")
    if not safety.frame_starts_legal(pulses) or min(b - a for a, b in zip(pulses, pulses[1:])) != 4:
        raise TestFailure("frame starts not four cycles apart: %s" % pulses[:8])

    # the active tables must be those the frame starts applied
    done = watch.writes(since, lambda addr: addr == REG_ARM or addr >= PART_BASE)
    if len(done) != len(writes):
        raise TestFailure("%d of %d table writes seen" % (len(done), len(writes)))
    sets = ShadowSets(parts, {"SPLIT": 0x10}, [0] * SLOT_ENTRIES)
    events = sorted([(cycle, 0, addr, data) for cycle, addr, data in done] + [(t, 1, None, None) for t in pulses])
    applied = 0
    for cycle, kind, addr, data in events:
        if kind == 1:
            applied += bin(sets.armed).count("1")
            sets.frame_start()
        elif addr == REG_ARM:
            sets.arm(data)
        else:
            part, entry = (addr - PART_BASE) // PART_STRIDE, (addr - PART_BASE) % PART_STRIDE - PART_SLOT
            sets.write_slot(part, entry // 4, data)
    wrong = []
    for part in range(parts):
        for entry in range(SLOT_ENTRIES):
            value = await env.apb.read_ok(part_reg(part, PART_ACTIVE + PART_SLOT + 4 * entry))
            if value != sets.active[part][1][entry]:
                wrong.append("partition %d entry %d: 0x%08x, expected 0x%08x"
                             % (part, entry, value, sets.active[part][1][entry]))
    if wrong or applied < 12:
        raise TestFailure("%d sets applied; %s" % (applied, "; ".join(wrong[:8])))
    dut._log.info("%d frame starts four cycles apart, %d armed sets applied", len(pulses), applied)
    watch.check("after the frame starts")


@cocotb.test()
async def lockstep_resets_mid_traffic(dut):
    """resets of 1, 2, 3 and 20 cycles in mid-traffic, each followed by traffic, with no lockstep
    error"""
    env, watch = await started(dut, 906)
    for cycles in (1, 2, 3, 20):
        await prepare(env)
        traffic(env)
        await env.clocks(50 + cycles)
        env.assert_reset()
        await env.clocks(cycles)
        env.release_reset()
        await env.wait_init()
        await prepare(env)
        traffic(env, rounds=8)
        await env.drain()
        watch.check("reset of %d cycles" % cycles)


async def random_state_reset(dut, cycles):
    # reset is low before the first clock edge, which would otherwise sample a random rst_n
    dut.rst_n.value = 0
    dut.clk.value = 0
    await Timer(1, unit="ns")
    env, watch = await started(dut, 910 + cycles, reset_cycles=cycles)
    await prepare(env)
    traffic(env)
    await env.drain()
    watch.check("first reset of %d cycles from a random state" % cycles)


@cocotb.test()
async def lockstep_random_state_reset_1(dut):
    """a reset of one cycle from a random state, then traffic, with no lockstep error"""
    await random_state_reset(dut, 1)


@cocotb.test()
async def lockstep_random_state_reset_2(dut):
    """a reset of two cycles from a random state, then traffic, with no lockstep error"""
    await random_state_reset(dut, 2)


@cocotb.test()
async def lockstep_random_state_reset_3(dut):
    """a reset of three cycles from a random state, then traffic, with no lockstep error"""
    await random_state_reset(dut, 3)


@cocotb.test()
async def lockstep_random_state_reset_20(dut):
    """a reset of 20 cycles from a random state, then traffic, with no lockstep error"""
    await random_state_reset(dut, 20)


async def self_test(env, watch, word, what, settle=12):
    await env.apb.write_ok(safety.SAFETY_TEST, word)
    await env.clocks(settle)
    watch.check(what)
    await watch.check_registers(env.apb, what)
    await env.apb.write_ok(safety.SAFETY_STATUS, 0xFFFF_FFFF)


@cocotb.test()
async def lockstep_self_test(dut):
    """SAFETY_TEST under traffic: COMPARE of every group in each partition, PARITY and OWNER of
    each partition, with the alarm enable set and clear"""
    env, watch = await started(dut, 907)
    await prepare(env)
    parts = env.build.parts
    traffic(env, rounds=64)
    await env.clocks(20)
    for alarm_en in (safety.implemented_bits(parts), 0):
        await env.apb.write_ok(safety.SAFETY_ALARM_EN, alarm_en)
        for part in range(parts):
            for group in (safety.SCHED, safety.ARB):
                await self_test(env, watch, safety.test_word(safety.COMPARE, group, part),
                                "COMPARE %s partition %d" % (safety.GROUP_NAMES[group], part))
            await self_test(env, watch, safety.test_word(safety.TEST_PARITY, part=part),
                            "PARITY partition %d" % part)
        for group in (safety.XREQ, safety.XRRSP, safety.XWRSP):
            # PART is ignored for crossbar groups
            await self_test(env, watch, safety.test_word(safety.COMPARE, group, parts - 1),
                            "COMPARE %s" % safety.GROUP_NAMES[group])

    # the armed OWNER inversion acts on the next access of the quadrant, whose cycle the ports
    # do not show, so x is taken from the report and every later cycle from the model
    await env.apb.write_ok(safety.SAFETY_ALARM_EN, safety.implemented_bits(parts))
    for part in range(parts):
        quad = (part + 1) % 4
        bit = safety.status_bit(safety.OWNER, part)
        await env.apb.write_ok(safety.SAFETY_TEST, safety.test_word(safety.TEST_OWNER, part=part, quad=quad))
        earliest = safety.self_test_cycle(watch.tests[-1][0])
        traffic(env, rounds=8)
        report = await watch.wait_report(bit, earliest + 2)
        if report is None:
            raise TestFailure("OWNER test of partition %d quadrant %d: no report" % (part, quad))
        watch.expect(report - 2, 1 << bit)
        await env.clocks(40)
        watch.check("OWNER partition %d quadrant %d" % (part, quad))
        await watch.check_registers(env.apb, "OWNER partition %d" % part)
        await env.apb.write_ok(safety.SAFETY_STATUS, 0xFFFF_FFFF)
    await env.drain()
    await env.clocks(8)
    watch.check("after the self-tests")


@cocotb.test()
async def lockstep_self_test_every_bit(dut):
    """COMPARE of every bit index of the read response arbiters' compared vector, and of the first
    index beyond it, which does nothing"""
    env, watch = await started(dut, 908)
    await prepare(env)
    width = compared_widths(env.build)[safety.XRRSP]
    traffic(env, rounds=32)
    for index in range(width + 1):
        await env.apb.write_ok(safety.SAFETY_TEST, safety.test_word(safety.COMPARE, safety.XRRSP, index=index))
        await env.clocks(3)
        await env.apb.write_ok(safety.SAFETY_STATUS, 0xFFFF_FFFF)
        if index % 16 == 0:
            await watch.check_registers(env.apb, "XRRSP index %d" % index)
    await env.drain()
    await env.clocks(8)
    watch.check("every bit of the XRRSP vector")
    reports = sum(1 for s in watch.trace if s.groups)
    if reports != width:
        raise TestFailure("%d cycles with a report for %d indices" % (reports, width))


async def upset_beside_self_test(env, watch, what, word, handle, change, bits):
    """A self-test write, and an upset of a copy's flop compared one cycle after the self-test's compare
    x. The copy's value of cycle e is compared in cycle e, so the upset is placed in cycle x + 1."""
    dut = env.dut
    traffic(env)
    await env.clocks(40)
    written = len(watch.tests)
    writing = cocotb.start_soon(env.apb.write_ok(safety.SAFETY_TEST, word))
    while len(watch.tests) == written:
        await RisingEdge(dut.clk)
    x = safety.self_test_cycle(watch.tests[-1][0])
    while env.cycle < x:
        await RisingEdge(dut.clk)
    e = await upset(dut, lambda: env.cycle, handle, change)
    fault_x = safety.detect_cycle(e, copy=True)
    if fault_x != x + 1:
        raise TestFailure("%s: upset compared in cycle %d, not in %d beside the self-test" % (what, fault_x, x + 1))
    watch.expect(fault_x, bits, persistent=True)
    await writing
    await env.clocks(12)
    watch.check(what)
    await watch.check_registers(env.apb, what)
    await env.drain()
    await restart(env)


@cocotb.test()
async def lockstep_fault_beside_self_test(dut):
    """COMPARE self-tests of SCHED, of quadrant 2's part of ARB and of port 2's read response arbiter, each
    with an upset of the same comparator's copy compared one cycle after the self-test, and an OWNER
    self-test with an ownership error of the same quadrant two cycles after its report, run without
    glg_faults. The checkers excuse the self-tests' reports, and the Makefile passes the run only if they
    flag the upsets' reports, their status and the alarm."""
    env, watch = await started(dut, 909)
    await prepare(env)
    widths = compared_widths(env.build)
    sched = dut.u_mss.g_part[SCHED_PART].u_partition.u_slot_sched
    quad = dut.u_mss.g_part[ARB_PART].u_partition.u_be_arb.g_quad[ARB_QUAD].u_quad
    arbiter = dut.u_mss.u_xbar.u_rrsp.g_port[2].u_lock
    quad_width = widths[safety.ARB] // 4
    # a response arbiter compares a grant and a mask of one bit per source each
    rsp_width = widths[safety.XRRSP] // env.build.ports

    def bits(groups, part=0):
        return sum(1 << safety.status_bit(g, part) for g in groups)

    cases = (
        ("slot scheduler", safety.test_word(safety.COMPARE, safety.SCHED, SCHED_PART), sched.u_copy.slot_index,
         flip(0), bits((safety.SCHED, safety.PARITY), SCHED_PART)),
        ("quadrant arbiter", safety.test_word(safety.COMPARE, safety.ARB, ARB_PART, index=ARB_QUAD * quad_width),
         quad.u_pick_copy.rr_cache_first, flip(0), bits((safety.ARB,), ARB_PART)),
        ("read response arbiter", safety.test_word(safety.COMPARE, safety.XRRSP, index=2 * rsp_width),
         arbiter.u_arb_copy.mask, flip(1), bits((safety.XRRSP,))),
    )
    for what, word, handle, change, expected in cases:
        await upset_beside_self_test(env, watch, what + " beside its self-test", word, handle, change, expected)

    # An OWNER self-test of quadrant 1 in partition 0 acts on the quadrant's next access, and two cycles
    # after its report the quadrant's error flop is upset. The flop of cycle e reaches the registers in
    # e + 1, so its x is e - 1.
    what = "ownership error beside an OWNER self-test"
    bit = safety.status_bit(safety.OWNER, 0)
    flag = dut.u_mss.g_part[0].u_partition.u_bank.g_quad[1].u_quad.owner_error
    traffic(env, rounds=8)
    await env.apb.write_ok(safety.SAFETY_TEST, safety.test_word(safety.TEST_OWNER, part=0, quad=1))
    earliest = safety.self_test_cycle(watch.tests[-1][0])
    report = await watch.wait_report(bit, earliest + 2)
    if report is None:
        raise TestFailure("%s: no report of the self-test" % what)
    watch.expect(report - 2, 1 << bit)
    while env.cycle < report + 1:
        await RisingEdge(dut.clk)
    e = await upset(dut, lambda: env.cycle, flag, lambda value: 1)
    watch.expect(e - 1, 1 << bit)
    await env.clocks(12)
    watch.check(what)
    await watch.check_registers(env.apb, what)
    await env.drain()
