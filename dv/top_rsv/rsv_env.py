import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from apb import ApbMaster
from glg_env import AxiPort, TestFailure, derived_rng
from glg_model import FULL, REDUCED, GlgModel
from glg_model.params import CUBE_WINDOW, SCRATCH_BASE, SCRATCH_WINDOW, SRAM_CUBE_BASE
from glg_model.rsv_timing import RsvBurst, RsvPortTiming, RsvSchedules, table_entries

CLOCK_NS = 10
# cycles from a frame start to the first cycle a port decodes with the new modes
MODE_DELAY = 3

# register map
STATUS = 0x008
ARM = 0x00C
SCRUB_INTERVAL = 0x010
CLASS = 0x018
ERR_STATUS = 0x040
ERR_IRQ_EN = 0x044
ERR_COUNT_ECC_SINGLE = 0x058
ERR_COUNT_ECC_DOUBLE = 0x05C
DL_STATUS = 0x080
DL_IRQ_EN = 0x084
ARM_PORT = 1 << 16
CONFLICT_COUNT = 0x10
LATE_COUNT = 0x14
PART_BASE = 0x2000
PART_STRIDE = 0x800
ACTIVE_OFFSET = 0x400
SPLIT, CUBE0, CUBE1, CUBE2, CUBE3, BASE_ROW, SLOT_CTRL, WAY_MASK = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x020, 0x024
SLOT0 = 0x100
DL_CONFLICT, DL_LATE, DL_NOGRANT = 1, 2, 4
ECC_SINGLE, ECC_DOUBLE = 1 << 2, 1 << 3
CODE_W = 39


def port_reg(p, offset):
    return 0x200 + 0x20 * p + offset


def log2(x):
    return (x - 1).bit_length()


def cube_regs(cube):
    cube0 = log2(cube.bins) | log2(cube.chirps) << 4 | cube.chans << 8 | (cube.elem == 8) << 20
    cube1 = cube.r0 | log2(cube.rn) << 8 | cube.c0 << 16
    cube2 = cube.cn | cube.v0 << 16
    cube3 = cube.vn | cube.tile_r_log2 << 16 | cube.tile_c_log2 << 20 | cube.tile_v_log2 << 24
    return cube0, cube1, cube2, cube3


class RsvDriver:
    """Cycle-exact AXI driver of one reserved port; its queues are the timing model's."""

    SIGNALS = (
        "awvalid", "awid", "awaddr", "awlen", "awsize", "awburst", "awcache", "awuser",
        "wvalid", "wdata", "wstrb", "wlast", "bready",
        "arvalid", "arid", "araddr", "arlen", "arsize", "arburst", "arcache", "rready",
    )

    def __init__(self, env, port, timing):
        self.env = env
        self.port = port
        self.timing = timing
        dut = env.dut
        self.sig = {n: getattr(dut, "s%d_axi_%s" % (port, n)) for n in self.SIGNALS}
        self.rdata = getattr(dut, "s%d_axi_rdata" % port)
        self.rresp = getattr(dut, "s%d_axi_rresp" % port)
        self.rlast = getattr(dut, "s%d_axi_rlast" % port)
        self.ruser = getattr(dut, "s%d_axi_ruser" % port)
        self.rid = getattr(dut, "s%d_axi_rid" % port)
        self.bresp = getattr(dut, "s%d_axi_bresp" % port)
        self.bid = getattr(dut, "s%d_axi_bid" % port)
        self.driven = {}
        self.w_beats = deque()
        self.rready = lambda cycle: 1
        self.bready = lambda cycle: 1
        for name in self.SIGNALS:
            self.put(name, 0)

    def put(self, name, value):
        if self.driven.get(name) != value:
            self.sig[name].value = value
            self.driven[name] = value

    def read(self, addr, length=0, size=5, burst=1, txid=0, start=None, tag=None):
        b = RsvBurst(addr, length, size, burst, txid, tag=tag)
        b.release = self.env.cycle if start is None else start
        self.timing.queue_read(b)
        return b

    def write(self, addr, data, strb=None, length=None, size=5, burst=1, txid=0, user=0, start=None, tag=None,
              w_start=None):
        """w_start, when given, holds the W beats back until that cycle."""
        if length is None:
            length = len(data) - 1
        b = RsvBurst(addr, length, size, burst, txid, user, tag=tag, wdata=list(data), wstrb=list(strb or []))
        b.release = self.env.cycle if start is None else start
        self.timing.queue_write(b)
        w_release = max(b.release, w_start or 0)
        for k in range(length + 1):
            self.w_beats.append((b, k, w_release))
        return b

    def put_channels(self, ar, aw, w, ar_cache=0, aw_cache=0):
        """Drive the AR, AW and W channels: a burst or None for each address channel, (burst, beat) or None for W."""
        if ar is not None:
            self.put("arid", ar.txid)
            self.put("araddr", ar.addr)
            self.put("arlen", ar.length)
            self.put("arsize", ar.size)
            self.put("arburst", ar.burst)
            self.put("arcache", ar_cache)
        self.put("arvalid", int(ar is not None))
        if aw is not None:
            self.put("awid", aw.txid)
            self.put("awaddr", aw.addr)
            self.put("awlen", aw.length)
            self.put("awsize", aw.size)
            self.put("awburst", aw.burst)
            self.put("awcache", aw_cache)
            self.put("awuser", aw.user)
        self.put("awvalid", int(aw is not None))
        if w is not None:
            b, k = w
            self.put("wdata", b.wdata[k])
            self.put("wstrb", b.wstrb[k])
            self.put("wlast", int(k == b.length))
        self.put("wvalid", int(w is not None))

    def drive(self, cycle):
        t = self.timing
        ar = t.ar_queue[0] if t.ar_queue and t.ar_queue[0].release <= cycle else None
        aw = t.aw_queue[0] if t.aw_queue and t.aw_queue[0].release <= cycle else None
        w = self.w_beats[0][:2] if self.w_beats and self.w_beats[0][2] <= cycle else None
        self.put_channels(ar, aw, w)
        self.put("rready", int(self.rready(cycle)))
        self.put("bready", int(self.bready(cycle)))

    def sample(self, cycle, levels):
        d = self.driven
        p = self.port
        arvalid, awvalid, wvalid = d["arvalid"], d["awvalid"], d["wvalid"]
        arready = levels["arready"] >> p & 1
        awready = levels["awready"] >> p & 1
        wready = levels["wready"] >> p & 1
        rvalid = levels["rvalid"] >> p & 1
        bvalid = levels["bvalid"] >> p & 1
        self.timing.step(cycle, arvalid, arready, awvalid, awready, wvalid, wready)
        if wvalid and wready:
            self.w_beats.popleft()
        rready, bready = d["rready"], d["bready"]
        late = False
        if rvalid or self.timing.r_expect:
            if rvalid and rready:
                late |= self.timing.check_r(
                    cycle, 1, 1, int(self.rdata.value), int(self.rresp.value), int(self.rlast.value),
                    int(self.ruser.value), int(self.rid.value))
            else:
                late |= self.timing.check_r(cycle, rvalid, rready, 0, 0, 0, 0, 0)
        if bvalid or self.timing.b_expect:
            if bvalid and bready:
                late |= self.timing.check_b(cycle, 1, 1, int(self.bresp.value), int(self.bid.value))
            else:
                late |= self.timing.check_b(cycle, bvalid, bready, 0, 0)
        return late


class RsvEnv:
    """Top-level environment with cycle-exact reserved ports and cocotbext-axi best-effort ports."""

    driver_class = RsvDriver

    def __init__(self, dut, reserved, seed=1, full=None):
        self.dut = dut
        if full is None:
            full = hasattr(dut, "s4_axi_awvalid")
        self.build = FULL if full else REDUCED
        self.seed = seed
        self.rng = random.Random(seed)
        self.model = GlgModel(self.build)
        self.reserved_ports = list(reserved)
        self.errors = []
        self.progress = 0
        self.cycle = -1
        self.schedules = RsvSchedules(self.build.parts)
        self.timing = {}
        self.drivers = {}
        self.be = {}
        self.apb = None
        self.pulses = {}
        self.frame_tables = {}
        self.frame_modes = {}
        self.frame_class = None
        self.irq_deadline_seen = None
        self.irq_error_seen = None
        self.running = False
        self.forget_every = 512
        self.leads = (None, None)
        self.reset_request = None
        self.on_release = None

    # start-up
    async def start(self, read_lead=None, write_lead=None):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.chirp_start.value = 0
        dut.frame_start.value = 0
        dut.time_now.value = 0
        dut.dram_bd_op.value = 0
        dut.dram_bd_dsec.value = 0
        dut.dram_bd_data.value = 0
        dut.dram_bd_poison.value = 0
        dut.dram_bd_halves.value = 0
        dut.dram_bd_clear.value = 0
        self.apb = ApbMaster(dut, dut.clk)
        self.leads = (read_lead, write_lead)
        for p in range(self.build.ports):
            if p in self.reserved_ports:
                self.new_driver(p)
            else:
                self.be[p] = AxiPort(self, p)
        self.outputs = {
            "arready": dut.axi_arready,
            "awready": dut.axi_awready,
            "wready": dut.axi_wready,
            "rvalid": dut.axi_rvalid,
            "bvalid": dut.axi_bvalid,
        }
        self.irq_deadline = dut.irq_deadline
        self.irq_error = dut.irq_error
        for _ in range(8):
            await RisingEdge(dut.clk)
        self.running = True
        cocotb.start_soon(self._loop())
        while self.cycle < 0:
            await RisingEdge(dut.clk)

    def new_driver(self, p):
        """A reserved port's driver and timing reference, with nothing queued."""
        t = RsvPortTiming(p, self.model, self.schedules, *self.leads)
        self.timing[p] = t
        self.drivers[p] = self.driver_class(self, p, t)
        return self.drivers[p]

    async def reset(self, cycles, on_release=None):
        """rst_n low for exactly cycles rising edges in mid-run. What is in flight is dropped, since the
        initiators are reset with the block, and the cycle count, the slot schedules, the model and every
        reserved port's timing start again as after start-up. on_release is called as rst_n goes high, so
        that it can present an access in the first cycle after the reset."""
        self.on_release = on_release
        self.reset_request = cycles
        while self.reset_request is not None:
            await RisingEdge(self.dut.clk)

    async def _apply_reset(self, cycles):
        dut = self.dut
        dut.rst_n.value = 0
        dut.chirp_start.value = 0
        dut.frame_start.value = 0
        for port in self.be.values():
            port.flush()
        self.model.reset()
        self.schedules = RsvSchedules(self.build.parts)
        self.pulses = {}
        self.frame_tables = {}
        self.frame_modes = {}
        self.frame_class = None
        for p in list(self.drivers):
            self.errors += self.timing[p].errors
            self.new_driver(p)
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for port in self.be.values():
            port.in_reset = False
        if self.on_release is not None:
            self.on_release()
        self.reset_request = None

    async def _loop(self):
        dut = self.dut
        # the cycle after the rising edge that first samples rst_n high is bank cycle 0
        dut.rst_n.value = 1
        cycle = 0
        while self.running:
            if self.reset_request is not None:
                await self._apply_reset(self.reset_request)
                cycle = 0
            self.cycle = cycle
            dut.time_now.value = cycle
            pulse = self.pulses.pop(cycle, None)
            dut.chirp_start.value = int(pulse == "chirp")
            dut.frame_start.value = int(pulse == "frame")
            if pulse == "chirp":
                self.schedules.chirp(cycle)
            elif pulse == "frame":
                self._apply_frame(cycle)
            for d in self.drivers.values():
                d.drive(cycle)
            await ReadOnly()
            if self.drivers:
                levels = {k: int(h.value) for k, h in self.outputs.items()}
                for d in self.drivers.values():
                    d.sample(cycle, levels)
            if self.irq_deadline_seen is None and int(self.irq_deadline.value):
                self.irq_deadline_seen = cycle
            if self.irq_error_seen is None and int(self.irq_error.value):
                self.irq_error_seen = cycle
            if cycle % self.forget_every == 0:
                for t in self.timing.values():
                    t.forget_before(cycle - 64)
            await RisingEdge(dut.clk)
            cycle += 1

    def _apply_frame(self, cycle):
        self.schedules.frame(cycle, self.frame_tables)
        for t in self.timing.values():
            t.decode_epoch = cycle + MODE_DELAY
            t.frame_start(cycle)
        for k, mode in self.frame_modes.items():
            self.model.modes[k] = mode
        if self.frame_class is not None:
            for p in range(self.build.ports):
                reserved = bool(self.frame_class >> p & 1)
                if reserved and not self.model.reserved[p] and p in self.timing:
                    self.timing[p].class_reserved()
                self.model.reserved[p] = reserved
        self.frame_tables = {}
        self.frame_modes = {}
        self.frame_class = None

    def stream_rng(self, *names):
        """A generator seeded from the test's seed, for draws made concurrently with other stimulus or
        a number of times that the design's timing sets."""
        return derived_rng(self.seed, *names)

    # time
    async def until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)

    async def clocks(self, n):
        await self.until(self.cycle + n)

    def pulse(self, cycle, kind="chirp"):
        if cycle <= self.cycle:
            raise TestFailure("pulse scheduled in the past (cycle %d, now %d)" % (cycle, self.cycle))
        self.pulses[cycle] = kind

    # registers
    async def wait_init(self):
        limit = self.cycle + 4 * self.build.rows + 2000
        while self.cycle < limit:
            if await self.apb.read_ok(STATUS) & 1:
                return
            await self.clocks(32)
        raise TestFailure("INIT_DONE not set")

    async def program_part(self, part, table=None, mode=None):
        """Write the shadow set of a partition and arm it; it applies at the next frame start."""
        base = PART_BASE + PART_STRIDE * part
        apb = self.apb
        if mode is not None:
            await apb.write_ok(base + SPLIT, mode.split)
            c0, c1, c2, c3 = cube_regs(mode.cube)
            await apb.write_ok(base + CUBE0, c0)
            await apb.write_ok(base + CUBE1, c1)
            await apb.write_ok(base + CUBE2, c2)
            await apb.write_ok(base + CUBE3, c3)
            await apb.write_ok(base + BASE_ROW, mode.cube.base_row)
            await apb.write_ok(base + WAY_MASK, mode.cpu_mask | mode.acc_mask << 16)
            self.frame_modes[part] = mode
        if table is not None:
            await apb.write_ok(base + SLOT_CTRL, (table.length - 1) | (table.duration - 1) << 8)
            for e, word in enumerate(table_entries(table)):
                await apb.write_ok(base + SLOT0 + 4 * e, word)
            self.frame_tables[part] = table
        await apb.write_ok(ARM, 1 << part)

    async def program_class(self, reserved_mask):
        await self.apb.write_ok(CLASS, reserved_mask)
        await self.apb.write_ok(ARM, ARM_PORT)
        self.frame_class = reserved_mask

    async def frame(self, settle=24):
        """Pulse frame start a few cycles ahead and wait until everything it applies is active."""
        at = self.cycle + 4
        self.pulse(at, "frame")
        await self.until(at + settle)
        return at

    async def check_active_table(self, part, table):
        base = PART_BASE + PART_STRIDE * part + ACTIVE_OFFSET
        ctrl = await self.apb.read_ok(base + SLOT_CTRL)
        if ctrl & 0xFF3F != (table.length - 1) | (table.duration - 1) << 8:
            self.errors.append("partition %d active SLOT_CTRL 0x%x" % (part, ctrl))
        for e, word in enumerate(table_entries(table)):
            got = await self.apb.read_ok(base + SLOT0 + 4 * e)
            if got != word:
                self.errors.append("partition %d active SLOT[%d] 0x%08x, expected 0x%08x" % (part, e, got, word))

    async def enable_deadline_irq(self):
        await self.apb.write_ok(DL_IRQ_EN, DL_CONFLICT | DL_LATE | DL_NOGRANT)

    async def port_counters(self, p):
        conflict = await self.apb.read_ok(port_reg(p, CONFLICT_COUNT))
        late = await self.apb.read_ok(port_reg(p, LATE_COUNT))
        return conflict, late

    # addresses
    def scratch(self, part, n):
        return SCRATCH_BASE + part * SCRATCH_WINDOW + 32 * n

    def cube_addr(self, part, order, r, c, v):
        cube = self.model.modes[part].cube
        return SRAM_CUBE_BASE + (4 * part + order) * CUBE_WINDOW + cube.encode(order, r, c, v)

    # completion
    def idle(self):
        return all(t.idle() for t in self.timing.values()) and all(not p.outstanding for p in self.be.values())

    async def drain(self, limit=20000):
        start = self.cycle
        while not self.idle():
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                busy = [p for p, t in self.timing.items() if not t.idle()]
                busy += ["be%d:%d" % (p, a.outstanding) for p, a in self.be.items() if a.outstanding]
                raise TestFailure("not idle after %d cycles: %s" % (limit, busy))
        await self.clocks(4)

    def collect(self):
        errors = list(self.errors)
        for t in self.timing.values():
            errors += t.errors
        return errors

    def check(self):
        errors = self.collect()
        if errors:
            shown = "\n".join(errors[:25])
            raise TestFailure("%d errors:\n%s" % (len(errors), shown))

    def dram_data_cycles(self):
        """Cycles with data on the DRAM bus, per channel, as the DRAM models count them."""
        value = int(self.dut.dram_data_cycles.value)
        return [value >> (64 * c) & (1 << 64) - 1 for c in range(self.build.chans)]

    async def check_dram(self):
        value = int(self.dut.dram_violations.value)
        violations = [value >> (32 * c) & 0xFFFFFFFF for c in range(self.build.chans)]
        if any(violations):
            self.errors.append("DRAM model timing violations per channel: %s" % violations)

    # sram backdoor
    def sram(self, part, quad, bank):
        try:
            return self.dut.u_mss.g_part[part].u_partition.u_bank.g_quad[quad].u_quad.g_bank[bank].u_sram.mem
        except AttributeError as exc:
            raise TestFailure("SRAM backdoor path not found: %s" % exc)

    def flip(self, part, quad, row, granule, bits):
        handle = self.sram(part, quad, granule // 2)[row]
        word = int(handle.value)
        for b in bits:
            word ^= 1 << (CODE_W * (granule % 2) + b)
        handle.value = word
