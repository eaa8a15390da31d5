import os
import random
import subprocess

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import pkg_layout as pkg
import regmap
from glg_model import regs as rules
from glg_model.regs import CHAN_SOURCE, ErrorLog, HandoverStatus, ShadowSets, StreamQuotas, TimeCapture
from apb import ApbMaster

REDUCED = os.environ.get("GLG_BUILD", "reduced") == "reduced"
NUM_PORTS = 4 if REDUCED else 12
NUM_PARTS = 2 if REDUCED else 4
NUM_CHANS = 2 * NUM_PARTS
SETS = 16 if REDUCED else 1024
ROW_W = pkg.row_width(SETS)
PART_FIELDS = pkg.part_fields(ROW_W)
PART_W = pkg.width(PART_FIELDS)

ROOT = os.environ["GLG_ROOT"]
HEADER = os.path.join(ROOT, "sw", "glg_mss_regs.h")
HDR, REGS = regmap.load(HEADER, REDUCED)
BY_NAME = {}
for _r in REGS:
    BY_NAME.setdefault(_r.name, []).append(_r)

PART_REGS = ("SPLIT", "CUBE0", "CUBE1", "CUBE2", "CUBE3", "BASE_ROW", "DRAM_BASE_LO", "DRAM_BASE_HI",
             "SLOT_CTRL", "WAY_MASK", "WAY_RATIO", "WAY_INTERVAL")
ERR_CLASSES = ("DECERR", "SLVERR", "ECC_SINGLE", "ECC_DOUBLE", "DRAM_ERR")


def addr(name, *index):
    """Address of a register instance by header name (without the GLG_MSS_ prefix)."""
    for r in BY_NAME["GLG_MSS_" + name]:
        if r.instance == tuple(index):
            return r.addr
    raise KeyError((name, index))


def hval(name):
    return HDR.get("GLG_MSS_" + name)


def part_addr(short, k, active=False):
    a = addr("PART_SLOT", k, 0) if short == "SLOT" else addr("PART_" + short, k)
    return a + hval("PART_ACTIVE_DELTA") if active else a


# SAFETY registers: status bit 4k + g for partition k and group g, crossbar groups from XREQ on
SAFETY_ALL = hval("SAFETY_ALL_BITS")
SAFETY_PART = hval("SAFETY_STATUS_PART_MASK")
SAFETY_XBAR_SHIFT = hval("SAFETY_STATUS_XREQ_SHIFT")
SAFETY_BITS = [b for b in range(32) if SAFETY_ALL >> b & 1]


def drive_safety(dut, bits):
    """Group outputs of the partitions and the crossbar, as SAFETY_STATUS bits."""
    dut.part_safety.value = bits & SAFETY_PART
    dut.xbar_safety.value = (bits & SAFETY_ALL) >> SAFETY_XBAR_SHIFT


class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.apb = ApbMaster(dut, dut.clk)
        self.port_evt = [0] * NUM_PORTS
        self.part_evt = [0] * NUM_PARTS
        self.chan_evt = [0] * NUM_CHANS
        self.rd_bytes = [0] * NUM_PORTS
        self.wr_bytes = [0] * NUM_PORTS
        dut.chirp_start.value = 0
        dut.frame_start.value = 0
        dut.time_now.value = 0
        dut.init_done.value = 0
        dut.full_table.value = 0
        dut.handover_busy.value = 0
        dut.handover_done.value = 0
        dut.part_safety.value = 0
        dut.xbar_safety.value = 0
        self.drive_inputs()

    def drive_inputs(self):
        self.dut.port_evt.value = pkg.pack_array(self.port_evt, pkg.EVENT_W)
        self.dut.part_evt.value = pkg.pack_array(self.part_evt, pkg.EVENT_W)
        self.dut.chan_evt.value = pkg.pack_array(self.chan_evt, pkg.EVENT_W)
        self.dut.rd_bytes.value = pkg.pack_array(self.rd_bytes, 6)
        self.dut.wr_bytes.value = pkg.pack_array(self.wr_bytes, 6)

    def clear_inputs(self):
        self.port_evt = [0] * NUM_PORTS
        self.part_evt = [0] * NUM_PARTS
        self.chan_evt = [0] * NUM_CHANS
        self.rd_bytes = [0] * NUM_PORTS
        self.wr_bytes = [0] * NUM_PORTS
        self.drive_inputs()
        drive_safety(self.dut, 0)

    async def start(self):
        Clock(self.dut.clk, 10, unit="ns").start()
        await self.reset()

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def pulse(self, sig):
        """High for the cycle after the next edge."""
        await RisingEdge(self.dut.clk)
        sig.value = 1
        await RisingEdge(self.dut.clk)
        sig.value = 0

    async def frame(self):
        await self.pulse(self.dut.frame_start)
        await self.cycles(2)

    def cfg_part(self, k, prev=False):
        sig = self.dut.cfg_part_prev if prev else self.dut.cfg_part
        return pkg.unpack(PART_FIELDS, pkg.element(int(sig.value), k, PART_W))

    def cfg_slot_words(self, k):
        vec = int(self.dut.cfg_slots.value)
        return [pkg.element(vec, k * pkg.SLOT_ENTRIES + e, pkg.SLOT_W) for e in range(pkg.SLOT_ENTRIES)]

    def cfg_slots(self, k):
        return [pkg.slot_entry(w) for w in self.cfg_slot_words(k)]

    def cfg_class(self):
        vec = int(self.dut.cfg_port.value)
        res = sum(((vec >> (2 * p + 1)) & 1) << p for p in range(NUM_PORTS))
        acc = sum(((vec >> (2 * p)) & 1) << p for p in range(NUM_PORTS))
        return res | (acc << 16)

    def cfg_timing(self, c):
        return pkg.unpack(pkg.TIMING_FIELDS, pkg.element(int(self.dut.cfg_dram_timing.value), c, pkg.TIMING_W))


def slot_word_to_entry(word):
    return [((word >> (8 * v + 7)) & 1, (word >> (8 * v)) & 0xF) for v in range(4)]


@cocotb.test()
async def test_header_compiles(dut):
    """The header compiles as C in both builds."""
    for extra in ([], ["-DGLG_REDUCED"]):
        cmd = ["gcc", "-fsyntax-only", "-Wall", "-Wextra", "-Werror", "-x", "c", *extra, HEADER]
        res = subprocess.run(cmd, capture_output=True, text=True)
        assert res.returncode == 0, res.stderr
    for r in REGS:
        masks = sorted(r.fields.values())
        seen = 0
        for shift, mask in masks:
            assert mask, f"{r.name}: empty field"
            assert mask & seen == 0, f"{r.name}: overlapping fields"
            low = mask & -mask
            assert low == 1 << shift, f"{r.name}: shift does not match mask"
            assert (mask + low) & mask == 0, f"{r.name}: mask not contiguous"
            seen |= mask
        assert r.reset & ~r.mask == 0, f"{r.name}: reset value outside its fields"


@cocotb.test()
async def test_reset_values(dut):
    """Every register of the header reads its reset value without PSLVERR."""
    tb = Tb(dut)
    await tb.start()
    for r in REGS:
        data, err = await tb.apb.read(r.addr)
        assert not err, f"{r.name}{r.instance} at 0x{r.addr:04x}: PSLVERR"
        assert data == r.reset, f"{r.name}{r.instance}: read 0x{data:08x}, header reset 0x{r.reset:08x}"
    assert hval("BUILD_RESET") == NUM_PORTS | (NUM_PARTS << 8) | (SETS << 16)
    channels = {r.instance[0] for r in REGS if r.name.startswith("GLG_MSS_CHAN_")}
    assert channels == set(range(NUM_CHANS)), f"header has DRAM channel blocks {sorted(channels)}"


@cocotb.test()
async def test_decode_scan(dut):
    """Every word the block answers is in the header, and nothing else is."""
    tb = Tb(dut)
    await tb.start()
    mapped = {r.addr for r in REGS}
    rng = random.Random(11)
    bad = []
    for a in range(0, 0x10000, 4):
        data, err = await tb.apb.read(a | rng.randrange(4))
        if err != (a not in mapped):
            bad.append(a)
        if err:
            assert data == 0, f"unmapped read at 0x{a:04x} returned 0x{data:08x}"
    assert not bad, "decode differs from header at " + ", ".join(f"0x{a:04x}" for a in bad[:16])
    unmapped = [a for a in range(0, 0x10000, 4) if a not in mapped]
    for a in rng.sample(unmapped, 200):
        assert await tb.apb.write(a, rng.getrandbits(32)) == 1, f"write to unmapped 0x{a:04x} accepted"
    for r in REGS:
        data = await tb.apb.read_ok(r.addr)
        assert data == r.reset, f"{r.name}{r.instance} changed by unmapped writes"


async def check_rw(tb, r, rng):
    """Write patterns to an RW register and check the read-back against the header fields."""
    short = r.name[len("GLG_MSS_PART_"):] if r.name.startswith("GLG_MSS_PART_") else None
    current = r.reset
    patterns = [0xFFFF_FFFF, 0, rng.getrandbits(32), rng.getrandbits(32)]
    if short is not None and short != "SLOT":
        patterns += [rules.random_legal(rng, short, r.mask) for _ in range(3)]
    for value in patterns:
        strb = 0xF if rng.random() < 0.6 else rng.randrange(16)
        merged = rules.merge(current, value, strb) & r.mask
        ok = short is None or rules.legal(short, rules.merge(current, value, strb))
        err = await tb.apb.write(r.addr, value, strb)
        assert err == (not ok), f"{r.name}{r.instance}: write 0x{value:08x}/{strb:x} PSLVERR {err}"
        if ok:
            current = merged
        data = await tb.apb.read_ok(r.addr)
        assert data == current, f"{r.name}{r.instance}: read 0x{data:08x}, expected 0x{current:08x}"
    await tb.apb.write_ok(r.addr, r.reset)


@cocotb.test()
async def test_access_types(dut):
    """RO, RW, W1S, WC and W1C behaviour of every header register."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(3)
    for r in REGS:
        if r.access == "RO":
            before = await tb.apb.read_ok(r.addr)
            assert await tb.apb.write(r.addr, rng.getrandbits(32)) == 1, f"{r.name}{r.instance}: RO write accepted"
            after = await tb.apb.read_ok(r.addr)
            assert after == before, f"{r.name}{r.instance}: RO register changed by a write"
        elif r.access == "RW":
            timing = r.name.startswith("GLG_MSS_CHAN_TIMING")
            if timing:
                c = r.instance[0]
                assert await tb.apb.write(r.addr, rng.getrandbits(32)) == 1, "timing write while enabled accepted"
                assert await tb.apb.read_ok(r.addr) == r.reset
                await tb.apb.write_ok(addr("CHAN_CTRL", c), 0)
            await check_rw(tb, r, rng)
            if timing:
                await tb.apb.write_ok(addr("CHAN_CTRL", c), 1)
        elif r.access == "W1S":
            await tb.apb.write_ok(r.addr, 0xFFFF_FFFF, 0x1)
            assert await tb.apb.read_ok(r.addr) == r.mask & 0xFF
            await tb.apb.write_ok(r.addr, 0xFFFF_FFFF)
            assert await tb.apb.read_ok(r.addr) == r.mask
            await tb.apb.write_ok(r.addr, 0)
            assert await tb.apb.read_ok(r.addr) == r.mask, "W1S bits cleared by a zero write"
            await tb.frame()
            assert await tb.apb.read_ok(r.addr) == 0, "ARM bits not cleared by frame start"
        elif r.access in ("W1C", "WC"):
            await tb.apb.write_ok(r.addr, 0xFFFF_FFFF)
            assert await tb.apb.read_ok(r.addr) == 0, f"{r.name}: bits appeared on a write"
        elif r.access == "WO":
            await tb.apb.write_ok(r.addr, rng.getrandbits(32))
            assert await tb.apb.read_ok(r.addr) == 0, f"{r.name}: write-only register read back"
        else:
            raise AssertionError(f"{r.name}: unknown access {r.access}")


def reset_words():
    return {s: hval(f"PART_{s}_RESET") for s in PART_REGS}


def sets_after_reset():
    return ShadowSets(NUM_PARTS, reset_words(), [0] * pkg.SLOT_ENTRIES)


async def write_part_set(tb, k, words, slots):
    for s in PART_REGS:
        await tb.apb.write_ok(part_addr(s, k), words[s])
    for e, w in enumerate(slots):
        await tb.apb.write_ok(part_addr("SLOT", k) + 4 * e, w)


def random_part_set(rng):
    words = {}
    for s in PART_REGS:
        mask = BY_NAME["GLG_MSS_PART_" + s][0].mask
        words[s] = rules.random_legal(rng, s, mask) & mask
    slot_mask = BY_NAME["GLG_MSS_PART_SLOT"][0].mask
    slots = [rng.getrandbits(32) & slot_mask for _ in range(pkg.SLOT_ENTRIES)]
    return words, slots


def check_cfg_part(tb, k, words, slots, what):
    got = tb.cfg_part(k)
    exp = rules.part_fields(words, ROW_W)
    assert got == exp, f"partition {k} {what}: cfg {got} expected {exp}"
    got_slots = tb.cfg_slots(k)
    exp_slots = [slot_word_to_entry(w) for w in slots]
    assert got_slots == exp_slots, f"partition {k} {what}: slot table differs"
    bad = [e for e, w in enumerate(tb.cfg_slot_words(k)) if not pkg.slot_check_ok(w, e)]
    assert not bad, f"partition {k} {what}: wrong check bit in entries {bad}"


async def check_active_readback(tb, k, words, slots):
    for s in PART_REGS:
        data = await tb.apb.read_ok(part_addr(s, k, active=True))
        assert data == words[s], f"partition {k} active {s}: 0x{data:08x} expected 0x{words[s]:08x}"
    for e in range(pkg.SLOT_ENTRIES):
        data = await tb.apb.read_ok(part_addr("SLOT", k, active=True) + 4 * e)
        assert data == slots[e], f"partition {k} active slot {e}: 0x{data:08x}"


@cocotb.test()
async def test_shadow_apply(dut):
    """Shadow writes reach cfg only when armed and at a frame start, at the cycle the spec gives."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(5)
    sets = sets_after_reset()
    new = [random_part_set(rng) for _ in range(NUM_PARTS)]
    new_class = rng.getrandbits(32) & BY_NAME["GLG_MSS_CLASS"][0].mask

    def check_all(what):
        for k in range(NUM_PARTS):
            check_cfg_part(tb, k, *sets.active[k], what)
        assert tb.cfg_class() == sets.class_active, f"class {what}"

    def check_prev(what):
        for k in range(NUM_PARTS):
            assert tb.cfg_part(k, prev=True) == rules.part_fields(sets.prev[k][0], ROW_W), \
                f"prev of partition {k} {what}"

    async def frame_and_check(what):
        await tb.frame()
        sets.frame_start()
        check_all(what)
        check_prev(what)
        for k in range(NUM_PARTS):
            await check_active_readback(tb, k, *sets.active[k])

    for k in range(NUM_PARTS):
        await write_part_set(tb, k, *new[k])
        sets.write_set(k, *new[k])
    await tb.apb.write_ok(addr("CLASS"), new_class)
    sets.write_class(new_class)
    check_all("after shadow writes")

    # a frame start without arming applies nothing
    parity = int(dut.cfg_frame_parity.value)
    await frame_and_check("after unarmed frame start")
    assert int(dut.cfg_frame_parity.value) == parity ^ sets.parity

    # arm partition 0 and the port classes, then check the exact cycle
    await tb.apb.write_ok(addr("ARM"), 1 | hval("ARM_PORT_MASK"))
    sets.arm(1 | hval("ARM_PORT_MASK"))
    assert await tb.apb.read_ok(addr("ARM")) == sets.armed
    await RisingEdge(dut.clk)
    dut.frame_start.value = 1
    for step in range(4):
        await ReadOnly()
        if step == 2:
            sets.frame_start()
            check_prev(f"at pin cycle t+{step}")
        check_all(f"at pin cycle t+{step}")
        assert int(dut.cfg_frame_parity.value) == parity ^ sets.parity, f"parity at t+{step}"
        await RisingEdge(dut.clk)
        dut.frame_start.value = 0
    assert await tb.apb.read_ok(addr("ARM")) == sets.armed
    assert await tb.apb.read_ok(addr("CLASS_ACTIVE")) == sets.class_active
    await check_active_readback(tb, 0, *sets.active[0])

    # the rest
    await tb.apb.write_ok(addr("ARM"), hval("ARM_PART_MASK"))
    sets.arm(hval("ARM_PART_MASK"))
    await frame_and_check("second frame start")

    # with nothing armed, prev follows the active set
    await tb.frame()
    sets.frame_start()
    check_prev("unarmed frame start")


@cocotb.test()
async def test_frame_mid_update(dut):
    """A frame start in the middle of a shadow update applies only armed sets."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(16)
    sets = sets_after_reset()
    k_armed, k_half = 0, NUM_PARTS - 1
    set_armed = random_part_set(rng)
    set_half = random_part_set(rng)
    await write_part_set(tb, k_armed, *set_armed)
    sets.write_set(k_armed, *set_armed)
    await tb.apb.write_ok(addr("ARM"), 1 << k_armed)
    sets.arm(1 << k_armed)

    # half of the other partition's table, then a frame start
    words, slots = set_half
    for s in PART_REGS[:6]:
        await tb.apb.write_ok(part_addr(s, k_half), words[s])
        sets.write(k_half, s, words[s])
    for e in range(pkg.SLOT_ENTRIES // 2):
        await tb.apb.write_ok(part_addr("SLOT", k_half) + 4 * e, slots[e])
        sets.write_slot(k_half, e, slots[e])
    await tb.frame()
    sets.frame_start()
    check_cfg_part(tb, k_armed, *sets.active[k_armed], "armed set")
    check_cfg_part(tb, k_half, *sets.active[k_half], "half-written set")

    # finish, arm, apply
    for s in PART_REGS[6:]:
        await tb.apb.write_ok(part_addr(s, k_half), words[s])
        sets.write(k_half, s, words[s])
    for e in range(pkg.SLOT_ENTRIES // 2, pkg.SLOT_ENTRIES):
        await tb.apb.write_ok(part_addr("SLOT", k_half) + 4 * e, slots[e])
        sets.write_slot(k_half, e, slots[e])
    await tb.apb.write_ok(addr("ARM"), 1 << k_half)
    sets.arm(1 << k_half)
    await tb.frame()
    sets.frame_start()
    check_cfg_part(tb, k_half, *sets.active[k_half], "completed set")
    check_cfg_part(tb, k_armed, *sets.active[k_armed], "armed set kept")


@cocotb.test()
async def test_split_held_in_handover(dut):
    """A frame start keeps the split back when HANDOVER_BUSY is set in the cycle after the pin,
    with the hand-over ending two cycles before to one cycle after that cycle; the kept split is
    applied by the next frame start without a hand-over, armed or not."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(77)
    sets = sets_after_reset()
    status = addr("HANDOVER_STATUS")
    k = NUM_PARTS - 1

    async def write(short, value):
        await tb.apb.write_ok(part_addr(short, k), value)
        sets.write(k, short, value)

    async def arm():
        await tb.apb.write_ok(addr("ARM"), 1 << k)
        sets.arm(1 << k)

    async def frame(pin, last_busy):
        """Frame pin high in cycle pin, HANDOVER_BUSY high up to cycle last_busy (-1 for none)."""
        for cycle in range(max(pin, last_busy) + 2):
            await RisingEdge(dut.clk)
            dut.frame_start.value = int(cycle == pin)
            dut.handover_busy.value = int(cycle <= last_busy) << k
        await RisingEdge(dut.clk)
        dut.frame_start.value = 0
        dut.handover_busy.value = 0
        deferred = sets.frame_start(busy=int(last_busy >= pin + 1) << k)
        await tb.cycles(2)
        return deferred

    async def check(deferred, what):
        check_cfg_part(tb, k, *sets.active[k], what)
        await check_active_readback(tb, k, *sets.active[k])
        flagged = await tb.apb.read_ok(status) >> HandoverStatus.DEFERRED_SHIFT
        assert flagged == deferred, f"{what}: SPLIT_DEFERRED 0x{flagged:x}, expected 0x{deferred:x}"
        await tb.apb.write_ok(status, 0xFFFF_FFFF)

    splits = [2, 4, 6, 8, 10, 12, 14, 16]
    for offset in range(-2, 3):
        what = f"hand-over ending {offset:+d} cycles from the cycle after the pin"
        active = sets.active[k][0]["SPLIT"]
        await write("SPLIT", rng.choice([n for n in splits if n != active]))
        await write("WAY_MASK", rng.getrandbits(32))
        await arm()
        deferred = await frame(4, 5 + offset)
        assert deferred == (offset >= 0) << k
        await check(deferred, what)

        # the kept split goes in at the next frame start without a hand-over, unarmed
        deferred = await frame(4, -1)
        await check(deferred, what + ", next frame start")

    # a second hand-over keeps the split again, and an armed set with the active split drops it
    active = sets.active[k][0]["SPLIT"]
    await write("SPLIT", 16 if active != 16 else 2)
    await arm()
    assert await frame(3, 6) == 1 << k
    await check(1 << k, "first hand-over")
    assert await frame(3, 6) == 1 << k
    await check(1 << k, "second hand-over, unarmed")
    await write("SPLIT", active)
    await arm()
    assert await frame(3, 6) == 0
    await check(0, "armed with the active split")
    assert await frame(3, -1) == 0
    await check(0, "kept split dropped")
    assert sets.active[k][0]["SPLIT"] == active


@cocotb.test()
async def test_frame_write_race(dut):
    """Shadow and ARM writes meeting a frame start: included up to access cycle t, deferred from t+1."""
    tb = Tb(dut)
    await tb.start()
    frame = dut.frame_start

    def pulse_now():
        frame.value = 1
        cocotb.start_soon(drop(frame))

    async def drop(sig):
        await RisingEdge(dut.clk)
        sig.value = 0

    # arm written with the pin in its setup cycle: first access cycle is t + 1, waits
    await tb.apb.write_ok(part_addr("SPLIT", 0), 8)
    await tb.apb.write(addr("ARM"), 1, on_setup=pulse_now)
    await tb.cycles(3)
    assert tb.cfg_part(0)["split"] == 16, "arm at t+1 applied at t"
    assert await tb.apb.read_ok(addr("ARM")) == 1, "arm at t+1 lost"
    await tb.frame()
    assert tb.cfg_part(0)["split"] == 8

    # arm written with the pin in its first access cycle: applied
    await tb.apb.write_ok(part_addr("SPLIT", 0), 4)
    await tb.apb.write(addr("ARM"), 1, on_access=pulse_now)
    await tb.cycles(3)
    assert tb.cfg_part(0)["split"] == 4, "arm at t not applied"
    assert await tb.apb.read_ok(addr("ARM")) == 0

    # shadow write at t is included, at t + 1 it waits
    await tb.apb.write_ok(addr("ARM"), 1)
    await tb.apb.write(part_addr("SPLIT", 0), 2, on_access=pulse_now)
    await tb.cycles(3)
    assert tb.cfg_part(0)["split"] == 2, "shadow write at t not included"
    await tb.apb.write_ok(addr("ARM"), 1)
    await tb.apb.write(part_addr("SPLIT", 0), 6, on_setup=pulse_now)
    await tb.cycles(3)
    assert tb.cfg_part(0)["split"] == 2, "shadow write at t+1 included"
    assert await tb.apb.read_ok(part_addr("SPLIT", 0)) == 6


async def read64(tb, lo_name):
    lo = await tb.apb.read_ok(addr(lo_name + "_LO"))
    hi = await tb.apb.read_ok(addr(lo_name + "_HI"))
    return (hi << 32) | lo


@cocotb.test()
async def test_time_capture(dut):
    """Chirp and frame time capture, chirps counted in the frame, and the LO/HI read pair."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(21)
    capture = TimeCapture()
    for round_ in range(6):
        p_chirp = 0.1 if round_ else 0.5
        last_frame = -4
        for cycle in range(150):
            await RisingEdge(dut.clk)
            now = rng.getrandbits(64)
            chirp = rng.random() < p_chirp
            # frame starts at least four cycles apart (input rule)
            frame = rng.random() < 0.04 and cycle - last_frame >= 4
            if frame:
                last_frame = cycle
            dut.time_now.value = now
            dut.chirp_start.value = int(chirp)
            dut.frame_start.value = int(frame)
            capture.step(now, chirp, frame)
        await RisingEdge(dut.clk)
        dut.chirp_start.value = 0
        dut.frame_start.value = 0
        await tb.cycles(2)
        assert await read64(tb, "CHIRP_TIME") == capture.chirp_time
        assert await read64(tb, "FRAME_TIME") == capture.frame_time
        assert await tb.apb.read_ok(addr("CHIRP_COUNT")) == capture.chirp_count

    # a new capture between LO and HI does not tear the pair
    chirp_time = capture.chirp_time
    lo = await tb.apb.read_ok(addr("CHIRP_TIME_LO"))
    await RisingEdge(dut.clk)
    dut.time_now.value = chirp_time ^ (0xA5A5_0000 << 32)
    dut.chirp_start.value = 1
    await RisingEdge(dut.clk)
    dut.chirp_start.value = 0
    await tb.cycles(3)
    hi = await tb.apb.read_ok(addr("CHIRP_TIME_HI"))
    assert (hi << 32) | lo == chirp_time, "LO/HI pair torn by a capture"
    assert await read64(tb, "CHIRP_TIME") == chirp_time ^ (0xA5A5_0000 << 32)


async def stream_cycles(tb, model, cycles, draw):
    """Byte inputs and chirp starts from draw(cycle) for a number of cycles, irq_deadline checked
    against the model in every cycle, then the inputs idle for three cycles."""
    dut = tb.dut
    chirp_q = 0
    dl_prev = model.dl_quota
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        chirp, nbytes = draw(cycle)
        dut.chirp_start.value = chirp
        tb.rd_bytes = [b[rules.RD] for b in nbytes]
        tb.wr_bytes = [b[rules.WR] for b in nbytes]
        tb.drive_inputs()
        await ReadOnly()
        assert int(dut.irq_deadline.value) == dl_prev, "irq_deadline differs from the model"
        dl_prev = model.dl_quota
        model.step(chirp_q, nbytes)
        chirp_q = chirp
    await RisingEdge(dut.clk)
    dut.chirp_start.value = 0
    tb.clear_inputs()
    model.step(chirp_q, [[0, 0]] * NUM_PORTS)
    await tb.cycles(2)
    model.step(0, [[0, 0]] * NUM_PORTS)


async def check_streams(tb, model):
    for p in range(NUM_PORTS):
        assert await tb.apb.read_ok(addr("PORT_RD_BYTES", p)) == model.count[p][rules.RD], f"port {p} read bytes"
        assert await tb.apb.read_ok(addr("PORT_WR_BYTES", p)) == model.count[p][rules.WR], f"port {p} write bytes"
    assert await tb.apb.read_ok(addr("QUOTA_STATUS")) == model.status_word()
    dl = await tb.apb.read_ok(addr("DL_STATUS")) & hval("DL_STATUS_QUOTA_MASK")
    assert dl == model.dl_quota << rules.DL_QUOTA_BIT
    assert int(tb.dut.irq_deadline.value) == model.dl_quota


@cocotb.test()
async def test_quota(dut):
    """Byte counters restart at chirp start, and crossing a quota sets status and the deadline interrupt."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(31)
    quotas = [[rng.choice([0, 200, 700, 1500]), rng.choice([0, 300, 1000])] for _ in range(NUM_PORTS)]
    quotas[0] = [100, 100]
    for p in range(NUM_PORTS):
        await tb.apb.write_ok(addr("PORT_RD_QUOTA", p), quotas[p][0])
        await tb.apb.write_ok(addr("PORT_WR_QUOTA", p), quotas[p][1])
    await tb.apb.write_ok(addr("DL_IRQ_EN"), hval("DL_IRQ_EN_QUOTA_MASK"))
    model = StreamQuotas(quotas)

    def draw(cycle):
        chirp = int(rng.random() < 0.02)
        return chirp, [[rng.choice([0, 0, 32, 32, 16, 63]), rng.choice([0, 0, 0, 32, 8])] for _ in range(NUM_PORTS)]

    for phase in range(4):
        await stream_cycles(tb, model, 400, draw)
        await check_streams(tb, model)
        # clear a random half of the stream bits, then everything
        clear = rng.getrandbits(32)
        await tb.apb.write_ok(addr("QUOTA_STATUS"), clear)
        model.clear(clear)
        assert await tb.apb.read_ok(addr("QUOTA_STATUS")) == model.status_word()
        await tb.apb.write_ok(addr("QUOTA_STATUS"), 0xFFFF_FFFF)
        await tb.apb.write_ok(addr("DL_STATUS"), 0xFFFF_FFFF)
        model.status = [[0, 0] for _ in range(NUM_PORTS)]
        model.dl_quota = 0
        await tb.cycles(2)
        assert int(dut.irq_deadline.value) == 0
    assert any(model.quotas[p][d] for p in range(NUM_PORTS) for d in range(2))


def pack_event(**fields):
    return pkg.pack(pkg.EVENT_FIELDS, fields)


def decoded(events):
    return [pkg.unpack(pkg.EVENT_FIELDS, e) for e in events]


def random_event(rng, density):
    if rng.random() >= density:
        return 0
    kw = {n: int(rng.random() < 0.3) for n, w in pkg.EVENT_FIELDS if n != "addr"}
    kw["addr"] = rng.getrandbits(pkg.ADDR_W)
    # a partition reports up to four ecc events of a class, counts taken from the address bits
    for i, n in enumerate(("ecc_single", "ecc_double")):
        kw[n] *= 1 + (kw["addr"] >> (2 * i) & 3)
    return pack_event(**kw)


def chan_event(rng, density):
    """A channel reports DRAM read errors only."""
    if rng.random() >= density:
        return 0
    return pack_event(dram_err=1, addr=rng.getrandbits(pkg.ADDR_W))


def model_step(model, tb):
    model.step(decoded(tb.port_evt), decoded(tb.part_evt), chan_events=decoded(tb.chan_evt))


async def run_events(tb, model, rng, cycles, density, err_en, mask, dl_en):
    """Random events with the interrupts checked every cycle against the model."""
    dut = tb.dut
    irq_exp = None
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        tb.port_evt = [random_event(rng, density) for _ in range(NUM_PORTS)]
        tb.part_evt = [random_event(rng, density) for _ in range(NUM_PARTS)]
        tb.chan_evt = [chan_event(rng, density) for _ in range(NUM_CHANS)]
        tb.drive_inputs()
        await ReadOnly()
        # the interrupts follow the status of the previous cycle
        if irq_exp is not None:
            assert int(dut.irq_error.value) == irq_exp[0], "irq_error differs from the model"
            assert int(dut.irq_deadline.value) == irq_exp[1], "irq_deadline differs from the model"
        irq_exp = (model.irq_error(err_en, mask), model.irq_deadline(dl_en))
        model_step(model, tb)
    await RisingEdge(dut.clk)
    tb.clear_inputs()
    model_step(model, tb)
    await RisingEdge(dut.clk)
    model_step(model, tb)


async def check_events(tb, model):
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == model.status, "ERR_STATUS"
    assert await tb.apb.read_ok(addr("ERR_ADDR_LO")) == model.log_addr & 0xFFFF_FFFF, "ERR_ADDR_LO"
    hi = await tb.apb.read_ok(addr("ERR_ADDR_HI"))
    assert hi == (model.log_addr >> 32) | (model.log_source << 16), f"ERR_ADDR_HI 0x{hi:08x}"
    for i, c in enumerate(ERR_CLASSES):
        assert await tb.apb.read_ok(addr("ERR_COUNT_" + c)) == model.count[i], f"ERR_COUNT_{c}"
    assert await tb.apb.read_ok(addr("DL_STATUS")) & 0x7 == model.dl, "DL_STATUS"
    for p in range(NUM_PORTS):
        assert await tb.apb.read_ok(addr("PORT_CONFLICT_COUNT", p)) == model.conflict[p], f"conflict count {p}"
        assert await tb.apb.read_ok(addr("PORT_LATE_COUNT", p)) == model.late[p], f"late count {p}"


@cocotb.test()
async def test_errors(dut):
    """Error status, first address, counters, W1C, enables and the single-bit mask."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(41)
    model = ErrorLog(NUM_PORTS)
    for phase in range(6):
        err_en = rng.getrandbits(5) if phase else 0x1F
        mask = phase % 2
        dl_en = rng.getrandbits(3)
        await tb.apb.write_ok(addr("ERR_IRQ_EN"), err_en)
        await tb.apb.write_ok(addr("ECC_CTRL"), mask)
        await tb.apb.write_ok(addr("DL_IRQ_EN"), dl_en)
        await tb.cycles(2)
        await run_events(tb, model, rng, 150, 0.05 if phase < 3 else 0.3, err_en, mask, dl_en)
        await check_events(tb, model)
        if phase == 1:
            # counters restart on a write
            for c in ERR_CLASSES:
                await tb.apb.write_ok(addr("ERR_COUNT_" + c), 0, 0x1)
            for p in range(NUM_PORTS):
                await tb.apb.write_ok(addr("PORT_CONFLICT_COUNT", p), 0)
                await tb.apb.write_ok(addr("PORT_LATE_COUNT", p), 0)
            model.count = [0] * len(ERR_CLASSES)
            model.conflict = [0] * NUM_PORTS
            model.late = [0] * NUM_PORTS
            await check_events(tb, model)
        # clear some, then all status bits
        clear = rng.getrandbits(5)
        await tb.apb.write_ok(addr("ERR_STATUS"), clear)
        model.status &= ~clear
        await check_events(tb, model)
        await tb.apb.write_ok(addr("ERR_STATUS"), 0x1F)
        await tb.apb.write_ok(addr("DL_STATUS"), 0xF)
        model.status = 0
        model.dl = 0
        await tb.cycles(2)
        assert int(dut.irq_error.value) == 0 and int(dut.irq_deadline.value) == 0


@cocotb.test()
async def test_error_log_rules(dut):
    """Priority among sources, no relog while set, and a clear meeting an event."""
    tb = Tb(dut)
    await tb.start()

    async def one_cycle(port_evt=None, part_evt=None, chan_evt=None):
        await RisingEdge(dut.clk)
        tb.port_evt = port_evt or [0] * NUM_PORTS
        tb.part_evt = part_evt or [0] * NUM_PARTS
        tb.chan_evt = chan_evt or [0] * NUM_CHANS
        tb.drive_inputs()
        await RisingEdge(dut.clk)
        tb.clear_inputs()
        await tb.cycles(2)

    async def log():
        lo = await tb.apb.read_ok(addr("ERR_ADDR_LO"))
        hi = await tb.apb.read_ok(addr("ERR_ADDR_HI"))
        return ((hi & 0xFF) << 32) | lo, (hi >> 16) & 0x1F

    # partitions only: the lowest partition wins
    parts = [pack_event(slverr=1, addr=0x10_0000_0000 + k) for k in range(NUM_PARTS)]
    parts[0] = 0
    await one_cycle(part_evt=parts)
    assert await log() == (0x10_0000_0001, 17)

    # while a bit is set, nothing is logged
    await one_cycle(port_evt=[pack_event(decerr=1, addr=0x55)] + [0] * (NUM_PORTS - 1))
    assert await log() == (0x10_0000_0001, 17)
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == 0x3

    # ports win over partitions, and the lowest port wins
    await tb.apb.write_ok(addr("ERR_STATUS"), 0x1F)
    ports = [pack_event(dram_err=1, addr=0x20 + p) for p in range(NUM_PORTS)]
    ports[0] = pack_event(rsv_late=1, addr=0x99)
    await one_cycle(port_evt=ports, part_evt=[pack_event(ecc_double=1, addr=0x77)] * NUM_PARTS)
    assert await log() == (0x21, 1)
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == 0x18

    # a clearing write in the cycle of an event: the event finds the status clear and is logged
    event = [0] * (NUM_PORTS - 1) + [pack_event(ecc_single=1, addr=0xAB_CDEF_0123)]

    def inject():
        tb.port_evt = event
        tb.drive_inputs()
        cocotb.start_soon(drop_events())

    async def drop_events():
        await RisingEdge(dut.clk)
        tb.clear_inputs()

    await tb.apb.write(addr("ERR_STATUS"), 0x1F, on_access=inject)
    await tb.cycles(2)
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == 0x4
    assert await log() == (0xAB_CDEF_0123, NUM_PORTS - 1)

    # an event in the cycle of a clear of its own bit keeps the bit
    event = [pack_event(ecc_single=1, addr=0x1)] + [0] * (NUM_PORTS - 1)
    await tb.apb.write(addr("ERR_STATUS"), 0x4, on_access=inject)
    await tb.cycles(2)
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == 0x4
    assert await log() == (0x1, 0)


@cocotb.test()
async def test_error_log_channels(dut):
    """DRAM read errors of each channel are logged as source 24 + c, the lowest channel first and
    behind every port and partition, and ERR_COUNT_DRAM_ERR adds the errors of every channel of a
    cycle."""
    tb = Tb(dut)
    await tb.start()
    model = ErrorLog(NUM_PORTS)
    rng = random.Random(71)
    dram_err = ERR_CLASSES.index("DRAM_ERR")

    async def one_cycle(port_evt=None, part_evt=None, chan_evt=None):
        await RisingEdge(dut.clk)
        tb.port_evt = port_evt or [0] * NUM_PORTS
        tb.part_evt = part_evt or [0] * NUM_PARTS
        tb.chan_evt = chan_evt or [0] * NUM_CHANS
        tb.drive_inputs()
        model_step(model, tb)
        await RisingEdge(dut.clk)
        tb.clear_inputs()
        for _ in range(3):
            model_step(model, tb)
            await RisingEdge(dut.clk)

    async def log():
        lo = await tb.apb.read_ok(addr("ERR_ADDR_LO"))
        hi = await tb.apb.read_ok(addr("ERR_ADDR_HI"))
        return ((hi & 0xFF) << 32) | lo, (hi >> 16) & 0x1F

    async def clear():
        await tb.apb.write_ok(addr("ERR_STATUS"), 0x1F)
        model.status = 0

    def chans(*numbers):
        return [pack_event(dram_err=1, addr=0x30_0000_0000 + 0x40 * c) if c in numbers else 0
                for c in range(NUM_CHANS)]

    # every channel alone, then every pair of channels
    for c in range(NUM_CHANS):
        await one_cycle(chan_evt=chans(c))
        assert await log() == (0x30_0000_0000 + 0x40 * c, CHAN_SOURCE + c), f"channel {c} alone"
        assert await log() == (model.log_addr, model.log_source)
        await clear()
    for low in range(NUM_CHANS):
        for high in range(low + 1, NUM_CHANS):
            await one_cycle(chan_evt=chans(low, high))
            assert await log() == (0x30_0000_0000 + 0x40 * low, CHAN_SOURCE + low), f"channels {low}, {high}"
            await clear()

    # a partition wins over every channel, and a port over both
    everything = chans(*range(NUM_CHANS))
    part = [0] * NUM_PARTS
    part[NUM_PARTS - 1] = pack_event(ecc_single=1, addr=0x123)
    await one_cycle(part_evt=part, chan_evt=everything)
    assert await log() == (0x123, 16 + NUM_PARTS - 1)
    await clear()
    port = [0] * NUM_PORTS
    port[NUM_PORTS - 1] = pack_event(slverr=1, addr=0x456)
    await one_cycle(port_evt=port, part_evt=part, chan_evt=everything)
    assert await log() == (0x456, NUM_PORTS - 1)
    await clear()

    # the count adds the errors of every channel of a cycle, with those of ports and partitions
    await tb.apb.write_ok(addr("ERR_COUNT_DRAM_ERR"), 0, 0x1)
    await tb.cycles(2)
    model.count[dram_err] = 0
    model.pending[dram_err] = 0
    await one_cycle(chan_evt=everything)
    assert await tb.apb.read_ok(addr("ERR_COUNT_DRAM_ERR")) == NUM_CHANS
    await one_cycle(port_evt=[pack_event(dram_err=1)] * NUM_PORTS, chan_evt=chans(0, NUM_CHANS - 1))
    assert await tb.apb.read_ok(addr("ERR_COUNT_DRAM_ERR")) == NUM_CHANS + NUM_PORTS + 2
    assert model.count[dram_err] == NUM_CHANS + NUM_PORTS + 2
    await clear()

    # random mixtures against the model
    for _ in range(40):
        await one_cycle([random_event(rng, 0.1) for _ in range(NUM_PORTS)],
                        [random_event(rng, 0.2) for _ in range(NUM_PARTS)],
                        [chan_event(rng, 0.5) for _ in range(NUM_CHANS)])
        await check_events(tb, model)
        await clear()


@cocotb.test()
async def test_error_count_saturation(dut):
    """Error counters stop at 0xFFFF_FFFF while status, log and interrupts go on, and a clearing
    write restarts a saturated counter from the count added in its cycle, whatever PSTRB is."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(83)
    model = ErrorLog(NUM_PORTS)
    single = ERR_CLASSES.index("ECC_SINGLE")
    count_addr = [addr("ERR_COUNT_" + c) for c in ERR_CLASSES]
    await tb.apb.write_ok(addr("ERR_IRQ_EN"), 0x1F)
    await tb.cycles(2)

    # Counting to the top from reset takes 2^32 / (4 x NUM_PARTS) cycles of ECC events, hours
    # in this bench, so the counters are loaded close to it through the hierarchy.
    start = [rules.COUNT_MAX - below for below in (3, 1, 70, 20, 0)]
    dut.u_regs.u_err.err_count.value = pkg.pack_array(start, 32)
    model.count = list(start)
    await tb.cycles(2)
    for i, c in enumerate(ERR_CLASSES):
        assert await tb.apb.read_ok(count_addr[i]) == start[i], f"ERR_COUNT_{c} not loaded"

    # the model follows every cycle, with the W1C and counter writes seen at the APB pins
    mismatches = []

    async def follow():
        irq_exp = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if irq_exp is not None and int(dut.irq_error.value) != irq_exp:
                mismatches.append(f"irq_error {int(dut.irq_error.value)}, model {irq_exp}")
            irq_exp = model.irq_error(0x1F, 0)
            clear = count_clear = 0
            if int(dut.psel.value) and int(dut.penable.value) and int(dut.pwrite.value) \
                    and not int(dut.pready.value):
                where = int(dut.paddr.value) & ~3
                if where == addr("ERR_STATUS") and int(dut.pstrb.value) & 1:
                    clear = int(dut.pwdata.value) & 0x1F
                if where in count_addr:
                    count_clear = 1 << count_addr.index(where)
            model.step(decoded(tb.port_evt), decoded(tb.part_evt), clear, decoded(tb.chan_evt), count_clear)

    follower = cocotb.start_soon(follow())

    async def one_cycle(port_evt=None, part_evt=None, chan_evt=None):
        await RisingEdge(dut.clk)
        tb.port_evt = port_evt or [0] * NUM_PORTS
        tb.part_evt = part_evt or [0] * NUM_PARTS
        tb.chan_evt = chan_evt or [0] * NUM_CHANS
        tb.drive_inputs()

    async def quiet_then_check():
        await one_cycle()
        await tb.cycles(2)
        await check_events(tb, model)

    def ecc(*counts):
        counts = list(counts) + [0] * (NUM_PARTS - len(counts))
        return [pack_event(ecc_single=n, addr=0x10_0000_0040 * (k + 1)) if n else 0 for k, n in enumerate(counts)]

    # ECC_SINGLE climbs to exactly its maximum
    remaining = rules.COUNT_MAX - start[single]
    while remaining:
        counts = [min(4, max(0, remaining - 4 * k)) for k in range(NUM_PARTS)]
        remaining -= sum(counts)
        await one_cycle(part_evt=ecc(*counts))
    await quiet_then_check()
    assert model.count[single] == rules.COUNT_MAX

    # one event past it saturates, beside a counter already at the top and one just below
    await one_cycle(port_evt=[pack_event(decerr=1, addr=0x40)] * 2 + [0] * (NUM_PORTS - 2),
                    part_evt=ecc(1), chan_evt=[pack_event(dram_err=1, addr=0x80)] * NUM_CHANS)
    await quiet_then_check()
    assert model.count == [rules.COUNT_MAX - 1, rules.COUNT_MAX - 1, rules.COUNT_MAX, rules.COUNT_MAX - 20,
                           rules.COUNT_MAX]

    # random traffic of every source takes every counter to the top and keeps it there
    for _ in range(300):
        await one_cycle([random_event(rng, 0.3) for _ in range(NUM_PORTS)],
                        [random_event(rng, 0.3) for _ in range(NUM_PARTS)],
                        [chan_event(rng, 0.3) for _ in range(NUM_CHANS)])
    await quiet_then_check()
    assert model.count == [rules.COUNT_MAX] * len(ERR_CLASSES)
    assert model.status == 0x1F and int(dut.irq_error.value) == 1

    # a clearing write restarts from the count of its cycle and counting goes on
    def setup_events():
        tb.part_evt = ecc(3)
        tb.drive_inputs()

    def access_events():
        tb.part_evt = ecc(1, 1)
        tb.drive_inputs()
        cocotb.start_soon(drop_events())

    async def drop_events():
        await RisingEdge(dut.clk)
        tb.clear_inputs()

    assert await tb.apb.write(count_addr[single], 0, 0x2, on_setup=setup_events, on_access=access_events) == 0
    await tb.cycles(2)
    assert await tb.apb.read_ok(count_addr[single]) == model.count[single]
    assert model.count[single] == 3 + 2, "the clearing write did not meet the events"
    for _ in range(40):
        await one_cycle(part_evt=ecc(*(rng.randrange(5) for _ in range(NUM_PARTS))))
    await quiet_then_check()
    assert 5 < model.count[single] < rules.COUNT_MAX

    follower.cancel()
    assert not mismatches, mismatches[:5]


@cocotb.test()
async def test_chan_blocks(dut):
    """The register block of each DRAM channel sets only that channel's enable and timing set."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(73)
    reset = [hval(f"CHAN_TIMING{i}_RESET") for i in range(6)]
    sets = [list(reset) for _ in range(NUM_CHANS)]
    every = (1 << NUM_CHANS) - 1
    for c in range(NUM_CHANS):
        await tb.apb.write_ok(addr("CHAN_CTRL", c), 0)
        assert int(dut.cfg_dram_enable.value) == every & ~(1 << c), f"enables with channel {c} off"
        for d in range(NUM_CHANS):
            assert await tb.apb.read_ok(addr("CHAN_CTRL", d)) == int(d != c)
            if d != c:
                assert await tb.apb.write(addr("CHAN_TIMING0", d), 0) == 1, f"channel {d} running"
        for i in range(6):
            w = rng.getrandbits(32) & BY_NAME[f"GLG_MSS_CHAN_TIMING{i}"][0].mask
            await tb.apb.write_ok(addr(f"CHAN_TIMING{i}", c), w)
            sets[c][i] = w
        for d in range(NUM_CHANS):
            assert tb.cfg_timing(d) == rules.timing_fields(sets[d]), f"channel {d} after writes to {c}"
        await tb.apb.write_ok(addr("CHAN_CTRL", c), 1)
    assert int(dut.cfg_dram_enable.value) == every
    for c in range(NUM_CHANS):
        for i in range(6):
            assert await tb.apb.read_ok(addr(f"CHAN_TIMING{i}", c)) == sets[c][i], f"channel {c} TIMING{i}"


@cocotb.test()
async def test_write_checks(dut):
    """PSLVERR and no effect for illegal split, cube and tile values, active copies and running timing."""
    tb = Tb(dut)
    await tb.start()
    k = NUM_PARTS - 1
    split = part_addr("SPLIT", k)
    current = 16
    for ways in list(range(0, 40)) + [0x80, 0xFF, 0x100 | 8]:
        err = await tb.apb.write(split, ways)
        ok = (ways & 0xFF) % 2 == 0 and (ways & 0xFF) <= 16
        assert err == (not ok), f"split {ways}: PSLVERR {err}"
        if ok:
            current = ways & 0xFF
        assert await tb.apb.read_ok(split) == current

    cube0 = part_addr("CUBE0", k)
    base = hval("PART_CUBE0_RESET")
    cases = [(b, c, v) for b in (6, 7, 10, 11) for c in (5, 6, 9, 10) for v in (0, 1, 256, 257)]
    for b, c, v in cases:
        value = b | (c << 4) | (v << 8)
        ok = 7 <= b <= 10 and 6 <= c <= 9 and 1 <= v <= 256
        assert await tb.apb.write(cube0, value) == (not ok), f"CUBE0 {b} {c} {v}"
        if ok:
            base = value
        assert await tb.apb.read_ok(cube0) == base
    assert await tb.apb.write(cube0, 0x0F, 0x1) == 1, "byte write making CUBE0 illegal accepted"
    assert await tb.apb.read_ok(cube0) == base

    cube3 = part_addr("CUBE3", k)
    for tr in range(8):
        for tc in range(8):
            for tv in (0, 3, 6, 7):
                ok = tr + tc + tv == 6
                err = await tb.apb.write(cube3, (tr << 16) | (tc << 20) | (tv << 24))
                assert err == (not ok), f"tile {tr} {tc} {tv}"

    for s in PART_REGS + ("SLOT",):
        assert await tb.apb.write(part_addr(s, k, active=True), 0) == 1, f"active {s} writable"

    # timing registers of a running channel
    c = NUM_CHANS - 1
    t0 = addr("CHAN_TIMING0", c)
    before = tb.cfg_timing(c)
    assert await tb.apb.write(t0, 0x0102_0304) == 1
    assert await tb.apb.read_ok(t0) == hval("CHAN_TIMING0_RESET")
    assert tb.cfg_timing(c) == before
    await tb.apb.write_ok(addr("CHAN_CTRL", c), 0)
    assert int(dut.cfg_dram_enable.value) >> c & 1 == 0
    await tb.apb.write_ok(t0, 0x0102_0304)
    assert tb.cfg_timing(c)["t_rcd"] == 4 and tb.cfg_timing(c)["t_rc"] == 1
    await tb.apb.write_ok(addr("CHAN_CTRL", c), 1)
    assert await tb.apb.write(t0, 0) == 1
    assert await tb.apb.read_ok(t0) == 0x0102_0304


@cocotb.test()
async def test_global_cfg(dut):
    """DRAM timing sets, enables, scrub interval, ECC mask and status inputs reach their outputs."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(51)
    for c in range(NUM_CHANS):
        assert tb.cfg_timing(c) == rules.timing_fields([hval(f"CHAN_TIMING{i}_RESET") for i in range(6)])
    assert int(dut.cfg_dram_enable.value) == (1 << NUM_CHANS) - 1
    sets = []
    for c in range(NUM_CHANS):
        await tb.apb.write_ok(addr("CHAN_CTRL", c), 0)
        words = []
        for i in range(6):
            w = rng.getrandbits(32) & BY_NAME[f"GLG_MSS_CHAN_TIMING{i}"][0].mask
            await tb.apb.write_ok(addr(f"CHAN_TIMING{i}", c), w)
            words.append(w)
        sets.append(words)
        if c % 2 == 0:
            await tb.apb.write_ok(addr("CHAN_CTRL", c), 1)
    for c in range(NUM_CHANS):
        assert tb.cfg_timing(c) == rules.timing_fields(sets[c]), f"channel {c} timing"
    assert int(dut.cfg_dram_enable.value) == sum(1 << c for c in range(0, NUM_CHANS, 2))

    assert int(dut.cfg_scrub_interval.value) == hval("SCRUB_INTERVAL_RESET")
    await tb.apb.write_ok(addr("SCRUB_INTERVAL"), 0xFF12_3456)
    assert int(dut.cfg_scrub_interval.value) == 0x12_3456
    assert int(dut.cfg_ecc_single_mask.value) == 0
    await tb.apb.write_ok(addr("ECC_CTRL"), 0xFFFF_FFFF)
    assert int(dut.cfg_ecc_single_mask.value) == 1

    for _ in range(4):
        init = rng.getrandbits(1)
        full = rng.getrandbits(NUM_PARTS)
        busy = rng.getrandbits(NUM_PARTS)
        dut.init_done.value = init
        dut.full_table.value = full
        dut.handover_busy.value = busy
        assert await tb.apb.read_ok(addr("STATUS")) == init | (full << 8) | (busy << 16)


@cocotb.test()
async def test_handover_status(dut):
    """Hand-over end and deferred split: sticky W1C bits per partition, each raising irq_error when enabled."""
    tb = Tb(dut)
    await tb.start()
    status = addr("HANDOVER_STATUS")
    enable = addr("HANDOVER_IRQ_EN")
    model = HandoverStatus()
    done_bit = [1 << k for k in range(NUM_PARTS)]
    deferred_bit = [1 << (model.DEFERRED_SHIFT + k) for k in range(NUM_PARTS)]

    async def pulse(sig, k):
        await RisingEdge(dut.clk)
        sig.value = 1 << k
        await RisingEdge(dut.clk)
        sig.value = 0

    def pulse_now(sig, k):
        sig.value = 1 << k

        async def drop():
            await RisingEdge(dut.clk)
            sig.value = 0

        cocotb.start_soon(drop())

    async def clear(word, strb=0xF):
        await tb.apb.write_ok(status, word, strb)
        model.step(clear=rules.merge(0, word, strb))

    # a split armed while the partition's hand-over runs is kept back and flagged
    async def hold_split(k, split):
        await tb.apb.write_ok(part_addr("SPLIT", k), split)
        await tb.apb.write_ok(addr("ARM"), 1 << k)
        dut.handover_busy.value = 1 << k

    for k in range(NUM_PARTS):
        await pulse(dut.handover_done, k)
        model.step(done=1 << k)
        await hold_split(k, 8)
        await tb.frame()
        dut.handover_busy.value = 0
        model.step(deferred=1 << k)
        await tb.cycles(1)
        assert await tb.apb.read_ok(status) == model.status, f"partition {k}: status 0x{model.status:x} expected"
        assert int(dut.irq_error.value) == model.irq(0), "hand-over status raised irq_error while disabled"

    # each enable bit lets its own status bit through to irq_error, one cycle after the write
    for bit in done_bit + deferred_bit:
        await tb.apb.write_ok(enable, bit)
        await tb.cycles(2)
        assert int(dut.irq_error.value) == model.irq(bit), f"enable 0x{bit:x} does not raise irq_error"
    await tb.apb.write_ok(enable, 0)
    await tb.cycles(2)
    assert int(dut.irq_error.value) == model.irq(0)

    # write-one-to-clear with byte strobes: lane 0 holds DONE, lane 1 SPLIT_DEFERRED
    await clear(0xFFFF_FFFF, 0x2)
    assert await tb.apb.read_ok(status) == model.status
    await clear(done_bit[0])
    assert await tb.apb.read_ok(status) == model.status

    # a pulse in the first access cycle of a clearing write wins
    await tb.apb.write(status, 0xFFFF_FFFF, on_access=lambda: pulse_now(dut.handover_done, 0))
    model.step(done=1, clear=0xFFFF_FFFF)
    await tb.cycles(1)
    assert await tb.apb.read_ok(status) == model.status, "clear in the pulse cycle won over the pulse"
    # the frame pin in the setup cycle reaches the registers in the first access cycle
    await hold_split(NUM_PARTS - 1, 4)
    await tb.apb.write(status, 0xFFFF_FFFF, on_setup=lambda: pulse_now(dut.frame_start, 0))
    model.step(deferred=1 << (NUM_PARTS - 1), clear=0xFFFF_FFFF)
    await tb.cycles(1)
    dut.handover_busy.value = 0
    assert await tb.apb.read_ok(status) == model.status

    # the interrupt follows the status bit down when it is cleared
    await tb.apb.write_ok(enable, sum(deferred_bit))
    await tb.cycles(2)
    assert int(dut.irq_error.value) == model.irq(sum(deferred_bit)) == 1
    await clear(0xFFFF_FFFF)
    await tb.cycles(2)
    assert int(dut.irq_error.value) == model.irq(sum(deferred_bit)) == 0
    assert await tb.apb.read_ok(enable) == sum(deferred_bit)

    # reset clears status and enables
    await pulse(dut.handover_done, 0)
    await tb.reset()
    assert await tb.apb.read_ok(status) == 0 and await tb.apb.read_ok(enable) == 0


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic returns every register and output to reset, and the first cycle after works."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(61)
    safety_rng = random.Random(62)
    writable = [r for r in REGS if r.access in ("RW", "W1S") and not r.name.startswith("GLG_MSS_CHAN_TIMING")
                and not r.name.startswith("GLG_MSS_SAFETY_")]
    running = True

    async def traffic():
        last_frame = -4
        cycle = 0
        while running:
            await RisingEdge(dut.clk)
            cycle += 1
            tb.port_evt = [random_event(rng, 0.2) for _ in range(NUM_PORTS)]
            tb.part_evt = [random_event(rng, 0.2) for _ in range(NUM_PARTS)]
            tb.chan_evt = [chan_event(rng, 0.2) for _ in range(NUM_CHANS)]
            tb.rd_bytes = [rng.choice([0, 32]) for _ in range(NUM_PORTS)]
            tb.wr_bytes = [rng.choice([0, 32]) for _ in range(NUM_PORTS)]
            tb.drive_inputs()
            dut.chirp_start.value = int(rng.random() < 0.05)
            frame = rng.random() < 0.02 and cycle - last_frame >= 4
            last_frame = cycle if frame else last_frame
            dut.frame_start.value = int(frame)
            dut.time_now.value = rng.getrandbits(64)
            drive_safety(dut, random_report(safety_rng, 0.02))

    async def writer():
        while True:
            r = rng.choice(writable)
            short = r.name[len("GLG_MSS_PART_"):]
            value = rules.random_legal(rng, short, r.mask) if r.name.startswith("GLG_MSS_PART_") else rng.getrandbits(32)
            await tb.apb.write(r.addr, value)

    for p in range(NUM_PORTS):
        await tb.apb.write_ok(addr("PORT_RD_QUOTA", p), 64)
    await tb.apb.write_ok(addr("ERR_IRQ_EN"), 0x1F)
    await tb.apb.write_ok(addr("DL_IRQ_EN"), 0xF)
    await tb.apb.write_ok(addr("SAFETY_IRQ_EN"), SAFETY_ALL)
    await tb.apb.write_ok(addr("SAFETY_ALARM_EN"), SAFETY_ALL & ~1)
    traffic_task = cocotb.start_soon(traffic())
    writer_task = cocotb.start_soon(writer())
    await tb.cycles(400)
    assert int(dut.irq_error.value) and int(dut.irq_deadline.value), "traffic raised no interrupt"
    assert int(dut.safety_alarm.value), "safety reports raised no alarm"

    # reset in the middle of a transfer
    while not (int(dut.psel.value) and int(dut.penable.value)):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    writer_task.cancel()
    tb.apb.busy = False
    tb.apb.idle()
    await tb.cycles(3)
    running = False
    await traffic_task
    tb.clear_inputs()
    dut.chirp_start.value = 0
    dut.frame_start.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    # first cycle after reset: a write, then every register at its reset value
    assert await tb.apb.write(addr("SCRUB_INTERVAL"), 0x77, now=True) == 0
    assert await tb.apb.read_ok(addr("SCRUB_INTERVAL")) == 0x77
    await tb.apb.write_ok(addr("SCRUB_INTERVAL"), hval("SCRUB_INTERVAL_RESET"))
    assert int(dut.irq_error.value) == 0 and int(dut.irq_deadline.value) == 0
    assert int(dut.safety_alarm.value) == 0 and int(dut.safety_test.value) == 0
    for r in REGS:
        data = await tb.apb.read_ok(r.addr)
        assert data == r.reset, f"{r.name}{r.instance}: 0x{data:08x} after reset"
    for k in range(NUM_PARTS):
        check_cfg_part(tb, k, reset_words(), [0] * pkg.SLOT_ENTRIES, "after reset")
        assert tb.cfg_part(k, prev=True) == rules.part_fields(reset_words(), ROW_W)
    assert tb.cfg_class() == 0
    assert int(dut.cfg_frame_parity.value) == 0
    assert int(dut.cfg_dram_enable.value) == (1 << NUM_CHANS) - 1



@cocotb.test()
async def test_byte_count_saturation(dut):
    """Byte counters stop at 0xFFFF_FFFF, a stream crosses its quota once on the way and not again
    after its status is cleared, and a chirp start restarts a saturated counter from the bytes of
    its cycle."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(89)
    top = rules.COUNT_MAX
    quotas = [[top - 1, 0]] + [[rng.choice([0, top - 50]), rng.choice([0, top - 1])]
                               for _ in range(NUM_PORTS - 1)]
    for p in range(NUM_PORTS):
        await tb.apb.write_ok(addr("PORT_RD_QUOTA", p), quotas[p][rules.RD])
        await tb.apb.write_ok(addr("PORT_WR_QUOTA", p), quotas[p][rules.WR])
    await tb.apb.write_ok(addr("DL_IRQ_EN"), hval("DL_IRQ_EN_QUOTA_MASK"))
    model = StreamQuotas(quotas)

    # Counting to the top takes 2^27 cycles of full beats without a chirp start, so the counters
    # are loaded close to it through the hierarchy.
    for p in range(NUM_PORTS):
        model.count[p] = [top - 100 - p, top - 40]
        stream = dut.u_regs.g_port[p].u_stream
        stream.rd_count.value = model.count[p][rules.RD]
        stream.wr_count.value = model.count[p][rules.WR]
    await tb.cycles(2)

    async def check():
        await check_streams(tb, model)

    async def run(cycles, beat_bytes, chirp_cycle=None):
        def draw(cycle):
            return int(cycle == chirp_cycle), [[rng.choice(beat_bytes), rng.choice(beat_bytes)] for _ in range(NUM_PORTS)]
        await stream_cycles(tb, model, cycles, draw)

    await check()

    # full beats take every counter past the top, and port 0 over its quota
    await run(12, [32])
    await check()
    assert all(count == [top, top] for count in model.count)
    assert model.status[0][rules.RD] == 1

    # saturated counters stay above their quotas, so a cleared status is not set again
    await tb.apb.write_ok(addr("QUOTA_STATUS"), 0xFFFF_FFFF)
    await tb.apb.write_ok(addr("DL_STATUS"), 0xFFFF_FFFF)
    model.clear(0xFFFF_FFFF)
    model.dl_quota = 0
    await run(30, [0, 1, 16, 32])
    await check()
    assert all(count == [top, top] for count in model.count) and model.status_word() == 0

    # a chirp start restarts every counter from the bytes of its cycle
    await run(8, [8, 32], chirp_cycle=3)
    await check()
    assert all(0 < count < 8 * 32 for pair in model.count for count in pair)

@cocotb.test()
async def test_quota_chirp_boundary(dut):
    """A stream over a small quota at a chirp start crosses again in the new chirp."""
    tb = Tb(dut)
    await tb.start()
    await tb.apb.write_ok(addr("PORT_RD_QUOTA", 0), 20)
    await tb.apb.write_ok(addr("DL_IRQ_EN"), hval("DL_IRQ_EN_QUOTA_MASK"))
    tb.rd_bytes = [32] + [0] * (NUM_PORTS - 1)
    await RisingEdge(dut.clk)
    tb.drive_inputs()
    await tb.cycles(6)
    assert await tb.apb.read_ok(addr("QUOTA_STATUS")) == 1
    await tb.apb.write_ok(addr("QUOTA_STATUS"), 1)
    await tb.apb.write_ok(addr("DL_STATUS"), 0xF)
    assert await tb.apb.read_ok(addr("QUOTA_STATUS")) == 0, "no new crossing within one chirp"
    await tb.pulse(dut.chirp_start)
    await tb.cycles(4)
    assert await tb.apb.read_ok(addr("QUOTA_STATUS")) == 1, "no crossing in the new chirp"
    assert await tb.apb.read_ok(addr("DL_STATUS")) == hval("DL_STATUS_QUOTA_MASK")
    tb.clear_inputs()


def safety_first_word(bit):
    """SAFETY_FIRST for a first error reported on status bit `bit`."""
    if bit < SAFETY_XBAR_SHIFT:
        group, part = bit % pkg.SAFE_PART_GROUPS, bit // pkg.SAFE_PART_GROUPS
    else:
        group, part = hval("SAFETY_GROUP_XREQ") + bit - SAFETY_XBAR_SHIFT, 0
    return (1 << hval("SAFETY_FIRST_VALID_SHIFT") | part << hval("SAFETY_FIRST_PART_SHIFT")
            | group << hval("SAFETY_FIRST_GROUP_SHIFT"))


class SafetyModel:
    """SAFETY registers after each cycle, as the register description gives them."""

    def __init__(self):
        self.status = hval("SAFETY_STATUS_RESET")
        self.irq_en = hval("SAFETY_IRQ_EN_RESET")
        self.alarm_en = hval("SAFETY_ALARM_EN_RESET")
        self.first = hval("SAFETY_FIRST_RESET")
        self.time = 0
        # how often the rules under test were met
        self.loads = 0
        self.loads_on_clear = 0
        self.events_over_clear = 0
        self.held = 0

    def step(self, report, time_seen, write=None):
        """One cycle: the reports at glg_regs, the time_now it sees (the pin a cycle earlier),
        and a write whose first access cycle this is."""
        clear = 0
        if write is not None:
            name, value, strb = write
            if name == "SAFETY_STATUS":
                clear = rules.merge(0, value, strb) & SAFETY_ALL
            elif name == "SAFETY_IRQ_EN":
                self.irq_en = rules.merge(self.irq_en, value, strb) & SAFETY_ALL
            elif name == "SAFETY_ALARM_EN":
                self.alarm_en = rules.merge(self.alarm_en, value, strb) & SAFETY_ALL
        kept = self.status & ~clear
        if report and kept == 0:
            self.first = safety_first_word((report & -report).bit_length() - 1)
            self.time = time_seen
            self.loads += 1
            self.loads_on_clear += self.status != 0
        elif report:
            self.held += 1
        self.events_over_clear += (report & clear & self.status) != 0
        self.status = kept | report

    def irq(self):
        return int(self.status & self.irq_en != 0)

    def alarm(self):
        return int(self.status & self.alarm_en != 0)


class SafetyBench:
    """Steps the model with the block, cycle by cycle, and checks irq_error and safety_alarm
    in every cycle. The other interrupt sources stay quiet."""

    def __init__(self, tb, model):
        self.tb = tb
        self.model = model
        self.writes = []
        self.time_seen = int(tb.dut.time_now.value)
        self.expect = (model.irq(), model.alarm())

    async def write(self, name, value, strb=0xF, **hooks):
        """A write for a caller that steps the cycles itself."""

        def seen():
            self.writes.append((name, value, strb))
            if "on_access" in hooks:
                hooks["on_access"]()

        return await self.tb.apb.write(addr(name), value, strb, on_access=seen)

    async def apply(self, name, value, strb=0xF, report=0):
        """A write with every cycle stepped, and `report` in its first access cycle, then two
        quiet cycles so that the outputs follow the model again."""
        task = cocotb.start_soon(self.write(name, value, strb,
                                            on_access=lambda: report_one_cycle(self.tb.dut, report)))
        while not task.done():
            await self.cycle(None, self.time_seen)
        assert await task == 0, f"{name} write refused"
        await self.settle(2)

    async def cycle(self, report, time_pin):
        """One cycle with `report` at glg_regs, or with whatever a write hook drives when None."""
        dut = self.tb.dut
        await RisingEdge(dut.clk)
        if report is not None:
            drive_safety(dut, report)
        dut.time_now.value = time_pin
        await ReadOnly()
        if report is None:
            report = int(dut.part_safety.value) | int(dut.xbar_safety.value) << SAFETY_XBAR_SHIFT
        assert (int(dut.irq_error.value), int(dut.safety_alarm.value)) == self.expect, \
            f"irq_error, safety_alarm {self.expect} expected"
        self.expect = (self.model.irq(), self.model.alarm())
        assert len(self.writes) <= 1
        self.model.step(report, self.time_seen, self.writes.pop() if self.writes else None)
        self.time_seen = time_pin

    async def run(self, reports, times):
        for report, time_pin in zip(reports, times):
            await self.cycle(report, time_pin)

    async def settle(self, cycles=3):
        for _ in range(cycles):
            await self.cycle(0, self.time_seen)

    async def check_registers(self):
        model = self.model
        assert await self.tb.apb.read_ok(addr("SAFETY_STATUS")) == model.status, "SAFETY_STATUS"
        assert await self.tb.apb.read_ok(addr("SAFETY_IRQ_EN")) == model.irq_en, "SAFETY_IRQ_EN"
        assert await self.tb.apb.read_ok(addr("SAFETY_ALARM_EN")) == model.alarm_en, "SAFETY_ALARM_EN"
        first = await self.tb.apb.read_ok(addr("SAFETY_FIRST"))
        assert first == model.first, f"SAFETY_FIRST 0x{first:08x}, expected 0x{model.first:08x}"
        assert await read64(self.tb, "SAFETY_TIME") == model.time, "SAFETY_TIME"


def report_one_cycle(dut, bits):
    """Reports in the current cycle only, from inside an APB hook."""
    drive_safety(dut, bits)

    async def drop():
        await RisingEdge(dut.clk)
        drive_safety(dut, 0)

    cocotb.start_soon(drop())


def random_report(rng, density):
    if rng.random() >= density:
        return 0
    if rng.random() < 0.5:
        return 1 << rng.choice(SAFETY_BITS)
    return rng.getrandbits(32) & rng.getrandbits(32) & SAFETY_ALL


@cocotb.test()
async def test_safety_each_bit(dut):
    """Every implemented SAFETY_STATUS bit: set from its group's report, first-error record,
    irq_error and safety_alarm two cycles after the report at glg_regs (x + 4), and W1C."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(71)
    model = SafetyModel()
    bench = SafetyBench(tb, model)
    assert len(SAFETY_BITS) == NUM_PARTS * pkg.SAFE_PART_GROUPS + pkg.SAFE_XBAR_GROUPS
    for bit in SAFETY_BITS:
        await bench.apply("SAFETY_IRQ_EN", 1 << bit if rng.random() < 0.5 else 0)
        await bench.run([0, 1 << bit, 0, 0, 0], [rng.getrandbits(64) for _ in range(5)])
        assert model.status == 1 << bit and model.first == safety_first_word(bit)
        await bench.check_registers()
        # a clear of every other bit leaves it, its own clears it
        await bench.apply("SAFETY_STATUS", SAFETY_ALL & ~(1 << bit))
        assert await tb.apb.read_ok(addr("SAFETY_STATUS")) == 1 << bit
        await bench.apply("SAFETY_STATUS", 1 << bit)
        await bench.check_registers()
        assert model.status == 0 and int(dut.safety_alarm.value) == 0 and int(dut.irq_error.value) == 0


@cocotb.test()
async def test_safety_status_cycle(dut):
    """A report at glg_regs in cycle c (x + 2) is readable in cycle c + 1 and not in c."""
    tb = Tb(dut)
    await tb.start()
    bit = SAFETY_BITS[-1]

    def report_now():
        report_one_cycle(dut, 1 << bit)

    # a read returns the register as it is in its first access cycle
    data, err = await tb.apb.read(addr("SAFETY_STATUS"), on_access=report_now)
    assert not err and data == 0, "status set in the cycle of the report"
    await tb.apb.write_ok(addr("SAFETY_STATUS"), SAFETY_ALL)
    data, err = await tb.apb.read(addr("SAFETY_STATUS"), on_setup=report_now)
    assert not err and data == 1 << bit, "status not set in the cycle after the report"


@cocotb.test()
async def test_safety_random(dut):
    """Random reports, clearing writes and enable writes against the model in every cycle:
    event over clear, first error with the lowest bit, hold until all clear, clear in the
    cycle of the report, time of cycle x + 1, irq_error and safety_alarm."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(73)
    model = SafetyModel()
    bench = SafetyBench(tb, model)
    names = ["SAFETY_STATUS"] * 4 + ["SAFETY_IRQ_EN", "SAFETY_ALARM_EN"]

    async def writer(count):
        for _ in range(count):
            await tb.cycles(rng.randrange(0, 4))
            name = rng.choice(names)
            value = rng.choice([0xFFFF_FFFF, SAFETY_ALL, rng.getrandbits(32)])
            strb = 0xF if rng.random() < 0.7 else rng.randrange(16)
            assert await bench.write(name, value, strb) == 0, f"{name} write refused"

    for phase, density in enumerate((0.05, 0.2, 0.6, 0.1)):
        task = cocotb.start_soon(writer(120))
        while not task.done():
            await bench.cycle(random_report(rng, density), rng.getrandbits(64))
        await task
        await bench.settle()
        await bench.check_registers()
    assert model.loads > 20 and model.loads_on_clear > 3, (model.loads, model.loads_on_clear)
    assert model.events_over_clear > 3 and model.held > 20, (model.events_over_clear, model.held)


@cocotb.test()
async def test_safety_first_rules(dut):
    """First-error record: the lowest bit of a cycle wins, later reports do not replace it,
    a partial clear keeps it, and a report meeting the clear of the last bit replaces it."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(75)
    model = SafetyModel()
    bench = SafetyBench(tb, model)
    top = SAFETY_BITS[-1]
    low, mid = SAFETY_BITS[1], SAFETY_BITS[len(SAFETY_BITS) // 2]

    # lowest bit of the cycle, and the time of the cycle before it at the pins
    times = [rng.getrandbits(64) for _ in range(4)]
    await bench.run([0, 1 << top | 1 << mid | 1 << low, 0, 0], times)
    assert model.first == safety_first_word(low) and model.time == times[0]
    await bench.check_registers()

    # held through later reports and a partial clear
    await bench.run([1 << SAFETY_BITS[0], 0], [rng.getrandbits(64) for _ in range(2)])
    await bench.apply("SAFETY_STATUS", 1 << low | 1 << SAFETY_BITS[0])
    await bench.run([1 << top, 0, 0], [rng.getrandbits(64) for _ in range(3)])
    assert model.first == safety_first_word(low)
    await bench.check_registers()

    # a report in the first access cycle of the write that clears the last bit is recorded
    await bench.apply("SAFETY_STATUS", SAFETY_ALL, report=1 << mid)
    assert model.status == 1 << mid and model.first == safety_first_word(mid)
    await bench.check_registers()

    # a report meeting the clear of its own bit keeps the bit and the record
    await bench.apply("SAFETY_STATUS", 1 << mid, report=1 << mid)
    assert model.status == 1 << mid and model.first == safety_first_word(mid)
    await bench.check_registers()

    # a report meeting a clear that leaves another bit set does not replace the record
    await bench.run([1 << low, 0], [rng.getrandbits(64) for _ in range(2)])
    await bench.apply("SAFETY_STATUS", 1 << mid, report=1 << top)
    assert model.status == 1 << low | 1 << top and model.first == safety_first_word(mid)
    await bench.check_registers()


@cocotb.test()
async def test_safety_alarm_enable(dut):
    """safety_alarm: low in and after reset, every implemented bit enabled at reset, high two
    cycles after a report at glg_regs, low one cycle after its enable or status bit is cleared."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(77)
    assert await tb.apb.read_ok(addr("SAFETY_ALARM_EN")) == SAFETY_ALL
    model = SafetyModel()
    bench = SafetyBench(tb, model)
    for bit in rng.sample(SAFETY_BITS, 6):
        await bench.run([1 << bit, 0, 0, 0], [0] * 4)
        await bench.apply("SAFETY_ALARM_EN", SAFETY_ALL & ~(1 << bit))
        assert int(dut.safety_alarm.value) == 0
        await bench.apply("SAFETY_ALARM_EN", SAFETY_ALL)
        assert int(dut.safety_alarm.value) == 1
        await bench.apply("SAFETY_STATUS", SAFETY_ALL)
        assert int(dut.safety_alarm.value) == 0

    # reset with the alarm high
    await bench.run([1 << SAFETY_BITS[0], 0, 0], [0] * 3)
    assert int(dut.safety_alarm.value) == 1
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.safety_alarm.value) == 0, "safety_alarm high in the cycle after the first reset cycle"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await tb.cycles(2)
    assert int(dut.safety_alarm.value) == 0
    await SafetyBench(tb, SafetyModel()).check_registers()


def safety_test_fields(value, strb):
    """safe_test_t driven for a SAFETY_TEST write, from the header fields."""
    word = rules.merge(0, value, strb)
    out = {"valid": 1}
    for name in ("mode", "group", "part", "quad", "index"):
        shift = hval(f"SAFETY_TEST_{name.upper()}_SHIFT")
        mask = hval(f"SAFETY_TEST_{name.upper()}_MASK")
        out[name] = (word & mask) >> shift
    return out


@cocotb.test()
async def test_safety_test_register(dut):
    """A SAFETY_TEST write whose first access cycle is w drives safety_test valid in w + 1 only,
    with the written fields, and the register reads zero."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(79)
    idle = pkg.pack(pkg.SAFE_TEST_FIELDS, {})

    async def watch(samples):
        for _ in range(4):
            await ReadOnly()
            samples.append(pkg.unpack(pkg.SAFE_TEST_FIELDS, int(dut.safety_test.value)))
            await RisingEdge(dut.clk)

    for _ in range(40):
        value = rng.getrandbits(32)
        strb = 0xF if rng.random() < 0.6 else rng.randrange(16)
        samples = []
        assert await tb.apb.write(addr("SAFETY_TEST"), value, strb,
                                  on_access=lambda: cocotb.start_soon(watch(samples))) == 0
        await tb.cycles(3)
        assert len(samples) == 4
        assert samples[0] == samples[2] == samples[3] == pkg.unpack(pkg.SAFE_TEST_FIELDS, idle), samples
        assert samples[1] == safety_test_fields(value, strb), f"0x{value:08x}/{strb:x}: {samples[1]}"
        assert await tb.apb.read_ok(addr("SAFETY_TEST")) == 0
