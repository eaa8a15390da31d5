import os
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from pkg_layout import row_width


@dataclass(frozen=True)
class Build:
    ports: int
    parts: int
    sets: int
    dram_chan_log2: int

    @property
    def part_log2(self):
        return (self.parts - 1).bit_length()

    @property
    def row_w(self):
        return row_width(self.sets)

    @property
    def chans(self):
        # two DRAM channels, one per cache slice, in every partition
        return 2 * self.parts

    @property
    def chan_log2(self):
        return (self.chans - 1).bit_length()

    @property
    def dram_linear_log2(self):
        return self.dram_chan_log2 + self.chan_log2


BUILDS = {
    "reduced": Build(ports=4, parts=2, sets=16, dram_chan_log2=26),
    "full": Build(ports=12, parts=4, sets=1024, dram_chan_log2=31),
}


def build():
    return BUILDS[os.environ.get("GLG_BUILD", "reduced")]


async def start(dut, reset_cycles=4):
    """Start the clock and hold reset. Returns in the middle of bank cycle 0."""
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    for _ in range(reset_cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
