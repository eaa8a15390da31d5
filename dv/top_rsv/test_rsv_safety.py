import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from glg_env import TestFailure
from glg_model import safety
from glg_model.params import RSV_BOOK_MIN
from glg_model.slots import SlotTable
from rsv_env import SCRUB_INTERVAL, RsvEnv
from safety_env import FAULT_OFFSET_NS, SafetyWatch

PORT = 0
PART = 0
QUADS = 4
GRANT_BITS = 20
GRANT_VALID = 16
PORT_BITS = 4
CALIBRATION_CYCLES = 64
# offsets searched for the bank cycle that a grant bit stands for
OFFSETS = range(-4, 24)


def sweep_table():
    """The port owns rotating slot 0 in the first of seven entries, so it has a grant every seventh
    bank cycle and its sectors wait for them. The owners repeat only every 28 bank cycles, which
    leaves one offset that matches them."""
    return SlotTable([(PORT, None, None, None)] + [(None,) * QUADS] * 6, 7, 1)


async def setup(env):
    await env.start()
    watch = SafetyWatch(env.dut, lambda: env.cycle, env.build.parts)
    await env.wait_init()
    await env.program_class(1 << PORT)
    await env.program_part(PART, table=sweep_table())
    await env.frame()
    await env.apb.write_ok(SCRUB_INTERVAL, 0)
    await env.apb.write_ok(safety.SAFETY_IRQ_EN, safety.implemented_bits(env.build.parts))
    return watch


def pipe_grants(value):
    """Owner of each quadrant of one grant_t, None where not valid."""
    grant = value >> GRANT_BITS * PART
    owner_mask = (1 << PORT_BITS) - 1
    return tuple(grant >> PORT_BITS * q & owner_mask if grant >> GRANT_VALID + q & 1 else None for q in range(QUADS))


async def calibrate(env, sample, predict, what):
    """The offset d for which the sampled grants of cycle c are the model's owners of bank cycle
    c + d (and position), over CALIBRATION_CYCLES cycles of an idle port."""
    seen = []
    for _ in range(CALIBRATION_CYCLES):
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        seen.append((env.cycle, sample()))
    schedule = env.schedules.parts[PART]
    found = [d for d in OFFSETS if all(value == predict(schedule, cycle + d) for cycle, value in seen)]
    if len(found) != 1:
        raise TestFailure("%s: no single offset to the model's slot owners (%s)" % (what, found))
    env.dut._log.info("%s holds the owners of bank cycle now + %d", what, found[0])
    return found[0]


def watch_offers(env):
    """Records the cycle and quadrant of every read sector the port's model offers for booking."""
    booker = env.timing[PORT].booker
    booker.plain_earliest = booker.earliest
    booker.offers = []

    def offered(cycle, part, quad, write=False, first_bank=0):
        if part == PART and not write:
            booker.offers.append((cycle, quad))
        return booker.plain_earliest(cycle, part, quad, write, first_bank)

    booker.earliest = offered


def phantom_target(env, cycle, earliest, latest):
    """For a fault in cycle, a bank cycle B in [earliest, latest] and the quadrant q of the read
    sector offered last, in the cycle before or the one before that, where B has no owner on any
    quadrant and the port has no grant on q from its window's first bank cycle to B, so that the
    port books B once it believes it owns (B, q)."""
    booker = env.timing[PORT].booker
    schedule = env.schedules.parts[PART]
    if not booker.offers or booker.offers[-1][0] < cycle - 2:
        return None
    q = booker.offers[-1][1]
    for b in range(earliest, latest + 1):
        if any(schedule.owner(g, q) == PORT for g in range(cycle + RSV_BOOK_MIN, b + 1)):
            return None
        if all(schedule.owner(b, quad) is None for quad in range(QUADS)):
            return b, q
    return None


class PhantomSchedule:
    """The slot schedule as the port sees it with one corrupted grant: (bank_cycle, quad) owned by
    the port, for the port alone."""

    def __init__(self, schedule, bank_cycle, quad):
        self.schedule = schedule
        self.phantom = (bank_cycle, quad)

    def owner(self, bank_cycle, quad):
        if (bank_cycle, quad) == self.phantom:
            return PORT
        return self.schedule.owner(bank_cycle, quad)

    def period(self, bank_cycle):
        return self.schedule.period(bank_cycle)


def grant_phantom(env, bank_cycle, quad):
    """Lets the port's model believe it owns (bank_cycle, quad) and returns the list of its
    bookings from then on."""
    booker = env.timing[PORT].booker
    booker.schedules = list(booker.schedules)
    booker.schedules[PART] = PhantomSchedule(booker.schedules[PART], bank_cycle, quad)
    taken = []
    take = booker.take

    def recorded(cycle, part, q, b, write):
        taken.append((part, b, q))
        return take(cycle, part, q, b, write)

    booker.take = recorded
    return taken


async def owner_fault(dut, what, handle, sample, predict, position, bit_of, seed, late_beats=False):
    """A corrupted grant under a reserved read sweep. x is the bank cycle of the sector that the
    port's model books on it, which the quadrant performs although the slot has no owner. With
    late_beats, R beats may come later than the model gives, because only the port believes in
    the grant and the specification does not bound the latency of a faulty booking, but every beat
    must still come with its data."""
    env = RsvEnv(dut, (PORT,), seed=seed)
    watch = await setup(env)
    offset = await calibrate(env, sample, predict, what)

    d = env.drivers[PORT]
    for n in range(0, 256, 16):
        d.read(env.scratch(PART, n), length=15)
    watch_offers(env)
    await env.clocks(80)

    # the fault goes into the cycle after the one whose model step has been seen
    for _ in range(400):
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle = env.cycle + 1
        target = phantom_target(env, cycle, *position(cycle, offset))
        if target is not None and bit_of(target[0] - cycle - offset, target[1], handle) is not None:
            break
    else:
        raise TestFailure("%s: no cycle with a waiting sector and an unowned bank cycle" % what)
    bank_cycle, quad = target
    await RisingEdge(dut.clk)
    bit = bit_of(bank_cycle - cycle - offset, quad, handle)
    taken = grant_phantom(env, bank_cycle, quad)
    await Timer(FAULT_OFFSET_NS, unit="ns")
    handle.value = int(handle.value) ^ 1 << bit
    dut._log.info("%s: bank cycle %d of quadrant %d granted to port %d in cycle %d", what, bank_cycle, quad,
                  PORT, cycle)

    await env.clocks(bank_cycle - env.cycle + 16)
    if (PART, bank_cycle, quad) not in taken:
        raise TestFailure("%s: the model did not book bank cycle %d on quadrant %d" % (what, bank_cycle, quad))
    watch.expect(bank_cycle, 1 << safety.status_bit(safety.OWNER, PART))
    watch.check(what)
    await watch.check_registers(env.apb, what)
    await env.drain()
    errors = env.collect()
    if late_beats:
        late = [e for e in errors if "on the bus in" in e]
        if late:
            dut._log.info("%s: %d late R beat reports after the faulty booking: %s", what, len(late), late[:4])
        errors = [e for e in errors if e not in late]
    if errors:
        raise TestFailure("%s: %d errors:\n%s" % (what, len(errors), "\n".join(errors[:25])))
    watch.check(what + ", after the traffic")


@cocotb.test()
async def lockstep_grant_pipe_fault(dut):
    """a valid bit of the crossbar's grant pipe set for one cycle, on a bank cycle with no owner
    whose owner field names the reserved port: the port books it and the quadrant's access is an
    ownership error"""
    pipe = dut.u_mss.u_xbar.grant_pipe

    def sample():
        return pipe_grants(int(pipe.value))

    def predict(schedule, bank_cycle):
        return schedule.owners(bank_cycle)

    def position(cycle, offset):
        return cycle + offset, cycle + offset

    def bit_of(position, quad, handle):
        grant = int(handle.value) >> GRANT_BITS * PART
        if grant >> PORT_BITS * quad & (1 << PORT_BITS) - 1 != PORT:
            return None
        return GRANT_BITS * PART + GRANT_VALID + quad

    await owner_fault(dut, "grant pipe", pipe, sample, predict, position, bit_of, seed=931)


@cocotb.test()
async def lockstep_grant_window_fault(dut):
    """one bit of a reserved port's grant window set for one cycle, on a bank cycle with no owner:
    the port books it and the quadrant's access is an ownership error"""
    window = dut.u_mss.g_port[PORT].u_port.u_rsv.u_book.mine
    parts = 4 if hasattr(dut, "s4_axi_awvalid") else 2
    depth = len(window) // (QUADS * parts)

    def sample():
        value = int(window.value)
        return tuple(tuple(value >> (PART * QUADS + q) * depth + j & 1 for j in range(depth)) for q in range(QUADS))

    def predict(schedule, bank_cycle):
        return tuple(tuple(int(schedule.owner(bank_cycle + j, q) == PORT) for j in range(depth))
                     for q in range(QUADS))

    def position(cycle, offset):
        return cycle + offset, cycle + offset + depth - 1

    def bit_of(position, quad, handle):
        return (PART * QUADS + quad) * depth + position

    await owner_fault(dut, "grant window", window, sample, predict, position, bit_of, seed=932, late_beats=True)
