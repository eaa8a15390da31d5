import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CYCLES = 6000


class SinglePort:
    """One-port array with per-segment write enables and read data held between reads."""

    def __init__(self, dut, prefix, depth, width, segments, rng):
        self.en = getattr(dut, f"{prefix}_en")
        self.we = getattr(dut, f"{prefix}_we")
        self.addr = getattr(dut, f"{prefix}_addr")
        self.wdata = getattr(dut, f"{prefix}_wdata")
        self.rdata = getattr(dut, f"{prefix}_rdata")
        self.name = prefix
        self.depth = depth
        self.width = width
        self.seg_w = width // segments
        self.segments = segments
        self.rng = rng
        self.mem = {}
        self.known = {}
        self.expect = None
        self.pending = None
        self.hot = [rng.randrange(depth) for _ in range(8)]
        self.reads = 0

    def pick_addr(self):
        if self.rng.random() < 0.7:
            return self.rng.choice(self.hot)
        return self.rng.randrange(self.depth)

    def drive(self):
        rng = self.rng
        pick = rng.random()
        addr = self.pick_addr()
        self.en.value = 0
        self.we.value = 0
        self.addr.value = addr
        self.wdata.value = rng.getrandbits(self.width)
        self.pending = None
        if pick < 0.4:
            self.en.value = 1
            self.pending = ("read", addr, 0, 0)
        elif pick < 0.85:
            we = rng.randrange(1, 1 << self.segments)
            data = rng.getrandbits(self.width)
            self.en.value = 1
            self.we.value = we
            self.wdata.value = data
            self.pending = ("write", addr, we, data)
        elif pick < 0.93:
            # enable low with a write pattern must do nothing
            self.we.value = rng.randrange(1, 1 << self.segments)

    def update(self):
        if self.pending is None:
            return
        op, addr, we, data = self.pending
        if op == "read":
            if addr in self.known and self.known[addr] == (1 << self.segments) - 1:
                self.expect = self.mem[addr]
            else:
                self.expect = None
            return
        word = self.mem.get(addr, 0)
        known = self.known.get(addr, 0)
        for s in range(self.segments):
            if we >> s & 1:
                field = ((1 << self.seg_w) - 1) << (s * self.seg_w)
                word = (word & ~field) | (data & field)
                known |= 1 << s
        self.mem[addr] = word
        self.known[addr] = known

    def check(self):
        if self.expect is None:
            return
        got = self.rdata.value
        assert got.is_resolvable, f"{self.name}: read data unresolved"
        assert int(got) == self.expect, (
            f"{self.name}: read data {int(got):#x}, expected {self.expect:#x}")
        self.reads += 1


class TwoPort:
    """1R1W array where a read of the row written in the same cycle returns the old word."""

    def __init__(self, dut, prefix, depth, width, rng):
        self.wr_en = getattr(dut, f"{prefix}_wr_en")
        self.wr_addr = getattr(dut, f"{prefix}_wr_addr")
        self.wr_data = getattr(dut, f"{prefix}_wr_data")
        self.rd_en = getattr(dut, f"{prefix}_rd_en")
        self.rd_addr = getattr(dut, f"{prefix}_rd_addr")
        self.rd_data = getattr(dut, f"{prefix}_rd_data")
        self.name = prefix
        self.depth = depth
        self.width = width
        self.rng = rng
        self.mem = {}
        self.expect = None
        self.pending_write = None
        self.pending_read = None
        self.hot = [rng.randrange(depth) for _ in range(6)]
        self.reads = 0

    def pick_addr(self):
        if self.rng.random() < 0.6:
            return self.rng.choice(self.hot)
        return self.rng.randrange(self.depth)

    def drive(self):
        rng = self.rng
        self.pending_write = None
        self.pending_read = None
        self.wr_en.value = 0
        self.rd_en.value = 0
        self.wr_addr.value = self.pick_addr()
        self.rd_addr.value = self.pick_addr()
        self.wr_data.value = rng.getrandbits(self.width)
        if rng.random() < 0.5:
            addr = self.pick_addr()
            data = rng.getrandbits(self.width)
            self.wr_en.value = 1
            self.wr_addr.value = addr
            self.wr_data.value = data
            self.pending_write = (addr, data)
        if rng.random() < 0.5:
            addr = self.pick_addr()
            self.rd_en.value = 1
            self.rd_addr.value = addr
            self.pending_read = addr

    def update(self):
        if self.pending_read is not None:
            self.expect = self.mem.get(self.pending_read)
        if self.pending_write is not None:
            addr, data = self.pending_write
            self.mem[addr] = data

    def check(self):
        if self.expect is None:
            return
        got = self.rd_data.value
        assert got.is_resolvable, f"{self.name}: read data unresolved"
        assert int(got) == self.expect, (
            f"{self.name}: read data {int(got):#x}, expected {self.expect:#x}")
        self.reads += 1


@cocotb.test()
async def random_access(dut):
    rng = random.Random(20240611)
    arrays = [
        SinglePort(dut, "p0", 16384, 78, 2, rng),
        SinglePort(dut, "p1", 256, 78, 2, rng),
        SinglePort(dut, "p2", 16, 64, 2, rng),
        TwoPort(dut, "r0", 64, 256, rng),
        TwoPort(dut, "r1", 32, 256, rng),
        TwoPort(dut, "r2", 256, 70, rng),
    ]
    for array in arrays:
        array.drive()
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    for _ in range(CYCLES):
        await FallingEdge(dut.clk)
        for array in arrays:
            array.drive()
        await RisingEdge(dut.clk)
        for array in arrays:
            array.update()
        await ReadOnly()
        for array in arrays:
            array.check()

    for array in arrays:
        assert array.reads > 200, f"{array.name}: only {array.reads} checked reads"
