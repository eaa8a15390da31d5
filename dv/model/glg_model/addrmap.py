from dataclasses import dataclass, field, replace

from .cube import DEFAULT_SKEW, CubeLayout
from .params import (
    CUBE_WINDOW,
    DRAM_CUBE_BASE,
    SCRATCH_BASE,
    SCRATCH_WINDOW,
    SECTOR_LOG2,
    SLICES,
    SRAM_CUBE_BASE,
)

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3


@dataclass
class PartitionMode:
    """Active run-time mode of one partition (the part the decode needs)."""

    split: int = 16
    cube: CubeLayout = field(default_factory=lambda: CubeLayout(chans=4, vn=4))
    cpu_mask: int = 0x00FF
    acc_mask: int = 0xFF00


@dataclass(frozen=True)
class Target:
    """Decoded sector: an SRAM row and quadrant, or a DRAM channel sector. A DRAM sector
    belongs to channel chan, which is slice chan % SLICES of partition chan // SLICES."""

    resp: int
    dram: bool = False
    part: int = 0
    chan: int = 0
    row: int = 0
    quad: int = 0
    dsec: int = 0
    window: str = ""
    comp: bool = False
    half: int = 0
    elem8: bool = False

    @property
    def slice(self):
        return self.chan % SLICES if self.dram else 0

    @property
    def key(self):
        if self.dram:
            return ("dram", self.chan, self.dsec)
        return ("sram", self.part, self.row, self.quad)

    @property
    def ok(self):
        return self.resp == OKAY


DECODE_ERROR = Target(DECERR)


class AddressMap:
    """Sector decode of the interface specification, per beat."""

    def __init__(self, build, skew=DEFAULT_SKEW):
        self.build = build
        self.skew = skew

    def dram_linear(self, addr, window="dram"):
        b = self.build
        if addr >> b.dram_linear_log2:
            return DECODE_ERROR
        c = b.chan_log2
        chunk = addr >> 11
        chan = 0
        if c:
            x = chunk
            while x:
                chan ^= x & ((1 << c) - 1)
                x >>= c
        dsec = ((chunk >> c) << 6) | ((addr >> SECTOR_LOG2) & 0x3F)
        return Target(OKAY, dram=True, part=chan // SLICES, chan=chan, dsec=dsec, window=window)

    def decode(self, addr, modes):
        """modes: one PartitionMode per partition, those active at the handshake."""
        b = self.build
        if addr < SCRATCH_BASE:
            return self.dram_linear(addr)
        if addr < SRAM_CUBE_BASE:
            k = (addr - SCRATCH_BASE) // SCRATCH_WINDOW
            if k >= b.parts:
                return DECODE_ERROR
            n = ((addr - SCRATCH_BASE) % SCRATCH_WINDOW) >> SECTOR_LOG2
            if n >= 4 * modes[k].split * b.sets:
                return DECODE_ERROR
            row = n >> 2
            return Target(OKAY, part=k, row=row, quad=(n ^ row) & 3, window="scratch")
        if addr < DRAM_CUBE_BASE + 16 * 4 * CUBE_WINDOW:
            dram = addr >= DRAM_CUBE_BASE
            base = DRAM_CUBE_BASE if dram else SRAM_CUBE_BASE
            index = (addr - base) // CUBE_WINDOW
            k, order = index >> 2, index & 3
            if k >= b.parts or order == 3:
                return DECODE_ERROR
            cube = modes[k].cube
            coords = cube.decode(order, (addr - base) % CUBE_WINDOW)
            if coords is None:
                return DECODE_ERROR
            if dram:
                target = self.dram_linear(cube.dram_linear(*coords), window="dram_cube")
                if target.ok and cube.compress:
                    target = replace(target, comp=True, half=cube.dram_half(*coords),
                                     elem8=cube.elem8)
                return target
            mapped = cube.sram_map(*coords, skew=self.skew)
            if mapped is None:
                return DECODE_ERROR
            row, quad = mapped
            if row >= modes[k].split * b.sets:
                return DECODE_ERROR
            return Target(OKAY, part=k, row=row, quad=quad, window="sram_cube")
        return DECODE_ERROR

    def scratch_addr(self, part, n):
        return SCRATCH_BASE + part * SCRATCH_WINDOW + (n << SECTOR_LOG2)

    def scratch_sectors(self, modes, part):
        return 4 * modes[part].split * self.build.sets
