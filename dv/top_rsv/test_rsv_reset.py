import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from glg_env import TestFailure
from glg_model.addrmap import OKAY
from rsv_env import CLASS, RsvEnv
from rsv_stim import one_slot_table, rand_data

RSV_PORT = 0
BE_PORTS = (1, 2, 3)
TABLE = one_slot_table([RSV_PORT])
FULL_STRB = (1 << 32) - 1
READ_ID = 3
WRITE_ID = 5
# cycles allowed for an access after the zero-fill, which takes ROWS cycles
ACCESS_LIMIT = 200
# sectors of the best-effort ports, above those of the reserved port and below those of the hand accesses
BE_BASE = 256
BE_STRIDE = 160
HAND_SECTOR = 900


class HandAccess:
    """One single-beat read and, optionally, one single-beat write driven by hand on a port's pins from the
    cycle in which present() is called, each handshake and response taken at the pins."""

    def __init__(self, env, port, read_addr, write_addr=None, data=0):
        self.env = env
        self.port = port
        self.read_addr = read_addr
        self.write_addr = write_addr
        self.data = data
        self.pins = {n: getattr(env.dut, "s%d_axi_%s" % (port, n)) for n in (
            "arvalid", "araddr", "arid", "arlen", "arsize", "arburst", "arcache", "rready",
            "awvalid", "awaddr", "awid", "awlen", "awsize", "awburst", "awcache", "awuser",
            "wvalid", "wdata", "wstrb", "wlast", "bready",
            "arready", "awready", "wready", "rvalid", "rdata", "rresp", "rlast", "rid",
            "bvalid", "bresp", "bid")}
        self.taken = {}
        self.rdata = self.rresp = self.bresp = None
        self.task = None

    def present(self):
        pins = self.pins
        for name, value in (("araddr", self.read_addr), ("arid", READ_ID), ("arlen", 0), ("arsize", 5), ("arburst", 1),
                            ("arcache", 0b0011), ("arvalid", 1), ("rready", 1), ("bready", 1)):
            pins[name].value = value
        if self.write_addr is not None:
            for name, value in (("awaddr", self.write_addr), ("awid", WRITE_ID), ("awlen", 0), ("awsize", 5),
                                ("awburst", 1), ("awcache", 0b0011), ("awuser", 0), ("awvalid", 1),
                                ("wdata", self.data), ("wstrb", FULL_STRB), ("wlast", 1), ("wvalid", 1)):
                pins[name].value = value
        self.task = cocotb.start_soon(self._run(self.env.cycle))

    def done(self):
        return self.rresp is not None and (self.write_addr is None or self.bresp is not None)

    async def _run(self, first):
        pins = self.pins
        cycle = first
        while not self.done():
            await ReadOnly()
            for channel in ("ar", "aw", "w"):
                if int(pins[channel + "valid"].value) and int(pins[channel + "ready"].value):
                    self.taken[channel] = cycle - first
            if int(pins["rvalid"].value):
                self.rdata = int(pins["rdata"].value)
                self.rresp = int(pins["rresp"].value)
                rid = int(pins["rid"].value)
                if not int(pins["rlast"].value) or rid != READ_ID:
                    raise TestFailure("port %d: R beat without RLAST or with ID %d" % (self.port, rid))
            if int(pins["bvalid"].value):
                self.bresp = int(pins["bresp"].value)
                if int(pins["bid"].value) != WRITE_ID:
                    raise TestFailure("port %d: B with ID %d" % (self.port, int(pins["bid"].value)))
            await RisingEdge(self.env.dut.clk)
            cycle += 1
            for channel in ("ar", "aw", "w"):
                if channel in self.taken:
                    pins[channel + "valid"].value = 0
            if cycle - first > self.env.build.rows + ACCESS_LIMIT:
                raise TestFailure("port %d: hand access not done %d cycles after it was presented"
                                  % (self.port, cycle - first))

    async def wait(self):
        await self.task


async def configure(env):
    await env.program_class(1 << RSV_PORT)
    for part in range(env.build.parts):
        await env.program_part(part, table=TABLE)
    await env.frame()


def traffic(env, rng, round_):
    """Reserved 8-beat writes into partition 0 and 16-beat reads of partition 1 on the reserved port, and
    4-beat writes and reads of both partitions on the best-effort ports, each port on sectors of its own
    and no read on a sector that a write of the same round may still be writing."""
    d = env.drivers[RSV_PORT]
    for k in range(4):
        d.write(env.scratch(0, 64 * round_ + 16 * k), [rand_data(rng) for _ in range(8)])
        d.read(env.scratch(1, 64 * round_ + 16 * k), length=15)
    for p in BE_PORTS:
        port = env.be[p]
        for k in range(6):
            part = (p + k) % env.build.parts
            sector = BE_BASE + BE_STRIDE * (p - 1) + 8 * k
            port.write(env.scratch(part, sector), [rand_data(rng) for _ in range(4)], length=3, txid=k % 4)
            port.read(env.scratch(part, sector + 64), length=3, txid=k % 4)


async def reserved_in_flight(env, limit=400):
    """Wait until the reserved port has read beats and a write response due and the best-effort ports
    have bursts open."""
    t = env.timing[RSV_PORT]
    for _ in range(limit):
        if t.r_expect and (t.b_expect or t.w_pending) and any(env.be[p].outstanding for p in BE_PORTS):
            return
        await RisingEdge(env.dut.clk)
    raise TestFailure("reserved reads and writes not in flight together within %d cycles" % limit)


@cocotb.test()
async def reset_reserved_in_flight(dut):
    """rst_n low for exactly 1, 2 and 3 cycles while a reserved port has reads and writes in flight and
    best-effort ports are busy. An access presented on the reserved port in the first cycle after each
    reset waits for the zero-fill and is served as best effort from zeroed SRAM, and reserved and
    best-effort traffic then runs at the exact latency and against the model."""
    env = RsvEnv(dut, [RSV_PORT], seed=41)
    await env.start()
    await env.wait_init()
    rng = env.stream_rng("reset")
    rows = env.build.rows
    for round_, cycles in enumerate((1, 2, 3)):
        await configure(env)
        traffic(env, rng, round_)
        await reserved_in_flight(env)

        data = rand_data(rng)
        first = HandAccess(env, RSV_PORT, env.scratch(0, HAND_SECTOR + round_), env.scratch(1, HAND_SECTOR + round_),
                           data)

        def release():
            env.drivers.pop(RSV_PORT)
            first.present()

        await env.reset(cycles, on_release=release)
        await first.wait()
        # no transfer before every partition has finished its zero-fill of ROWS cycles
        early = {c: n for c, n in first.taken.items() if n < rows}
        if early:
            raise TestFailure("reset of %d cycles: handshakes %s before cycle %d" % (cycles, early, rows))
        if first.rdata != 0 or first.rresp != OKAY or first.bresp != OKAY:
            raise TestFailure("reset of %d cycles: first access read 0x%x RRESP %d BRESP %d, expected zero data "
                              "and OKAY" % (cycles, first.rdata, first.rresp, first.bresp))
        if await env.apb.read_ok(CLASS) != 0:
            raise TestFailure("reset of %d cycles: CLASS not at its reset value" % cycles)
        back = HandAccess(env, RSV_PORT, env.scratch(1, HAND_SECTOR + round_))
        back.present()
        await back.wait()
        if back.rdata != data or back.rresp != OKAY:
            raise TestFailure("reset of %d cycles: the first write read back as 0x%x RRESP %d"
                              % (cycles, back.rdata, back.rresp))
        env.dut._log.info("reset of %d cycles: first access taken in cycles %s after the reset", cycles,
                          first.taken)

        # reserved and best-effort traffic after the reset
        env.new_driver(RSV_PORT)
        await configure(env)
        traffic(env, rng, round_)
        await env.drain()
        t = env.timing[RSV_PORT]
        if t.read_beats_done != 64 or t.writes_done != 4:
            env.errors.append("reset of %d cycles: %d reserved read beats and %d write responses after it, "
                              "expected 64 and 4" % (cycles, t.read_beats_done, t.writes_done))
        env.check()
