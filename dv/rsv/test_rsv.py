"""Cycle-exact testbench of the reserved engine (glg_port_rsv)."""

import copy
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from glg_model.cube import CubeLayout
from glg_model.params import CUBE_WINDOW, RSV_AR_CONT, RSV_W_DECODE, SRAM_CUBE_BASE
from glg_model.rsv_engine import (
    BOOK_MIN,
    BURST_FIXED,
    BURST_INCR,
    BURST_WRAP,
    GRANT_AHEAD,
    REQ_LEAD,
    RET_SLOTS,
    RSP_LAG,
    BookingModel,
    Build,
    Burst,
    Memory,
    Sector,
    beat_addrs,
    decode,
)
from glg_model.slots import PortGrants
from pkg_layout import DRAM_TILE_LOG2, cube_fields, pack, width

PORT = 1
OTHER = 2
FULL_STRB = (1 << 32) - 1
QUADS = 4
SECTOR_ADDR_MASK = (1 << 35) - 1

# decode time of an AR's first sector, and of the first sector after a frame start
DECODE = 5


def log2(x):
    return (x - 1).bit_length()


def cube_word(cube, row_w):
    """A CubeLayout packed as the RTL's cube_cfg_t, with its width."""
    fields = cube_fields(row_w)
    values = {
        "bins_log2": log2(cube.bins),
        "chirps_log2": log2(cube.chirps),
        "chans": cube.chans,
        "elem8": int(cube.elem == 8),
        "compress": int(cube.compress),
        "blk_r0": cube.r0,
        "blk_rn_log2": log2(cube.rn),
        "blk_c0": cube.c0,
        "blk_cn": cube.cn,
        "blk_v0": cube.v0,
        "blk_vn": cube.vn,
        "base_row": cube.base_row,
        "dram_base": cube.dram_base >> DRAM_TILE_LOG2,
        "tile_r_log2": cube.tile_r_log2,
        "tile_c_log2": cube.tile_c_log2,
        "tile_v_log2": cube.tile_v_log2,
    }
    assert set(values) == {name for name, _ in fields}
    return pack(fields, values), width(fields)


def init_value(part, quad, row):
    rng = random.Random((part << 20) ^ (quad << 16) ^ row ^ 0x5A5A)
    return rng.getrandbits(256)


def grant_word(slots, parts, bank):
    """Grant vector of a bank cycle as the slot scheduler drives it: per
    partition, an owner valid bit and a 4-bit owner per quadrant."""
    word = 0
    for part in range(parts):
        valid = 0
        owners = 0
        for quad in range(QUADS):
            who = slots.owner(part, quad, bank)
            if who is not None:
                valid |= 1 << quad
                owners |= who << (4 * quad)
        word |= ((valid << 16) | owners) << (20 * part)
    return word


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = Build(len(dut.owns_any), len(dut.rsv_rd_row))
        self.slots = PortGrants(self.build.num_parts, PORT)
        self.model = BookingModel(self.build, self.slots, dut._log, init_value)
        self.bank_mem = Memory(init_value)
        self.poison = set()
        self.cycle = 0
        self.in_reset = True
        self.enable = 1
        self.frame_parity = 0
        self.rready_prob = 1.0
        self.bready_prob = 1.0
        self.ar_gap = 0.0
        self.ar_withdraw = 0.0
        self.w_gap = 0.0
        self.aw_gap = 0.0
        self.reset_state()
        self.measured_first = []
        self.measured_b = []
        self.late_events = set()
        self.conflict_events = set()
        self.nogrant_events = set()
        self.decerr_events = Counter()
        self.slverr_events = Counter()
        self.evt_addr = {}
        self.err_addr = {}
        self.model_late = set()
        self.r_count = 0
        self.b_count = 0
        self.phantoms = 0
        self.released_reads = 0
        self.w_handshakes = []
        self.released_writes = 0
        self.prev_modes = copy.deepcopy(self.build.modes)
        self.next_modes = None
        self.ar_rule = True
        self.ar_log = []
        self.flip_cycle = -100
        self.seen_parity = None
        self.frame_parity_flips = 0
        self.ar_at_flip_plus_decode = 0
        self.w_exact = False
        self.ar_held_by_idle_w = 0
        self.ar_held_by_queued_w = 0
        self.w_held = 0
        self.ar_after_w = 0

    def reset_state(self):
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_queue = deque()
        self.ar_cur = None
        self.ar_presented = None
        self.ar_since = 0
        self.aw_cur = None
        self.w_cur = None
        self.w_sector_queue = deque()
        self.rsp_due = {}
        self.bank_rd = {}
        self.bank_wr = {}
        self.r_showing = False
        self.r_last_hs = -10
        self.b_showing = False
        self.b_last_hs = -10
        self.r_shown_at = None
        self.w_waiting = False
        self.ar_live = False
        self.w_hold = None
        self.rready = 1
        self.bready = 1
        self.ar_handshakes = {}
        self.prev_last = None
        self.seen_parity = None

    # stimulus
    def read(self, ident, addr, length, size=5, burst=BURST_INCR):
        self.ar_queue.append(Burst(ident, addr, length, size, burst))

    def write(self, ident, addr, length, size=5, burst=BURST_INCR, atomic=0, strb=None, data=None):
        beats = length + 1
        data = data or [self.rng.getrandbits(256) for _ in range(beats)]
        strb = strb or [FULL_STRB] * beats
        b = Burst(ident, addr, length, size, burst, atomic, data, strb)
        self.aw_queue.append(b)
        for i, a in enumerate(beat_addrs(addr, length, size, burst)):
            self.w_queue.append((b, i))
            self.w_sector_queue.append(Sector(b, i, a, self.build))

    def busy(self):
        m = self.model
        return bool(
            self.ar_queue or self.aw_queue or self.w_queue or self.ar_cur or self.aw_cur or self.w_cur
            or m.r_beats or m.b_resps or m.rd_pending or m.rd_book or m.wr_book
        )

    # clock and reset
    async def start(self, cycles=4):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.reset(cycles)

    async def reset(self, cycles=4):
        dut = self.dut
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            self.drive_idle()
            self.cycle += 1
        self.model.reset()
        self.model.poison = self.poison
        self.reset_state()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self.cycle += 1
        self.model.grant_from = self.cycle + GRANT_AHEAD
        self.drive_cycle()
        await ReadOnly()
        self.sample_cycle()

    def drive_idle(self):
        dut = self.dut
        for name in ("arvalid", "awvalid", "wvalid", "rsv_rsp_valid"):
            getattr(dut, name).value = 0
        dut.rready.value = 1
        dut.bready.value = 1
        self.enable_driven = self.enable
        dut.enable.value = self.enable
        dut.frame_parity.value = self.frame_parity
        self.drive_modes()
        dut.grant_flat.value = 0
        dut.owns_any.value = 0
        for d in ("rd", "wr"):
            self.drive_decode(d, (0, 0, 0, 0, 0))
        dut.rsv_rsp_poison.value = 0
        dut.rsv_rsp_data.value = 0

    def drive_decode(self, d, fields):
        for name, value in zip(("decerr", "dram", "part", "quad", "row"), fields):
            getattr(self.dut, f"map_{d}_dec_{name}").value = value

    def drive_modes(self):
        dut = self.dut
        lens = 0
        durs = 0
        for k in range(self.build.num_parts):
            lens |= (self.slots.table(k).length - 1) << (6 * k)
            durs |= (self.slots.table(k).duration - 1) << (8 * k)
        dut.slot_len_m1.value = lens
        dut.slot_dur_m1.value = durs
        row_w = len(dut.rsv_rd_row)
        for name, modes in (("cube_flat", self.build.modes), ("cube_prev_flat", self.prev_modes)):
            flat = 0
            for k in reversed(range(self.build.num_parts)):
                word, cube_w = cube_word(modes[k].cube, row_w)
                flat = (flat << cube_w) | word
            assert cube_w * self.build.num_parts == len(getattr(dut, name))
            getattr(dut, name).value = flat

    def frame_start(self, modes=None):
        """Flip the frame parity in the next cycle, with new modes if given."""
        self.next_modes = modes if modes is not None else copy.deepcopy(self.build.modes)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()
        for _ in range(30):
            await self.step()
        assert not self.busy(), "traffic did not drain"

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive_cycle()
        await ReadOnly()
        self.sample_cycle()

    # drive phase, at the falling edge
    def drive_cycle(self):
        dut = self.dut
        c = self.cycle
        if self.next_modes is not None:
            self.prev_modes = copy.deepcopy(self.build.modes)
            self.build.modes[:] = self.next_modes
            self.next_modes = None
            self.frame_parity ^= 1
        self.enable_driven = self.enable
        dut.enable.value = self.enable
        dut.frame_parity.value = self.frame_parity
        self.drive_modes()
        dut.grant_flat.value = grant_word(self.slots, self.build.num_parts, c + GRANT_AHEAD)
        owns = 0
        for k in range(self.build.num_parts):
            if self.slots.owns_any(k):
                owns |= 1 << k
        dut.owns_any.value = owns

        for d in ("rd", "wr"):
            if int(getattr(dut, f"map_{d}_pre_valid").value):
                addr = getattr(dut, f"map_{d}_pre_addr").value.to_unsigned()
                self.drive_decode(d, decode(self.build, addr))
            else:
                self.drive_decode(d, (0, 0, 0, 0, 0))

        rsp = self.rsp_due.pop(c, None)
        if rsp is not None:
            dut.rsv_rsp_valid.value = 1
            dut.rsv_rsp_data.value = rsp[0]
            dut.rsv_rsp_poison.value = rsp[1]
        else:
            dut.rsv_rsp_valid.value = 0

        rng = self.rng
        if self.ar_cur is not None and rng.random() < self.ar_withdraw:
            # the port withdraws a waiting address while it drains or its tracker is full
            self.ar_cur.held = True
            self.ar_queue.appendleft(self.ar_cur)
            self.ar_cur = None
        elif self.ar_cur is None and self.ar_queue and rng.random() >= self.ar_gap:
            self.ar_cur = self.ar_queue.popleft()
            self.ar_since = c
        if self.ar_cur is not None:
            self.ar_presented = self.ar_cur
        self.drive_address("ar", self.ar_cur)

        if self.aw_cur is None and self.aw_queue and rng.random() >= self.aw_gap:
            self.aw_cur = self.aw_queue.popleft()
        self.drive_address("aw", self.aw_cur)
        if self.aw_cur is not None:
            dut.awuser.value = self.aw_cur.atomic

        if self.w_cur is None and self.w_queue and rng.random() >= self.w_gap:
            self.w_cur = self.w_queue.popleft()
        if self.w_cur is not None:
            b, i = self.w_cur
            dut.wvalid.value = 1
            dut.wdata.value = b.data[i]
            dut.wstrb.value = b.strb[i]
            dut.wlast.value = int(i == b.length)
        else:
            dut.wvalid.value = 0

        self.rready = int(rng.random() < self.rready_prob)
        self.bready = int(rng.random() < self.bready_prob)
        dut.rready.value = self.rready
        dut.bready.value = self.bready

    def drive_address(self, channel, burst):
        dut = self.dut
        getattr(dut, f"{channel}valid").value = int(burst is not None)
        if burst is not None:
            for name, value in (("id", burst.ident), ("addr", burst.addr), ("len", burst.length),
                                ("size", burst.size), ("burst", burst.kind)):
                getattr(dut, channel + name).value = value

    # sample phase, read-only
    def sample_cycle(self):
        dut = self.dut
        c = self.cycle
        m = self.model
        if self.in_reset:
            return

        # bank cycle c, released at c - 2
        rd = self.bank_rd.pop(c, None)
        if rd is not None:
            key = rd
            self.rsp_due[c + RSP_LAG] = (self.bank_mem.read(key), int(key in self.poison))
        wr = self.bank_wr.pop(c, None)
        if wr is not None:
            key, gmask, data = wr
            self.bank_mem.write(key, gmask, data)
        m.bank_cycle(c)

        arvalid = int(dut.arvalid.value)
        arready = int(dut.arready.value)
        wvalid = int(dut.wvalid.value)
        wready = int(dut.wready.value)
        awvalid = int(dut.awvalid.value)
        awready = int(dut.awready.value)
        rvalid = int(dut.rvalid.value)
        bvalid = int(dut.bvalid.value)

        if not self.enable_driven and (arready or awready):
            m.error(f"cycle {c}: address accepted while the engine is disabled")

        parity = int(dut.frame_parity.value)
        if self.seen_parity is not None and parity != self.seen_parity:
            self.flip_cycle = c
            self.frame_parity_flips += 1
        self.seen_parity = parity

        def read_side():
            if arready and not arvalid and self.ar_presented is not None:
                # ARREADY for an address that was withdrawn, which books nothing and leaves the W beat
                # its own choice
                self.phantoms += 1
            self.check_ar_rule(c, arvalid, arready)
            ar_burst = None
            if arvalid and arready:
                ar_burst = self.ar_cur
                self.ar_handshakes[id(ar_burst)] = c
                self.ar_cur = None
            m.read_cycle(c, ar_burst, self.ar_since)

        def write_side():
            w_sector = self.w_sector_queue[0] if self.w_sector_queue else None
            if awvalid and awready:
                self.aw_cur.aw_handshake = c
                self.aw_cur.after_write = w_sector is not None and w_sector.burst is not self.aw_cur
                self.aw_cur = None
            w_taken = bool(wvalid and wready)
            decoded = w_sector is not None and self.w_decoded(w_sector, c)
            if w_taken and not decoded:
                m.error(f"cycle {c}: W beat {w_sector.addr:#x} taken before it is decoded")
            # a decoded W beat that chooses first holds its bank cycle against sector 0, offered or not
            self.w_hold = w_sector if w_first and not w_taken and decoded else None
            wdata = wstrb = 0
            if w_taken:
                b, i = self.w_cur
                wdata, wstrb = b.data[i], b.strb[i]
                self.w_cur = None
                self.w_sector_queue.popleft()
                self.w_handshakes.append(c)
                if i == b.length:
                    self.last_w_hs = c
            if wvalid and not w_taken and decoded and m.w_bookable(w_sector, c):
                if not w_first:
                    self.w_held += 1
                elif self.w_exact:
                    # a waiting W beat chooses first, so only its own booking can hold it
                    m.error(f"cycle {c}: waiting W beat {w_sector.addr:#x} not taken, although it can be booked")
            m.write_cycle(c, w_sector, bool(wvalid), w_taken, wdata, wstrb)

        # a later sector of a read burst chooses its bank cycle before the W beat, and sector 0 after
        # the W beat when that beat was already waiting in the previous cycle or ARVALID was low then
        w_first = not m.rd_pending and (self.w_waiting or not self.ar_live)
        self.w_hold = None
        if w_first:
            write_side()
            read_side()
            self.ar_after_w += bool(wvalid and wready and arvalid and arready)
        else:
            read_side()
            write_side()
        self.w_waiting = bool(wvalid and not wready)
        self.ar_live = bool(arvalid)

        self.check_releases(c)
        self.check_r(c, rvalid)
        self.check_b(c, bvalid)
        self.sample_events(c)

    def w_decoded(self, sector, c):
        """The W beat at the head of the port is decoded in cycle c.

        A beat after the first of a write is decoded by the cycle after the beat before it is taken, which
        is no later than the cycle it reaches the head. The first beat of a write is decoded from the sixth
        cycle after its AW handshake, or from the cycle it reaches the head if that is later.
        """
        if not sector.first:
            return True
        handshake = getattr(sector.burst, "aw_handshake", None)
        return handshake is not None and c >= handshake + RSV_W_DECODE

    def continues(self, b):
        """The AR starts in the sector after the last beat of the previous read burst, one sector a beat."""
        if self.prev_last is None:
            return False
        stream = b.length == 0 or (b.kind == BURST_INCR and b.size >= 5)
        return stream and (b.addr >> 5) == (self.prev_last + 1) & SECTOR_ADDR_MASK

    def check_ar_rule(self, c, arvalid, arready):
        """AR handshake cycles by the interface specification: the first cycle in which sector 0 can be
        booked, at or after the cycle after the AR is first valid (five cycles after it unless it continues
        the previous burst), and at least five cycles after a frame start."""
        m = self.model
        if not arvalid or self.ar_cur is None:
            return
        b = self.ar_cur
        addr = beat_addrs(b.addr, b.length, b.size, b.kind)[0]
        s0 = Sector(b, 0, addr, self.build)
        could = (
            not m.rd_pending
            and m.slots_used < RET_SLOTS
            and (not m.needs_bank(s0, False) or m.find(s0, c, False) is not None)
        )
        if could and self.w_hold is not None and m.needs_bank(s0, False):
            held = m.find_after_write(s0, c, self.w_hold) is not None
            if self.w_hold.first and not held:
                if self.w_hold.burst.after_write:
                    self.ar_held_by_queued_w += 1
                else:
                    self.ar_held_by_idle_w += 1
            could = held
        # a sector 0 with no grant of the port in its window is given up, and its AR taken, after the
        # no-grant limit of offered cycles counted from its decode
        decoded = c >= self.ar_since + DECODE and c >= self.flip_cycle + DECODE
        idle = not m.rd_pending and m.slots_used < RET_SLOTS and m.needs_bank(s0, False)
        if idle and not could and decoded:
            if getattr(b, "no_grant_wait", 0) >= self.slots.limit(s0.part):
                could = True
            elif not m.granted(s0, c):
                b.no_grant_wait = getattr(b, "no_grant_wait", 0) + 1
        if could and getattr(b, "first_could", None) is None:
            b.first_could = c
        cont = self.continues(b)
        eligible = could and c >= self.ar_since + (RSV_AR_CONT if cont else DECODE) and c >= self.flip_cycle + DECODE
        if getattr(b, "held", False):
            # a held-back AR is taken no earlier than the rule allows, and no later than a non-continuing one
            latest = could and c >= self.ar_since + DECODE and c >= self.flip_cycle + DECODE
            wrong = (arready and not eligible) or (not arready and latest)
        else:
            wrong = bool(arready) != eligible
        if self.ar_rule and wrong:
            m.error(
                f"cycle {c}: AR {b.addr:#x} len {b.length} {'continuing' if cont else 'not continuing'} "
                f"valid since {self.ar_since}, could book {could}, ARREADY {arready}"
            )
        if arready:
            self.ar_at_flip_plus_decode += c == self.flip_cycle + DECODE
            self.ar_log.append(
                {"a": self.ar_since, "could": getattr(b, "first_could", None), "hs": c, "cont": cont, "beats": b.length + 1}
            )
            self.prev_last = beat_addrs(b.addr, b.length, b.size, b.kind)[-1] >> 5

    def release(self, c, bank, side, write):
        """Partition, quadrant and row of a release, whose kind, port and grant are checked."""
        m = self.model
        kind = "write" if write else "read"

        def field(name):
            return int(getattr(self.dut, f"rsv_{side}_{name}").value)

        part, quad, row = field("part"), field("quad"), field("row")
        if field("write") != write or field("port") != PORT:
            m.error(f"cycle {c}: {kind} release with wrong kind or port")
        if not self.slots.own(part, quad, bank):
            m.error(f"cycle {c}: {kind} released on bank cycle {bank} not granted (part {part} quad {quad})")
        return part, quad, row

    def check_releases(self, c):
        dut = self.dut
        m = self.model
        bank = c + REQ_LEAD
        if int(dut.rsv_rd_valid.value):
            part, quad, row = self.release(c, bank, "rd", 0)
            self.released_reads += 1
            if bank in self.bank_wr and self.bank_wr[bank][0][:2] == (part, quad):
                m.error(f"cycle {c}: read and write on one quadrant in bank cycle {bank}")
            want = m.rd_book.get(bank)
            if want is None or want[:3] != (part, quad, row):
                m.error(f"cycle {c}: read release {part}/{quad}/{row} at bank {bank}, model has {want and want[:3]}")
            self.bank_rd[bank] = (part, quad, row)
        elif bank in m.rd_book:
            m.error(f"cycle {c}: model read booked on bank {bank} not released")
        if int(dut.rsv_wr_valid.value):
            part, quad, row = self.release(c, bank, "wr", 1)
            gmask = int(dut.rsv_wr_gmask.value)
            data = dut.rsv_wr_data.value.to_unsigned()
            self.released_writes += 1
            if bank in self.bank_rd and self.bank_rd[bank][:2] == (part, quad):
                m.error(f"cycle {c}: read and write on one quadrant in bank cycle {bank}")
            want = m.wr_book.get(bank)
            got = (part, quad, row, gmask, data)
            if want is None or want != got:
                m.error(f"cycle {c}: write release at bank {bank} differs from the model")
            self.bank_wr[bank] = ((part, quad, row), gmask, data)
        elif bank in m.wr_book:
            m.error(f"cycle {c}: model write booked on bank {bank} not released")

    def check_shown(self, c, head, last_hs, name):
        """A response first shown in cycle c was due then, or in the cycle after the handshake
        before it, and the cycles it was late are counted."""
        expect = max(head["due"], last_hs + 1)
        if c != expect:
            self.model.error(f"cycle {c}: {name} shown, expected cycle {expect}")
        for cyc in range(head["due"], c):
            self.model_late.add(cyc)

    def check_missing(self, c, head, last_hs, name):
        if c >= max(head["due"], last_hs + 1) and head.get("missing") is None:
            head["missing"] = c
            self.model.error(f"cycle {c}: {name} due at {head['due']} not shown")

    def check_r(self, c, rvalid):
        dut = self.dut
        m = self.model
        if rvalid:
            if not m.r_beats:
                m.error(f"cycle {c}: R beat with nothing outstanding")
                return
            beat = m.r_beats[0]
            if not self.r_showing:
                self.check_shown(c, beat, self.r_last_hs, f"R beat {beat['addr']:#x}")
                self.r_showing = True
                got = (
                    int(dut.rid.value),
                    int(dut.rlast.value),
                    int(dut.rresp.value),
                    int(dut.ruser.value),
                    dut.rdata.value.to_unsigned(),
                )
                want = (beat["id"], int(beat["last"]), beat["resp"], beat["user"], beat["data"])
                if got != want:
                    m.error(
                        f"cycle {c}: R beat {beat['addr']:#x} id/last/resp/user "
                        f"{got[:4]} expected {want[:4]}, data match {got[4] == want[4]}"
                    )
                if beat["sector"].first and beat["due"] == c:
                    self.measured_first.append(c - (beat["due"] - 16))
            if self.rready:
                m.r_beats.popleft()
                m.slots_used -= 1
                self.r_last_hs = c
                self.r_showing = False
                self.r_count += 1
        elif m.r_beats:
            beat = m.r_beats[0]
            self.check_missing(c, beat, self.r_last_hs, f"R beat {beat['addr']:#x}")

    def check_b(self, c, bvalid):
        dut = self.dut
        m = self.model
        if bvalid:
            if not m.b_resps:
                m.error(f"cycle {c}: B with nothing outstanding")
                return
            resp = m.b_resps[0]
            if not self.b_showing:
                self.check_shown(c, resp, self.b_last_hs, "B")
                m.b_loaded += 1
                self.b_showing = True
                got = (int(dut.bid.value), int(dut.bresp.value))
                if got != (resp["id"], resp["resp"]):
                    m.error(f"cycle {c}: B id/resp {got} expected {(resp['id'], resp['resp'])}")
                if resp["due"] == c:
                    self.measured_b.append(12)
            if self.bready:
                m.b_resps.popleft()
                self.b_last_hs = c
                self.b_showing = False
                self.b_count += 1
        elif m.b_resps:
            self.check_missing(c, m.b_resps[0], self.b_last_hs, "B")

    def sample_events(self, c):
        dut = self.dut
        # events are registered, so they describe cycle c - 1
        if int(dut.evt_rsv_late.value):
            self.late_events.add(c - 1)
        if int(dut.evt_rsv_conflict.value):
            self.conflict_events.add(c - 1)
            self.evt_addr[c - 1] = dut.evt_addr.value.to_unsigned()
        if int(dut.evt_rsv_nogrant.value):
            self.nogrant_events.add(c - 1)
        decerr = int(dut.evt_decerr.value)
        slverr = int(dut.evt_slverr.value)
        if decerr:
            self.decerr_events[c - 1] = decerr
        if slverr:
            self.slverr_events[c - 1] = slverr
        if decerr or slverr:
            self.err_addr[c - 1] = dut.evt_addr.value.to_unsigned()

    def check_events(self):
        m = self.model

        def compare(name, got, want):
            if got != want:
                extra = sorted(got - want)[:5]
                missing = sorted(want - got)[:5]
                m.error(f"{name} events differ: {len(got)} seen, {len(want)} expected, extra {extra}, missing {missing}")

        compare("rsv_late", self.late_events, self.model_late)
        compare("rsv_conflict", self.conflict_events, m.conflicts)
        compare("rsv_nogrant", self.nogrant_events, m.nogrants)
        compare("decerr", set(self.decerr_events.items()), set(m.decerrs.items()))
        self.check_poison_events()
        for cyc, addr in self.evt_addr.items():
            # a cycle with an error event carries the error's address
            if cyc in self.err_addr:
                continue
            want = m.rd_event_addr.get(cyc)
            if want is not None and want != addr:
                m.error(f"cycle {cyc}: event address {addr:#x} expected {want:#x}")
                break

    def check_poison_events(self):
        """SLVERR beats booked in a cycle are counted in that cycle. A read whose bank data is
        poisoned adds one more later, at a cycle the specification leaves free, with its sector
        address when nothing was booked with an error in that cycle."""
        m = self.model
        left = list(m.poisoned_reads)
        for cyc in sorted(set(self.slverr_events) | set(m.slverrs)):
            booked = m.slverrs[cyc]
            if self.slverr_events[cyc] < booked:
                m.error(f"cycle {cyc}: {self.slverr_events[cyc]} SLVERR events, {booked} booked")
                return
            if self.slverr_events[cyc] > booked and not booked and not self.decerr_events[cyc]:
                addr = self.err_addr[cyc]
                if addr not in left:
                    m.error(f"cycle {cyc}: SLVERR event at {addr:#x}, no poisoned read there")
                    return
                left.remove(addr)
        extra = sum(self.slverr_events.values()) - sum(m.slverrs.values())
        if extra != len(m.poisoned_reads):
            m.error(f"{extra} SLVERR events beyond those booked, "
                    f"{len(m.poisoned_reads)} reads returned poisoned")

    def first_beats_exact(self):
        return bool(self.measured_first) and set(self.measured_first) == {16}

    def finish(self):
        self.check_events()
        m = self.model
        self.dut._log.info(
            f"{self.cycle} cycles, {self.r_count} R beats, {self.b_count} B, "
            f"{self.released_reads} bank reads, {self.released_writes} bank writes, "
            f"conflict cycles {len(m.conflicts)}, late cycles {len(self.model_late)}, "
            f"nogrant {len(m.nogrants)}, max booking lag read {m.max_read_lag} write {m.max_write_lag}, "
            f"first beats on time {len(self.measured_first)}, B on time {len(self.measured_b)}, "
            f"withdrawn ready addresses {self.phantoms}"
        )
        assert not m.errors, f"{len(m.errors)} errors, first: {m.errors[0]}"


async def toggle_parity(bench, period):
    while True:
        for _ in range(period):
            await FallingEdge(bench.dut.clk)
        bench.frame_parity ^= 1


async def toggle_enable(bench, prob, hold):
    while True:
        await FallingEdge(bench.dut.clk)
        if bench.rng.random() < prob:
            bench.enable = 0
            for _ in range(bench.rng.randrange(1, hold + 1)):
                await FallingEdge(bench.dut.clk)
            bench.enable = 1


# tables
def one_slot_table(slots, part, slot=1, length=64, duration=4):
    entries = []
    for _ in range(length):
        owners = [OTHER if v != slot else PORT for v in range(4)]
        owners[(slot + 2) % 4] = None
        entries.append(owners)
    slots.set_table(part, length, duration, entries)


def two_slot_table(slots, part, length=64, duration=4):
    entries = [[PORT, PORT, OTHER, None] for _ in range(length)]
    slots.set_table(part, length, duration, entries)


def one_slot_per_partition(bench, slot_of):
    for k in range(bench.build.num_parts):
        one_slot_table(bench.slots, k, slot=slot_of(k))


def no_slot_table(slots, part, length=4, duration=4):
    entries = [[OTHER, None, OTHER, None] for _ in range(length)]
    slots.set_table(part, length, duration, entries)


def random_id(rng):
    return rng.randrange(256)


def sweep(issue, bench, part, start, count, burst_len):
    sector = start
    while count > 0:
        length = min(burst_len, count)
        issue(random_id(bench.rng), bench.build.scratch_addr(part, sector), length - 1)
        sector = (sector + length) % bench.build.scratch_sectors()
        count -= length


def sweep_reads(bench, part, start, count, burst_len):
    sweep(bench.read, bench, part, start, count, burst_len)


def sweep_writes(bench, part, start, count, burst_len):
    sweep(bench.write, bench, part, start, count, burst_len)


async def sweep_rounds(bench, rounds, reads, writes):
    """Rounds of a read sweep and a write sweep, each given as (partition, first sector, span,
    sectors, burst length) and starting at a random sector of its span, then a drain."""
    for _ in range(rounds):
        for sweep_one, (part, first, span, count, burst_len) in ((sweep_reads, reads),
                                                                  (sweep_writes, writes)):
            sweep_one(bench, part, first + bench.rng.randrange(span), count, burst_len)
    await bench.drain()
    bench.finish()


async def start_with_flips(bench, parity_period, enable_drop, enable_hold):
    await bench.start()
    cocotb.start_soon(toggle_parity(bench, parity_period))
    cocotb.start_soon(toggle_enable(bench, enable_drop, enable_hold))


@cocotb.test()
async def test_read_sweep_exact(dut):
    """Read sweeps over both partitions with one rotating slot each: every beat exactly on time."""
    bench = Bench(dut, 11)
    one_slot_per_partition(bench, lambda k: (1 + k) % 4)
    await bench.start()
    for k in range(bench.build.num_parts):
        for burst_len in (1, 2, 4, 16, 64):
            sweep_reads(bench, k, bench.rng.randrange(1024), 256, burst_len)
    await bench.drain()
    bench.finish()
    assert not bench.model.conflicts, "a sequential sweep must not conflict"
    assert bench.first_beats_exact()


@cocotb.test()
async def test_write_sweep_exact(dut):
    """Write sweeps with one rotating slot per partition: B exactly 12 cycles after the last beat."""
    bench = Bench(dut, 12)
    one_slot_per_partition(bench, lambda k: (2 + k) % 4)
    await bench.start()
    # each sweep starts from an empty booking map; a jump between unrelated sweeps may conflict
    for k in range(bench.build.num_parts):
        for burst_len in (1, 3, 8, 32):
            sweep_writes(bench, k, bench.rng.randrange(1024), 128, burst_len)
            await bench.drain()
    for k in range(bench.build.num_parts):
        sweep_reads(bench, k, 0, 1024, 64)
    await bench.drain()
    bench.finish()
    assert not bench.model.conflicts
    assert bench.b_count > 0 and len(bench.measured_b) == bench.b_count


@cocotb.test()
async def test_burst_handoff(dut):
    """Back-to-back sweep bursts: the next AR is taken in the cycle after the last sector of the
    previous burst is booked, and W beats of consecutive bursts are taken on consecutive cycles."""
    bench = Bench(dut, 13)
    one_slot_table(bench.slots, 0, slot=1)
    one_slot_table(bench.slots, 1, slot=2)
    await bench.start()
    lengths = [64, 16, 8, 6, 6, 32, 7]
    sector = 0
    for length in lengths:
        bench.read(random_id(bench.rng), bench.build.scratch_addr(0, sector), length - 1)
        bench.write(random_id(bench.rng), bench.build.scratch_addr(1, sector), length - 1)
        sector += length
    await bench.drain()
    bench.finish()
    assert not bench.model.conflicts
    ar = sorted(bench.ar_handshakes.values())
    gaps = [b - a for a, b in zip(ar, ar[1:])]
    assert gaps == lengths[:-1], f"AR spacing {gaps}, expected {lengths[:-1]}"
    w = bench.w_handshakes
    assert len(w) == sum(lengths) and w[-1] - w[0] == len(w) - 1, f"W beats not back to back: {w}"


@cocotb.test()
async def test_single_beat_runs(dut):
    """Single-beat reads of consecutive sectors are taken one every two cycles, because a continuing AR
    is taken no earlier than the cycle after it is first valid; a jump, or a longer burst that continues
    the sequence, waits for its own decode and the run then resumes at the same rate."""
    bench = Bench(dut, 17)
    one_slot_table(bench.slots, 0, slot=1)
    one_slot_table(bench.slots, 1, slot=3)
    await bench.start()
    sectors = bench.build.scratch_sectors()
    runs = []
    for part, start, length in ((0, 40, 48), (0, 700, 40), (1, 300, 4), (1, 304, 40)):
        bursts = []
        for n in range(length if length != 4 else 1):
            if length == 4:
                bench.read(random_id(bench.rng), bench.build.scratch_addr(part, start), 3)
            else:
                bench.read(random_id(bench.rng), bench.build.scratch_addr(part, (start + n) % sectors), 0)
            bursts.append(bench.ar_queue[-1])
        runs.append(bursts)
    await bench.drain()
    bench.finish()
    assert not bench.model.conflicts, "a sequential sweep must not conflict"
    assert bench.first_beats_exact()

    handshakes = [[bench.ar_handshakes[id(b)] for b in run] for run in runs]
    for k, cycles in enumerate(handshakes):
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        assert set(gaps) <= {1 + RSV_AR_CONT}, f"run {k}: AR spacing {gaps}"
    # a jump waits for its own decode, and a single beat after the four-beat burst it continues is
    # taken as soon as that burst's last sector has booked
    for k in (1, 2):
        gap = handshakes[k][0] - handshakes[k - 1][-1]
        assert gap > 1, f"run {k} taken {gap} cycle(s) after the run before it, without its decode"
    gap = handshakes[3][0] - handshakes[2][0]
    assert gap == 4, f"single beat after a four-beat burst taken {gap} cycles after it, expected 4"
    dut._log.info("single-beat runs: %s AR handshakes in %s cycles",
                  [len(c) for c in handshakes], [c[-1] - c[0] + 1 for c in handshakes])


@cocotb.test()
async def test_single_beat_runs_random(dut):
    """Runs of single-beat reads, narrow and full, with jumps, longer bursts, AR gaps and withdrawals,
    mode flips and enable drops: every beat exact, whether the AR was decoded ahead or not."""
    bench = Bench(dut, 37)
    # the AR rule does not model the engine's enable input
    bench.ar_rule = False
    rng = bench.rng
    one_slot_per_partition(bench, lambda k: rng.randrange(4))
    bench.ar_gap = 0.1
    bench.ar_withdraw = 0.05
    sectors = bench.build.scratch_sectors()
    await start_with_flips(bench, 97, 0.01, 4)
    k, sector = 0, 0
    for _ in range(1500):
        choice = rng.random()
        if choice < 0.05:
            k, sector = rng.randrange(bench.build.num_parts), rng.randrange(sectors)
        length = rng.choice([1, 3]) if choice > 0.95 else 0
        size = 5 if rng.random() < 0.8 else rng.randrange(5)
        addr = bench.build.scratch_addr(k, sector) + (rng.randrange(32 >> size) << size)
        bench.read(random_id(rng), addr, length, size if length == 0 else 5)
        sector = (sector + length + 1) % sectors
    await bench.drain(60000)
    bench.finish()
    ahead = sum(e["hs"] == e["a"] + RSV_AR_CONT for e in bench.ar_log)
    dut._log.info("%d of %d ARs taken in the cycle after they were first valid", ahead, len(bench.ar_log))
    assert ahead >= len(bench.ar_log) // 4, "too few ARs taken at once to exercise the decode ahead"


async def read_write_one_partition(dut, seed, two_slots):
    bench = Bench(dut, seed)
    if two_slots:
        two_slot_table(bench.slots, 0)
    else:
        one_slot_table(bench.slots, 0, slot=1)
    no_slot_table(bench.slots, 1)
    await bench.start()
    await sweep_rounds(bench, 8, (0, 0, 512, 64, 16), (0, 512, 256, 64, 16))
    return bench


@cocotb.test()
async def test_rw_one_slot(dut):
    """One port reads and writes one partition through a single rotating slot."""
    bench = await read_write_one_partition(dut, 21, False)
    assert bench.released_reads and bench.released_writes


@cocotb.test()
async def test_rw_one_slot_short_table(dut):
    """Reads and writes through one rotating slot of a one-cycle table wait on each other's
    bookings as conflicts and are never answered as having no grant."""
    bench = Bench(dut, 23)
    one_slot_table(bench.slots, 0, slot=0, length=1, duration=1)
    no_slot_table(bench.slots, 1)
    await bench.start()
    await sweep_rounds(bench, 4, (0, 0, 256, 128, 32), (0, 512, 256, 128, 32))
    assert bench.model.conflicts, "a shared slot must make reads and writes conflict"
    assert not bench.model.nogrants, "a port served in every quadrant must never time out"
    assert bench.released_reads == 512 and bench.released_writes == 512


@cocotb.test()
async def test_rw_two_slots(dut):
    """The same traffic through two rotating slots runs full duplex."""
    bench = await read_write_one_partition(dut, 22, True)
    assert bench.released_reads and bench.released_writes


@cocotb.test()
async def test_random_long(dut):
    """Long random reads and writes with gaps, errors, poison, mode flips and enable drops, one slot per partition."""
    bench = Bench(dut, 31)
    # the AR rule does not model the engine's enable input
    bench.ar_rule = False
    rng = bench.rng
    one_slot_per_partition(bench, lambda k: rng.randrange(4))
    bench.ar_gap = 0.2
    bench.ar_withdraw = 0.1
    bench.aw_gap = 0.2
    bench.w_gap = 0.1
    sectors = bench.build.scratch_sectors()
    for _ in range(20):
        k = rng.randrange(bench.build.num_parts)
        bench.poison.add((k, rng.randrange(4), rng.randrange(sectors // 4)))
    await start_with_flips(bench, 300, 0.02, 6)
    for _ in range(1200):
        k = rng.randrange(bench.build.num_parts)
        choice = rng.random()
        length = rng.choice([0, 0, 1, 3, 7, 15, rng.randrange(32)])
        size = 5 if rng.random() < 0.8 else rng.randrange(6)
        kind = rng.choice([BURST_INCR] * 6 + [BURST_WRAP, BURST_FIXED])
        if kind == BURST_WRAP:
            length = rng.choice([1, 3, 7, 15])
        addr = bench.build.scratch_addr(k, rng.randrange(sectors))
        if kind == BURST_WRAP:
            addr &= ~((1 << size) - 1)
        else:
            addr += rng.randrange(32) if size < 5 else 0
        if choice < 0.04:
            addr = 0x40_0000_0000 + rng.randrange(1 << 20) * 32
        elif choice < 0.07:
            addr = rng.randrange(1 << 20) * 32
        if rng.random() < 0.5:
            bench.read(random_id(rng), addr, length, size, kind)
        else:
            beats = length + 1
            strb = [FULL_STRB if rng.random() < 0.85 else rng.getrandbits(32) for _ in range(beats)]
            atomic = rng.randrange(1, 8) if rng.random() < 0.03 else 0
            bench.write(random_id(rng), addr, length, size, kind, atomic=atomic, strb=strb)
    await bench.drain(60000)
    bench.finish()


@cocotb.test()
async def test_errors_exact(dut):
    """DECERR, DRAM space, atomics, partial granules and unowned partitions at the reserved latency."""
    bench = Bench(dut, 41)
    one_slot_table(bench.slots, 0, slot=0)
    no_slot_table(bench.slots, 1)
    bench.slots.set_table(1, 4, 4, [[OTHER, None, None, None]] * 4)
    await bench.start()
    good = bench.build.scratch_addr(0, 100)
    unowned = bench.build.scratch_addr(1, 100)
    unmapped = 0x40_0000_0000
    beyond = bench.build.scratch_addr(0, bench.build.scratch_sectors()) + 0x1000
    dram = 0x1000
    for addr in (good, unowned, unmapped, beyond, dram):
        bench.read(1, addr, 0)
        bench.read(2, addr, 3)
        bench.write(3, addr, 0)
        bench.write(4, addr, 2)
    bench.write(5, good, 0, atomic=1)
    bench.write(6, good, 0, size=3, atomic=7)
    bench.write(7, good, 1, strb=[FULL_STRB, 0x0000_00F7])
    bench.write(8, good, 0, strb=[0x0F0F_F0F0])
    bench.write(9, good, 0, strb=[0])
    bench.read(10, good, 1)
    await bench.drain()
    bench.finish()
    m = bench.model
    assert m.decerrs and m.slverrs


@cocotb.test()
async def test_error_beats_counted(dut):
    """Reads of poisoned rows, and reads and write beats refused in the same cycle: every beat
    answered SLVERR or DECERR is one error event, with its sector address."""
    bench = Bench(dut, 43)
    one_slot_table(bench.slots, 0, slot=0)
    one_slot_table(bench.slots, 1, slot=1)
    await bench.start()
    rng = bench.rng
    sectors = bench.build.scratch_sectors()
    rows = [rng.randrange(sectors) for _ in range(12)]
    for n in rows:
        bench.poison.add(decode(bench.build, bench.build.scratch_addr(0, n))[2:])
    for n in range(6):
        bench.read(2, 0x2000 + n * 0x400, 7)
        bench.write(3, 0x8000 + n * 0x400, 7)
        bench.read(4, 0x40_0000_0000 + n * 0x400, 3)
        bench.write(5, 0x40_0010_0000 + n * 0x400, 3)
    for n in rows:
        bench.read(1, bench.build.scratch_addr(0, n), rng.choice((0, 1, 3)))
    await bench.drain()
    m = bench.model
    both_slverr = sum(1 for count in m.slverrs.values() if count == 2)
    both_decerr = sum(1 for count in m.decerrs.values() if count == 2)
    dut._log.info(
        f"{len(m.poisoned_reads)} poisoned reads, {both_slverr} cycles with two SLVERR beats and "
        f"{both_decerr} with two DECERR beats booked, {sum(bench.slverr_events.values())} "
        f"SLVERR and {sum(bench.decerr_events.values())} DECERR events seen")
    assert len(m.poisoned_reads) >= 12, "too few reads of poisoned rows"
    assert both_slverr and both_decerr, "no read and write refused in one cycle"
    bench.finish()


@cocotb.test()
async def test_backpressure_late(dut):
    """RREADY and BREADY held low: later responses slip, and every late cycle is counted."""
    bench = Bench(dut, 51)
    one_slot_per_partition(bench, lambda k: 3)
    bench.rready_prob = 0.6
    bench.bready_prob = 0.5
    await bench.start()
    await sweep_rounds(bench, 6, (0, 0, 1024, 96, 32), (1, 0, 1024, 48, 8))
    assert bench.model_late, "backpressure must make responses late"


@cocotb.test()
async def test_starved_conflicts(dut):
    """A table that grants the port only part of the time: conflicts are booked late and counted."""
    bench = Bench(dut, 61)
    entries = [[PORT, OTHER, None, None]] + [[OTHER, None, OTHER, None]] * 3
    bench.slots.set_table(0, 4, 6, entries)
    one_slot_table(bench.slots, 1, slot=2)
    await bench.start()
    await sweep_rounds(bench, 4, (0, 0, 1024, 64, 16), (0, 0, 1024, 32, 8))
    assert bench.model.conflicts, "the starved table must cause conflicts"


@cocotb.test()
async def test_nogrant_slverr(dut):
    """Quadrants the table never grants are answered SLVERR after four table periods."""
    bench = Bench(dut, 71)
    entries = [[PORT, OTHER, None, None], [OTHER, None, None, None]]
    bench.slots.set_table(0, 2, 2, entries)
    one_slot_table(bench.slots, 1, slot=0)
    await bench.start()
    quads = {}
    for n in range(64):
        quads.setdefault(decode(bench.build, bench.build.scratch_addr(0, n))[3], []).append(n)
    good = quads[0][0]
    for n in quads[2][:3] + quads[3][:2]:
        bench.read(1, bench.build.scratch_addr(0, good), 0)
        bench.read(2, bench.build.scratch_addr(0, n), 0)
    bench.read(3, bench.build.scratch_addr(0, 0), 7)
    bench.write(4, bench.build.scratch_addr(0, 0), 7)
    await bench.drain()
    bench.finish()
    assert bench.model.nogrants, "unserved quadrants must time out"


async def chirp_run(bench, spacing):
    next_chirp = bench.cycle + 20
    chirps = 0
    while bench.busy():
        if bench.cycle >= next_chirp:
            bench.slots.chirp(bench.cycle + GRANT_AHEAD)
            next_chirp += spacing[chirps % len(spacing)]
            chirps += 1
        await bench.step()
    await bench.drain()
    return chirps


@cocotb.test()
async def test_chirp_reanchor(dut):
    """Chirp starts at every phase: a port owning one rotating slot everywhere stays on time."""
    bench = Bench(dut, 81)
    for k in range(bench.build.num_parts):
        entries = [[PORT if v == 1 else (OTHER if (e + v) % 3 else None) for v in range(4)] for e in range(16)]
        bench.slots.set_table(k, 16, 3, entries)
    await bench.start()
    sweep_reads(bench, 0, 0, 512, 32)
    sweep_writes(bench, 1, 600, 256, 16)
    chirps = await chirp_run(bench, [37, 41, 42, 43, 50])
    sweep_reads(bench, 1, 0, 512, 32)
    sweep_writes(bench, 0, 600, 256, 16)
    chirps += await chirp_run(bench, [29, 30, 31, 32, 33])
    assert chirps > 10 and not bench.model.conflicts

    # the owned slot moves between entries, so re-anchors shift grants
    for k in range(bench.build.num_parts):
        entries = [[PORT if v == (1 if e % 2 else 3) else None for v in range(4)] for e in range(8)]
        bench.slots.set_table(k, 8, 5, entries, from_bank=bench.cycle + GRANT_AHEAD + 1)
    sweep_reads(bench, 0, 0, 256, 16)
    sweep_writes(bench, 1, 300, 128, 16)
    await chirp_run(bench, [13, 22, 35])
    bench.finish()


@cocotb.test()
async def test_enable_and_reset(dut):
    """Disabled engine accepts nothing; reset in mid-traffic, then an access right after reset."""
    bench = Bench(dut, 91)
    # the AR rule does not model the engine's enable input
    bench.ar_rule = False
    one_slot_per_partition(bench, lambda k: 0)
    bench.enable = 0
    await bench.start()
    bench.read(1, bench.build.scratch_addr(0, 5), 3)
    bench.write(2, bench.build.scratch_addr(1, 9), 1)
    await bench.run(40)
    assert bench.ar_cur is not None and bench.aw_cur is not None, "disabled engine took a request"
    bench.enable = 1
    await bench.drain()
    sweep_reads(bench, 0, 0, 128, 16)
    sweep_writes(bench, 1, 0, 64, 8)
    await bench.run(37)
    await bench.reset(3)
    bench.read(3, bench.build.scratch_addr(1, 3), 4)
    bench.write(4, bench.build.scratch_addr(0, 3), 2)
    await bench.drain()
    bench.frame_parity = 1
    sweep_reads(bench, 1, 7, 40, 10)
    await bench.drain()

    # an address withdrawn while it waits for a grant, as the port does when it drains
    entries = [[PORT, None, None, None]] + [[None] * 4] * 7
    bench.slots.set_table(0, 8, 8, entries)
    for _ in range(80):
        await bench.step()
        if bench.slots.index(0, bench.cycle + BOOK_MIN + 1) == 1:
            break
    bench.read(5, bench.build.scratch_addr(0, 17), 3)
    await bench.run(6)
    assert bench.ar_cur is not None, "the read was accepted without a grant"
    bench.ar_cur = None
    await bench.run(2)
    bench.read(6, bench.build.scratch_addr(0, 40), 2)
    bench.frame_parity = 0
    await bench.drain()
    bench.finish()


# cube layouts whose blocks are contiguous in the order windows swept: partition 0 in range- and
# channel-major order, partition 1 in chirp-major order, 1024 sectors each
def cube_modes(bench, part0=None):
    bench.build.modes[0].cube = part0 or CubeLayout(bins=128, chirps=64, chans=4, rn=16, cn=16, vn=4)
    bench.build.modes[1].cube = CubeLayout(bins=128, chirps=64, chans=4, rn=16, cn=64, vn=1)
    bench.prev_modes = copy.deepcopy(bench.build.modes)


def cube_addr(part, order, n):
    return SRAM_CUBE_BASE + (4 * part + order) * CUBE_WINDOW + (n << 5)


def sweep_windows(bench):
    scratch = bench.build.scratch_addr
    return [
        ("scratchpad", lambda n: scratch(0, n)),
        ("range-major", lambda n: cube_addr(0, 0, n)),
        ("chirp-major", lambda n: cube_addr(1, 1, n)),
        ("channel-major", lambda n: cube_addr(0, 2, n)),
    ]


def read_run(bench, addr_of, start, lengths):
    """Reads of the given lengths in beats, each starting at the sector after the one before."""
    sector = start
    for length in lengths:
        bench.read(random_id(bench.rng), addr_of(sector), length - 1)
        sector += length
    return sector


def rate(log):
    """Sectors and cycles from the first handshake to the booking of the last sector."""
    sectors = sum(e["beats"] for e in log)
    return sectors, log[-1]["hs"] + log[-1]["beats"] - log[0]["hs"]


def due(e):
    """First cycle in which sector 0 can be booked, from the cycle after the AR is first valid."""
    return max(e["could"], e["a"] + RSV_AR_CONT)


def sweep_cycles(log):
    """Cycles a run of continuing bursts takes: one a sector, and one more after each single-beat burst that
    another burst follows, because the next AR is then first valid in the cycle its sector 0 could book."""
    return sum(e["beats"] for e in log) + sum(e["beats"] == 1 for e in log[:-1])


def one_slot_each(bench):
    one_slot_table(bench.slots, 0, slot=1)
    one_slot_table(bench.slots, 1, slot=3)


async def cube_bench(dut, seed, part0=None):
    bench = Bench(dut, seed)
    cube_modes(bench, part0)
    one_slot_each(bench)
    await bench.start()
    return bench


def check_decoded(bench, addr_of, sectors):
    for n in sectors:
        assert decode(bench.build, addr_of(n))[0] == 0, f"sector {n} of the sweep does not decode"


@cocotb.test()
async def test_continuing_burst_rates(dut):
    """Sweeps in continuing bursts of 1 to 8 beats and of 256 beats, in the scratchpad and the three
    order windows: every AR is taken in the first cycle its sector 0 can be booked from the cycle after
    it is first valid, so the port books one read sector a cycle in bursts of two or more beats and one
    every two cycles in single-beat bursts, the bound the specification gives for them, and every R
    beat is exact."""
    bench = await cube_bench(dut, 101)
    runs = []
    for name, addr_of in sweep_windows(bench):
        check_decoded(bench, addr_of, range(1024))
        for length in range(1, 9):
            runs.append((name, length, len(bench.ar_log)))
            read_run(bench, addr_of, 100 * length, [length] * (48 // length))
            await bench.drain()
        runs.append((name, "256, 3, 256, 1, 7", len(bench.ar_log)))
        read_run(bench, addr_of, 0, [256, 3, 256, 1, 7])
        await bench.drain()
    runs.append((None, None, len(bench.ar_log)))
    bench.finish()
    assert not bench.model.conflicts and not bench.model.decerrs
    assert bench.first_beats_exact()
    for (name, lengths, first), (_, _, end) in zip(runs, runs[1:]):
        log = bench.ar_log[first:end]
        # the first burst of each run is a jump and waits for its decode
        assert not log[0]["cont"] and all(e["cont"] for e in log[1:])
        assert all(e["hs"] == due(e) for e in log[1:]), f"{name} {lengths}: a continuing AR waited"
        sectors, cycles = rate(log[1:])
        dut._log.info(
            "%s, bursts of %s beats: %d sectors in %d cycles (%.3f a cycle), %d AR handshakes",
            name, lengths, sectors, cycles, sectors / cycles, len(log) - 1,
        )
        assert cycles == sweep_cycles(log[1:]), f"{name} {lengths}: {sectors} sectors in {cycles} cycles"
        if all(e["beats"] > 1 for e in log[1:-1]):
            assert sectors == cycles, f"{name} {lengths}: below one sector a cycle"


@cocotb.test()
async def test_jump_burst_waits(dut):
    """Bursts of 1 to 8 beats that do not continue the previous burst, alone and each followed by
    continuing ones, in the scratchpad and the three order windows: a jump is taken in the first
    cycle its sector 0 can be booked at least five cycles after it is valid, so it waits at most
    five cycles beyond the first cycle it could be booked, and a burst after it waits only for the
    cycle after it is first valid, which costs a cycle behind a single-beat burst."""
    bench = await cube_bench(dut, 102)
    rng = bench.rng
    for name, addr_of in sweep_windows(bench):
        first = len(bench.ar_log)
        last = None
        for n in range(48):
            length = 1 + n % 8
            sector = rng.randrange(1024 - 64)
            while last is not None and sector == last + 1:
                sector = rng.randrange(1024 - 64)
            follow = [rng.randrange(1, 9) for _ in range(rng.randrange(4))] if n >= 24 else []
            last = read_run(bench, addr_of, sector, [length] + follow) - 1
        await bench.drain()
        log = bench.ar_log[first:]
        jumps = [e["hs"] - e["could"] for e in log if not e["cont"]]
        follows = [e["hs"] - e["could"] for e in log if e["cont"]]
        sectors, cycles = rate(log)
        dut._log.info(
            "%s: %d jumps wait %s cycles beyond their first bookable cycle (mean %.2f), %d continuing "
            "bursts wait %s; %d sectors in %d cycles (%.3f a cycle)",
            name, len(jumps), sorted(set(jumps)), sum(jumps) / len(jumps), len(follows),
            sorted(set(follows)), sectors, cycles, sectors / cycles,
        )
        assert max(jumps) <= DECODE and follows
        assert all(e["hs"] == due(e) for e in log if e["cont"]), f"{name}: a continuing AR waited"
    bench.finish()
    # a jump changes the quadrant phase of the sweep, so its later sectors may conflict
    assert not bench.model.decerrs
    assert bench.first_beats_exact()


async def frame_starts(bench, spacings, layouts, count):
    """Frame starts at the given spacings, switching partition 0 between the layouts."""
    for n in range(count):
        for _ in range(spacings[n % len(spacings)]):
            await FallingEdge(bench.dut.clk)
        modes = copy.deepcopy(bench.build.modes)
        modes[0].cube = layouts[(n + 1) % len(layouts)]
        bench.frame_start(modes)


@cocotb.test()
async def test_frame_start_lookahead(dut):
    """Frame starts that move the block to other rows land at every offset from the handshakes of a
    sweep in bursts of 1 to 8 beats, mostly continuing: every burst is decoded with the modes active
    at its handshake, no AR is taken in the five cycles after the modes change, and the first one
    that can be booked after that is taken."""
    layouts = [
        CubeLayout(bins=128, chirps=64, chans=4, rn=16, cn=8, vn=4, base_row=0),
        CubeLayout(bins=128, chirps=64, chans=4, rn=16, cn=8, vn=4, base_row=128),
    ]
    bench = await cube_bench(dut, 103, layouts[0])
    rng = bench.rng
    flips = 60
    cocotb.start_soon(frame_starts(bench, [7, 11, 13, 6, 17, 19, 5, 23, 9, 8], layouts, flips))
    sector = 0
    while len(bench.ar_log) < 400:
        lengths = [rng.randrange(1, 9) for _ in range(8)]
        if rng.random() < 0.2:
            sector = rng.randrange(256)
        if sector + sum(lengths) > 512:
            sector = 0
        sector = read_run(bench, lambda n: cube_addr(0, 0, n), sector, lengths)
        while len(bench.ar_queue) > 4:
            await bench.step()
    await bench.drain()
    bench.finish()
    assert not bench.model.decerrs
    assert bench.first_beats_exact()
    assert bench.frame_parity_flips >= flips // 2, "too few frame starts during the sweep"
    dut._log.info(
        "%d frame starts, %d ARs (%d continuing), %d taken exactly five cycles after a frame start",
        bench.frame_parity_flips, len(bench.ar_log), sum(e["cont"] for e in bench.ar_log),
        bench.ar_at_flip_plus_decode,
    )
    assert bench.ar_at_flip_plus_decode > 0


@cocotb.test()
async def test_lookahead_decode_error(dut):
    """Continuing bursts that run off the end of a cube block into decode errors, across the end of
    one partition's scratchpad window into the next partition, and past the last partition: every
    error sector is answered at the exact latency, and the sweep keeps one sector a cycle, apart from
    the cycle after each single-beat burst."""
    bench = await cube_bench(dut, 104)
    window = 1 << 16
    runs = [
        (lambda n: cube_addr(0, 0, n), 1000, [1, 2, 3, 4, 5, 6, 7, 8] * 2 + [64, 1, 3]),
        (lambda n: cube_addr(1, 1, n), 1020, [3, 8, 2, 7, 256, 4]),
        (lambda n: bench.build.scratch_addr(0, n), window - 13, [3, 4, 5, 1, 2, 8, 8, 8]),
        (lambda n: bench.build.scratch_addr(1, n), window - 6, [2, 3, 4, 5, 6, 7]),
    ]
    bounds = []
    for addr_of, start, lengths in runs:
        bounds.append(len(bench.ar_log))
        read_run(bench, addr_of, start, lengths)
        await bench.drain()
    bounds.append(len(bench.ar_log))
    bench.finish()
    assert bench.model.decerrs, "the runs must reach decode errors"
    assert bench.first_beats_exact()
    for first, end in zip(bounds, bounds[1:]):
        log = bench.ar_log[first + 1:end]
        assert all(e["cont"] and e["hs"] == due(e) for e in log)
        sectors, cycles = rate(log)
        dut._log.info("%d sectors in %d cycles across a decode boundary", sectors, cycles)
        assert cycles == sweep_cycles(log)


@cocotb.test()
async def test_ar_rule_random(dut):
    """Random reads in every window, continuing or not, of any length, narrow, WRAP and FIXED, with AR
    gaps and withdrawals, frame starts that change the cube layout, and writes to the scratchpad of
    the other partition: every AR handshake in the cycle the specification gives, every beat exact."""
    bench = Bench(dut, 105)
    rng = bench.rng
    layouts = [
        CubeLayout(bins=128, chirps=64, chans=4, rn=16, cn=16, vn=4, base_row=0),
        CubeLayout(bins=128, chirps=64, chans=4, rn=16, cn=8, vn=4, base_row=64),
    ]
    cube_modes(bench, layouts[0])
    one_slot_each(bench)
    bench.ar_gap = 0.1
    bench.ar_withdraw = 0.03
    bench.w_gap = 0.1
    await bench.start()
    cocotb.start_soon(frame_starts(bench, [41, 97, 63, 150, 29, 77], layouts, 40))
    windows = sweep_windows(bench)
    addr_of = windows[0][1]
    sector = 0
    for _ in range(900):
        choice = rng.random()
        if choice < 0.15:
            addr_of = rng.choice(windows)[1]
            sector = rng.randrange(1100)
        pick = rng.random()
        if pick < 0.7:
            length, size, kind = rng.randrange(1, 9), 5, BURST_INCR
        elif pick < 0.8:
            length, size, kind = rng.choice([16, 33, 64, 128, 256]), 5, BURST_INCR
        elif pick < 0.88:
            length, size, kind = 1, rng.randrange(5), rng.choice([BURST_INCR, BURST_FIXED])
        elif pick < 0.94:
            length, size, kind = rng.choice([2, 4]), rng.randrange(5), BURST_INCR
        else:
            length, size, kind = rng.choice([2, 4, 8]), 5, rng.choice([BURST_WRAP, BURST_FIXED])
        addr = addr_of(sector)
        if size < 5 and kind != BURST_WRAP:
            addr += rng.randrange(32 >> size) << size
        bench.read(random_id(rng), addr, length - 1, size, kind)
        sector = beat_addrs(addr, length - 1, size, kind)[-1] - addr_of(0)
        sector = (sector >> 5) + 1
        if rng.random() < 0.1:
            bench.write(random_id(rng), bench.build.scratch_addr(1, rng.randrange(1024)), rng.randrange(8))
        while len(bench.ar_queue) > 6:
            await bench.step()
    await bench.drain(60000)
    bench.finish()
    log = bench.ar_log
    cont = [e for e in log if e["cont"]]
    dut._log.info(
        "%d ARs, %d continuing, %d frame starts, %d taken five cycles after a frame start",
        len(log), len(cont), bench.frame_parity_flips, bench.ar_at_flip_plus_decode,
    )
    assert len(cont) > len(log) // 2 and bench.frame_parity_flips >= 20


@cocotb.test()
async def test_ar_rule_shared_quadrants(dut):
    """Continuing and jumping scratchpad reads with random writes to the same partition through one
    rotating slot, with AR, AW and W gaps: every AR taken in the cycle the specification gives for the
    booking order of a read and a W beat of one cycle, a waiting W beat taken whenever it can be
    booked, and every beat exact."""
    bench = Bench(dut, 107)
    rng = bench.rng
    one_slot_each(bench)
    bench.w_exact = True
    bench.ar_gap = 0.15
    bench.aw_gap = 0.2
    bench.w_gap = 0.3
    await bench.start()
    sectors = bench.build.scratch_sectors()
    sector = 0
    for _ in range(700):
        if rng.random() < 0.2:
            sector = rng.randrange(sectors - 16)
        length = rng.randrange(1, 5)
        bench.read(random_id(rng), bench.build.scratch_addr(0, sector), length - 1)
        sector = (sector + length) % (sectors - 16)
        if rng.random() < 0.6:
            bench.write(random_id(rng), bench.build.scratch_addr(0, rng.randrange(sectors)), rng.randrange(3))
        while len(bench.ar_queue) > 4 or len(bench.aw_queue) > 4:
            await bench.step()
    await bench.drain(60000)
    bench.finish()
    log = bench.ar_log
    dut._log.info(
        "%d ARs, %d continuing, %d taken after a W beat of their cycle, %d cycles a later W beat was held for the "
        "read head",
        len(log), sum(e["cont"] for e in log), bench.ar_after_w, bench.w_held,
    )
    assert bench.ar_after_w > 0, "no AR was taken after a W beat of its cycle"


@cocotb.test()
async def test_reset_drops_run(dut):
    """A reset in the middle of a continuing sweep drops the decoded run: the AR for the next
    sector in the first cycle after reset does not continue and waits for its own decode, and the
    sweep then runs at one sector a cycle again from its second burst."""
    bench = await cube_bench(dut, 106)
    addr_of = sweep_windows(bench)[2][1]
    read_run(bench, addr_of, 0, [3, 5, 2, 8] * 4)
    await bench.run(30)
    assert bench.ar_queue or bench.ar_cur is not None, "the sweep ended before the reset"
    # the sector the decoded run continues from
    sector = bench.prev_last + 1 - (addr_of(0) >> 5)
    await bench.reset(2)
    first = len(bench.ar_log)
    read_run(bench, addr_of, sector, [1, 4, 2, 7, 3])
    await bench.drain()
    bench.finish()
    log = bench.ar_log[first:]
    assert not log[0]["cont"] and log[0]["hs"] == log[0]["a"] + DECODE
    assert all(e["cont"] and e["hs"] == due(e) for e in log[1:])
    sectors, cycles = rate(log[1:])
    assert sectors == cycles
    assert bench.first_beats_exact()


@cocotb.test()
async def test_ar_held_by_first_w_beat(dut):
    """Continuing reads after AR gaps and single-beat writes with W gaps share one rotating slot, so a
    continuing AR in its first valid cycle often meets the decoded first beat of a write that is not
    offered. Such an AR cannot be taken in that cycle, so the beat never holds it: every AR taken
    exactly in the cycle the specification gives, and every W beat taken from the sixth cycle after its
    AW handshake or later."""
    bench = Bench(dut, 108)
    rng = bench.rng
    # the port owns one rotating slot on half the bank cycles, so a quadrant has about one grant in a window
    bench.slots.set_table(0, 2, 4, [[None, PORT, OTHER, None], [OTHER, None, None, None]])
    one_slot_table(bench.slots, 1, slot=3)
    bench.w_exact = True
    bench.ar_gap = 0.5
    bench.w_gap = 0.8
    await bench.start()
    sectors = bench.build.scratch_sectors()
    sector = rng.randrange(sectors - 16)
    for n in range(1400):
        if rng.random() < 0.05:
            sector = rng.randrange(sectors - 16)
        length = rng.randrange(1, 3)
        addr = bench.build.scratch_addr(0, sector)
        bench.read(random_id(rng), addr, length - 1)
        sector = (sector + length) % (sectors - 16)
        # in the first part a write is issued only when no write is in progress, and the reads are paced
        # to keep several writes in each stretch of continuing reads
        if n < 1000:
            while len(bench.ar_queue) > 1:
                await bench.step()
            if bench.aw_queue or bench.aw_cur or bench.w_queue or bench.w_cur:
                continue
        # a write to the quadrant of the read's sector 0, so that the two compete for its grants
        quad = decode(bench.build, addr)[3]
        target = rng.randrange(sectors)
        while decode(bench.build, bench.build.scratch_addr(0, target))[3] != quad:
            target = rng.randrange(sectors)
        bench.write(random_id(rng), bench.build.scratch_addr(0, target), 0)
        while len(bench.ar_queue) > 4 or len(bench.aw_queue) > 4:
            await bench.step()
    await bench.drain(60000)
    bench.finish()
    dut._log.info(
        "%d ARs, %d continuing, %d taken after a W beat of their cycle; AR cycles in which the decoded first "
        "beat of a write that was not offered would hold sector 0: %d with no write in progress at its AW, %d "
        "behind another write",
        len(bench.ar_log), sum(e["cont"] for e in bench.ar_log), bench.ar_after_w, bench.ar_held_by_idle_w,
        bench.ar_held_by_queued_w,
    )
    assert bench.ar_held_by_idle_w >= 5, "too few ARs met the decoded first beat of a write on an idle port"
    assert bench.ar_held_by_queued_w >= 5, "too few ARs met the decoded first beat of a queued write"
