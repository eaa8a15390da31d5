import os
import random
import subprocess

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import regmap
import regs_layout as m
from glg_model import regs as rules
from glg_model.regs import ErrorLog, HandoverStatus, ShadowSets, StreamQuotas, TimeCapture
from apb import ApbMaster

ROOT = os.environ["GLG_ROOT"]
HEADER = os.path.join(ROOT, "sw", "glg_mss_regs.h")
HDR, REGS = regmap.load(HEADER, m.REDUCED)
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


class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.apb = ApbMaster(dut, dut.clk)
        self.port_evt = [0] * m.NUM_PORTS
        self.part_evt = [0] * m.NUM_PARTS
        self.rd_bytes = [0] * m.NUM_PORTS
        self.wr_bytes = [0] * m.NUM_PORTS
        dut.chirp_start.value = 0
        dut.frame_start.value = 0
        dut.time_now.value = 0
        dut.init_done.value = 0
        dut.full_table.value = 0
        dut.handover_busy.value = 0
        dut.handover_done.value = 0
        dut.split_deferred.value = 0
        self.drive_inputs()

    @staticmethod
    def flat(values, w):
        out = 0
        for i, v in enumerate(values):
            out |= v << (i * w)
        return out

    def drive_inputs(self):
        self.dut.port_evt.value = self.flat(self.port_evt, m.EVENT_W)
        self.dut.part_evt.value = self.flat(self.part_evt, m.EVENT_W)
        self.dut.rd_bytes.value = self.flat(self.rd_bytes, 6)
        self.dut.wr_bytes.value = self.flat(self.wr_bytes, 6)

    def clear_inputs(self):
        self.port_evt = [0] * m.NUM_PORTS
        self.part_evt = [0] * m.NUM_PARTS
        self.rd_bytes = [0] * m.NUM_PORTS
        self.wr_bytes = [0] * m.NUM_PORTS
        self.drive_inputs()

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
        return m.unpack(m.PART_FIELDS, m.element(int(sig.value), k, m.PART_W))

    def cfg_slots(self, k):
        vec = int(self.dut.cfg_slots.value)
        return [m.slot_entry(m.element(vec, k * m.SLOT_ENTRIES + e, m.SLOT_W)) for e in range(m.SLOT_ENTRIES)]

    def cfg_class(self):
        vec = int(self.dut.cfg_port.value)
        res = sum(((vec >> (2 * p + 1)) & 1) << p for p in range(m.NUM_PORTS))
        acc = sum(((vec >> (2 * p)) & 1) << p for p in range(m.NUM_PORTS))
        return res | (acc << 16)

    def cfg_timing(self, c):
        return m.unpack(m.TIMING_FIELDS, m.element(int(self.dut.cfg_dram_timing.value), c, m.TIMING_W))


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
    assert hval("BUILD_RESET") == m.NUM_PORTS | (m.NUM_PARTS << 8) | (m.SETS << 16)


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
        else:
            raise AssertionError(f"{r.name}: unknown access {r.access}")


def reset_words():
    return {s: hval(f"PART_{s}_RESET") for s in PART_REGS}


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
    slots = [rng.getrandbits(32) & slot_mask for _ in range(m.SLOT_ENTRIES)]
    return words, slots


def check_cfg_part(tb, k, words, slots, what):
    got = tb.cfg_part(k)
    exp = rules.part_fields(words, m.ROW_W)
    assert got == exp, f"partition {k} {what}: cfg {got} expected {exp}"
    got_slots = tb.cfg_slots(k)
    exp_slots = [slot_word_to_entry(w) for w in slots]
    assert got_slots == exp_slots, f"partition {k} {what}: slot table differs"


async def check_active_readback(tb, k, words, slots):
    for s in PART_REGS:
        data = await tb.apb.read_ok(part_addr(s, k, active=True))
        assert data == words[s], f"partition {k} active {s}: 0x{data:08x} expected 0x{words[s]:08x}"
    for e in range(m.SLOT_ENTRIES):
        data = await tb.apb.read_ok(part_addr("SLOT", k, active=True) + 4 * e)
        assert data == slots[e], f"partition {k} active slot {e}: 0x{data:08x}"


@cocotb.test()
async def test_shadow_apply(dut):
    """Shadow writes reach cfg only when armed and at a frame start, at the cycle the spec gives."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(5)
    sets = ShadowSets(m.NUM_PARTS, reset_words(), [0] * m.SLOT_ENTRIES)
    new = [random_part_set(rng) for _ in range(m.NUM_PARTS)]
    new_class = rng.getrandbits(32) & BY_NAME["GLG_MSS_CLASS"][0].mask

    def check_all(what):
        for k in range(m.NUM_PARTS):
            check_cfg_part(tb, k, *sets.active[k], what)
        assert tb.cfg_class() == sets.class_active, f"class {what}"

    def check_prev(what):
        for k in range(m.NUM_PARTS):
            assert tb.cfg_part(k, prev=True) == rules.part_fields(sets.prev[k][0], m.ROW_W), \
                f"prev of partition {k} {what}"

    for k in range(m.NUM_PARTS):
        await write_part_set(tb, k, *new[k])
        sets.write_set(k, *new[k])
    await tb.apb.write_ok(addr("CLASS"), new_class)
    sets.write_class(new_class)
    check_all("after shadow writes")

    # a frame start without arming applies nothing
    parity = int(dut.cfg_frame_parity.value)
    await tb.frame()
    sets.frame_start()
    check_all("after unarmed frame start")
    check_prev("after unarmed frame start")
    for k in range(m.NUM_PARTS):
        await check_active_readback(tb, k, *sets.active[k])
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
    await tb.frame()
    sets.frame_start()
    check_all("second frame start")
    check_prev("second frame start")
    for k in range(m.NUM_PARTS):
        await check_active_readback(tb, k, *sets.active[k])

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
    sets = ShadowSets(m.NUM_PARTS, reset_words(), [0] * m.SLOT_ENTRIES)
    k_armed, k_half = 0, m.NUM_PARTS - 1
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
    for e in range(m.SLOT_ENTRIES // 2):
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
    for e in range(m.SLOT_ENTRIES // 2, m.SLOT_ENTRIES):
        await tb.apb.write_ok(part_addr("SLOT", k_half) + 4 * e, slots[e])
        sets.write_slot(k_half, e, slots[e])
    await tb.apb.write_ok(addr("ARM"), 1 << k_half)
    sets.arm(1 << k_half)
    await tb.frame()
    sets.frame_start()
    check_cfg_part(tb, k_half, *sets.active[k_half], "completed set")
    check_cfg_part(tb, k_armed, *sets.active[k_armed], "armed set kept")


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
        for _ in range(150):
            await RisingEdge(dut.clk)
            now = rng.getrandbits(64)
            chirp = rng.random() < p_chirp
            frame = rng.random() < 0.04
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


@cocotb.test()
async def test_quota(dut):
    """Byte counters restart at chirp start, and crossing a quota sets status and the deadline interrupt."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(31)
    quotas = [[rng.choice([0, 200, 700, 1500]), rng.choice([0, 300, 1000])] for _ in range(m.NUM_PORTS)]
    quotas[0] = [100, 100]
    for p in range(m.NUM_PORTS):
        await tb.apb.write_ok(addr("PORT_RD_QUOTA", p), quotas[p][0])
        await tb.apb.write_ok(addr("PORT_WR_QUOTA", p), quotas[p][1])
    await tb.apb.write_ok(addr("DL_IRQ_EN"), hval("DL_IRQ_EN_QUOTA_MASK"))
    model = StreamQuotas(quotas)
    chirp_q = 0
    dl_prev = 0
    for phase in range(4):
        for _ in range(400):
            await RisingEdge(dut.clk)
            chirp = int(rng.random() < 0.02)
            dut.chirp_start.value = chirp
            nbytes = [[rng.choice([0, 0, 32, 32, 16, 63]), rng.choice([0, 0, 0, 32, 8])] for _ in range(m.NUM_PORTS)]
            tb.rd_bytes = [b[0] for b in nbytes]
            tb.wr_bytes = [b[1] for b in nbytes]
            tb.drive_inputs()
            await ReadOnly()
            assert int(dut.irq_deadline.value) == dl_prev, "irq_deadline differs from the model"
            dl_prev = model.dl_quota
            model.step(chirp_q, nbytes)
            chirp_q = chirp
        await RisingEdge(dut.clk)
        dut.chirp_start.value = 0
        tb.clear_inputs()
        model.step(chirp_q, [[0, 0]] * m.NUM_PORTS)
        chirp_q = 0
        await tb.cycles(2)
        model.step(0, [[0, 0]] * m.NUM_PORTS)
        for p in range(m.NUM_PORTS):
            assert await tb.apb.read_ok(addr("PORT_RD_BYTES", p)) == model.count[p][0], f"port {p} read bytes"
            assert await tb.apb.read_ok(addr("PORT_WR_BYTES", p)) == model.count[p][1], f"port {p} write bytes"
        assert await tb.apb.read_ok(addr("QUOTA_STATUS")) == model.status_word()
        assert (await tb.apb.read_ok(addr("DL_STATUS"))) & hval("DL_STATUS_QUOTA_MASK") == model.dl_quota << 3
        assert int(dut.irq_deadline.value) == model.dl_quota
        # clear a random half of the stream bits, then everything
        clear = rng.getrandbits(32)
        await tb.apb.write_ok(addr("QUOTA_STATUS"), clear)
        model.clear(clear)
        assert await tb.apb.read_ok(addr("QUOTA_STATUS")) == model.status_word()
        await tb.apb.write_ok(addr("QUOTA_STATUS"), 0xFFFF_FFFF)
        await tb.apb.write_ok(addr("DL_STATUS"), 0xFFFF_FFFF)
        model.status = [[0, 0] for _ in range(m.NUM_PORTS)]
        model.dl_quota = 0
        dl_prev = 0
        await tb.cycles(2)
        assert int(dut.irq_deadline.value) == 0
    assert any(model.quotas[p][d] for p in range(m.NUM_PORTS) for d in range(2))


def decoded(events):
    return [m.unpack(m.EVENT_FIELDS, e) for e in events]


def random_event(rng, density):
    if rng.random() >= density:
        return 0
    kw = {n: int(rng.random() < 0.3) for n, w in m.EVENT_FIELDS if n != "addr"}
    kw["addr"] = rng.getrandbits(m.ADDR_W)
    # a partition reports up to four ecc events of a class, counts taken from the address bits
    for i, n in enumerate(("ecc_single", "ecc_double")):
        kw[n] *= 1 + (kw["addr"] >> (2 * i) & 3)
    return m.event(**kw)


async def run_events(tb, model, rng, cycles, density, err_en, mask, dl_en):
    """Random events with the interrupts checked every cycle against the model."""
    dut = tb.dut
    irq_exp = None
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        tb.port_evt = [random_event(rng, density) for _ in range(m.NUM_PORTS)]
        tb.part_evt = [random_event(rng, density) for _ in range(m.NUM_PARTS)]
        tb.drive_inputs()
        await ReadOnly()
        # the interrupts follow the status of the previous cycle
        if irq_exp is not None:
            assert int(dut.irq_error.value) == irq_exp[0], "irq_error differs from the model"
            assert int(dut.irq_deadline.value) == irq_exp[1], "irq_deadline differs from the model"
        irq_exp = (model.irq_error(err_en, mask), model.irq_deadline(dl_en))
        model.step(decoded(tb.port_evt), decoded(tb.part_evt))
    await RisingEdge(dut.clk)
    tb.clear_inputs()
    model.step(decoded(tb.port_evt), decoded(tb.part_evt))
    await RisingEdge(dut.clk)
    model.step(decoded(tb.port_evt), decoded(tb.part_evt))


async def check_events(tb, model):
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == model.status, "ERR_STATUS"
    assert await tb.apb.read_ok(addr("ERR_ADDR_LO")) == model.log_addr & 0xFFFF_FFFF, "ERR_ADDR_LO"
    hi = await tb.apb.read_ok(addr("ERR_ADDR_HI"))
    assert hi == (model.log_addr >> 32) | (model.log_source << 16), f"ERR_ADDR_HI 0x{hi:08x}"
    for i, c in enumerate(ERR_CLASSES):
        assert await tb.apb.read_ok(addr("ERR_COUNT_" + c)) == model.count[i], f"ERR_COUNT_{c}"
    assert await tb.apb.read_ok(addr("DL_STATUS")) & 0x7 == model.dl, "DL_STATUS"
    for p in range(m.NUM_PORTS):
        assert await tb.apb.read_ok(addr("PORT_CONFLICT_COUNT", p)) == model.conflict[p], f"conflict count {p}"
        assert await tb.apb.read_ok(addr("PORT_LATE_COUNT", p)) == model.late[p], f"late count {p}"


@cocotb.test()
async def test_errors(dut):
    """Error status, first address, counters, W1C, enables and the single-bit mask."""
    tb = Tb(dut)
    await tb.start()
    rng = random.Random(41)
    model = ErrorLog(m.NUM_PORTS)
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
            for p in range(m.NUM_PORTS):
                await tb.apb.write_ok(addr("PORT_CONFLICT_COUNT", p), 0)
                await tb.apb.write_ok(addr("PORT_LATE_COUNT", p), 0)
            model.count = [0] * len(ERR_CLASSES)
            model.conflict = [0] * m.NUM_PORTS
            model.late = [0] * m.NUM_PORTS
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

    async def one_cycle(port_evt=None, part_evt=None):
        await RisingEdge(dut.clk)
        tb.port_evt = port_evt or [0] * m.NUM_PORTS
        tb.part_evt = part_evt or [0] * m.NUM_PARTS
        tb.drive_inputs()
        await RisingEdge(dut.clk)
        tb.clear_inputs()
        await tb.cycles(2)

    async def log():
        lo = await tb.apb.read_ok(addr("ERR_ADDR_LO"))
        hi = await tb.apb.read_ok(addr("ERR_ADDR_HI"))
        return ((hi & 0xFF) << 32) | lo, (hi >> 16) & 0x1F

    # partitions only: the lowest partition wins
    parts = [m.event(slverr=1, addr=0x10_0000_0000 + k) for k in range(m.NUM_PARTS)]
    parts[0] = 0
    await one_cycle(part_evt=parts)
    assert await log() == (0x10_0000_0001, 17)

    # while a bit is set, nothing is logged
    await one_cycle(port_evt=[m.event(decerr=1, addr=0x55)] + [0] * (m.NUM_PORTS - 1))
    assert await log() == (0x10_0000_0001, 17)
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == 0x3

    # ports win over partitions, and the lowest port wins
    await tb.apb.write_ok(addr("ERR_STATUS"), 0x1F)
    ports = [m.event(dram_err=1, addr=0x20 + p) for p in range(m.NUM_PORTS)]
    ports[0] = m.event(rsv_late=1, addr=0x99)
    await one_cycle(port_evt=ports, part_evt=[m.event(ecc_double=1, addr=0x77)] * m.NUM_PARTS)
    assert await log() == (0x21, 1)
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == 0x18

    # a clearing write in the cycle of an event: the event finds the status clear and is logged
    event = [0] * (m.NUM_PORTS - 1) + [m.event(ecc_single=1, addr=0xAB_CDEF_0123)]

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
    assert await log() == (0xAB_CDEF_0123, m.NUM_PORTS - 1)

    # an event in the cycle of a clear of its own bit keeps the bit
    event = [m.event(ecc_single=1, addr=0x1)] + [0] * (m.NUM_PORTS - 1)
    await tb.apb.write(addr("ERR_STATUS"), 0x4, on_access=inject)
    await tb.cycles(2)
    assert await tb.apb.read_ok(addr("ERR_STATUS")) == 0x4
    assert await log() == (0x1, 0)


@cocotb.test()
async def test_write_checks(dut):
    """PSLVERR and no effect for illegal split, cube and tile values, active copies and running timing."""
    tb = Tb(dut)
    await tb.start()
    k = m.NUM_PARTS - 1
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
    c = m.NUM_PARTS - 1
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
    for c in range(m.NUM_PARTS):
        assert tb.cfg_timing(c) == rules.timing_fields([hval(f"CHAN_TIMING{i}_RESET") for i in range(6)])
    assert int(dut.cfg_dram_enable.value) == (1 << m.NUM_PARTS) - 1
    sets = []
    for c in range(m.NUM_PARTS):
        await tb.apb.write_ok(addr("CHAN_CTRL", c), 0)
        words = []
        for i in range(6):
            w = rng.getrandbits(32) & BY_NAME[f"GLG_MSS_CHAN_TIMING{i}"][0].mask
            await tb.apb.write_ok(addr(f"CHAN_TIMING{i}", c), w)
            words.append(w)
        sets.append(words)
        if c % 2 == 0:
            await tb.apb.write_ok(addr("CHAN_CTRL", c), 1)
    for c in range(m.NUM_PARTS):
        assert tb.cfg_timing(c) == rules.timing_fields(sets[c]), f"channel {c} timing"
    assert int(dut.cfg_dram_enable.value) == sum(1 << c for c in range(0, m.NUM_PARTS, 2))

    assert int(dut.cfg_scrub_interval.value) == hval("SCRUB_INTERVAL_RESET")
    await tb.apb.write_ok(addr("SCRUB_INTERVAL"), 0xFF12_3456)
    assert int(dut.cfg_scrub_interval.value) == 0x12_3456
    assert int(dut.cfg_ecc_single_mask.value) == 0
    await tb.apb.write_ok(addr("ECC_CTRL"), 0xFFFF_FFFF)
    assert int(dut.cfg_ecc_single_mask.value) == 1

    for _ in range(4):
        init = rng.getrandbits(1)
        full = rng.getrandbits(m.NUM_PARTS)
        busy = rng.getrandbits(m.NUM_PARTS)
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
    done_bit = [1 << k for k in range(m.NUM_PARTS)]
    deferred_bit = [1 << (model.DEFERRED_SHIFT + k) for k in range(m.NUM_PARTS)]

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

    for k in range(m.NUM_PARTS):
        await pulse(dut.handover_done, k)
        model.step(done=1 << k)
        await pulse(dut.split_deferred, k)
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
    await tb.apb.write(status, 0xFFFF_FFFF, on_access=lambda: pulse_now(dut.split_deferred, m.NUM_PARTS - 1))
    model.step(deferred=1 << (m.NUM_PARTS - 1), clear=0xFFFF_FFFF)
    await tb.cycles(1)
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
    writable = [r for r in REGS if r.access in ("RW", "W1S") and not r.name.startswith("GLG_MSS_CHAN_TIMING")]
    running = True

    async def traffic():
        while running:
            await RisingEdge(dut.clk)
            tb.port_evt = [random_event(rng, 0.2) for _ in range(m.NUM_PORTS)]
            tb.part_evt = [random_event(rng, 0.2) for _ in range(m.NUM_PARTS)]
            tb.rd_bytes = [rng.choice([0, 32]) for _ in range(m.NUM_PORTS)]
            tb.wr_bytes = [rng.choice([0, 32]) for _ in range(m.NUM_PORTS)]
            tb.drive_inputs()
            dut.chirp_start.value = int(rng.random() < 0.05)
            dut.frame_start.value = int(rng.random() < 0.02)
            dut.time_now.value = rng.getrandbits(64)

    async def writer():
        while True:
            r = rng.choice(writable)
            short = r.name[len("GLG_MSS_PART_"):]
            value = rules.random_legal(rng, short, r.mask) if r.name.startswith("GLG_MSS_PART_") else rng.getrandbits(32)
            await tb.apb.write(r.addr, value)

    for p in range(m.NUM_PORTS):
        await tb.apb.write_ok(addr("PORT_RD_QUOTA", p), 64)
    await tb.apb.write_ok(addr("ERR_IRQ_EN"), 0x1F)
    await tb.apb.write_ok(addr("DL_IRQ_EN"), 0xF)
    traffic_task = cocotb.start_soon(traffic())
    writer_task = cocotb.start_soon(writer())
    await tb.cycles(400)
    assert int(dut.irq_error.value) and int(dut.irq_deadline.value), "traffic raised no interrupt"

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
    for r in REGS:
        data = await tb.apb.read_ok(r.addr)
        assert data == r.reset, f"{r.name}{r.instance}: 0x{data:08x} after reset"
    for k in range(m.NUM_PARTS):
        check_cfg_part(tb, k, reset_words(), [0] * m.SLOT_ENTRIES, "after reset")
        assert tb.cfg_part(k, prev=True) == rules.part_fields(reset_words(), m.ROW_W)
    assert tb.cfg_class() == 0
    assert int(dut.cfg_frame_parity.value) == 0
    assert int(dut.cfg_dram_enable.value) == (1 << m.NUM_PARTS) - 1


@cocotb.test()
async def test_quota_chirp_boundary(dut):
    """A stream over a small quota at a chirp start crosses again in the new chirp."""
    tb = Tb(dut)
    await tb.start()
    await tb.apb.write_ok(addr("PORT_RD_QUOTA", 0), 20)
    await tb.apb.write_ok(addr("DL_IRQ_EN"), hval("DL_IRQ_EN_QUOTA_MASK"))
    tb.rd_bytes = [32] + [0] * (m.NUM_PORTS - 1)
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
