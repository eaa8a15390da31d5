import os
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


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
        return 4 + (self.sets - 1).bit_length()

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


def pack(fields, values):
    """Pack a struct given as (name, width) pairs, most significant first."""
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def width(fields):
    return sum(w for _, w in fields)


def cube_fields(b):
    return [
        ("bins_log2", 4),
        ("chirps_log2", 4),
        ("chans", 9),
        ("elem8", 1),
        ("compress", 1),
        ("blk_r0", 8),
        ("blk_rn_log2", 4),
        ("blk_c0", 9),
        ("blk_cn", 10),
        ("blk_v0", 8),
        ("blk_vn", 9),
        ("base_row", b.row_w),
        ("dram_base", 29),
        ("tile_r_log2", 3),
        ("tile_c_log2", 3),
        ("tile_v_log2", 3),
    ]


PART_TAIL = [
    ("slot_len_m1", 6),
    ("slot_dur_m1", 8),
    ("ratio_en", 1),
    ("cpu_mask", 16),
    ("acc_mask", 16),
    ("thr_low", 8),
    ("thr_high", 8),
    ("interval", 16),
]


def pack_part(b, part):
    """part: dict with split, cube (dict), slot_len_m1, slot_dur_m1."""
    cube = pack(cube_fields(b), part.get("cube", {}))
    head = part.get("split", 0)
    tail = pack(PART_TAIL, part)
    return (((head << width(cube_fields(b))) | cube) << width(PART_TAIL)) | tail


def pack_array(elements, element_width):
    word = 0
    for i, e in enumerate(elements):
        word |= e << (i * element_width)
    return word


def part_width(b):
    return 5 + width(cube_fields(b)) + width(PART_TAIL)


async def start(dut, reset_cycles=4):
    """Start the clock and hold reset. Returns in the middle of bank cycle 0."""
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    for _ in range(reset_cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
