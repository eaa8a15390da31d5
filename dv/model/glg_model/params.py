from dataclasses import dataclass

SECTOR_BYTES = 32
SECTOR_LOG2 = 5
QUADS = 4
WAYS = 16
LINE_SECTORS = 4
ADDR_W = 40
SLICES = 2

SCRATCH_BASE = 0x10_0000_0000
SRAM_CUBE_BASE = 0x20_0000_0000
DRAM_CUBE_BASE = 0x30_0000_0000
SCRATCH_WINDOW = 0x20_0000
CUBE_WINDOW = 0x4000_0000
DRAM_TILE_LOG2 = 11

# reserved class timing
RSV_RD_LAT = 16
RSV_WR_LAT = 12
RSV_BOOK_MIN = 3
RSV_BOOK_MAX = 11
RSV_WINDOW = RSV_BOOK_MAX - RSV_BOOK_MIN + 1
ANCHOR_DELAY = 16
# decode of the first sector of a reserved AR
RSV_AR_DECODE = 5
# first valid cycle of a reserved AR that continues the previous read burst to its earliest handshake
RSV_AR_CONT = 1
# AW handshake to the first cycle the first W beat of an idle reserved port can be taken
RSV_W_DECODE = 6
# first cycle with the modes of a frame start, after the pulse
RSV_MODE_DELAY = 2
# read bursts of a reserved port without their last beat, at which its next AR is held
RSV_OPEN_READS = 31
SLOT_ENTRIES = 64


@dataclass(frozen=True)
class Build:
    name: str
    ports: int
    parts: int
    sets: int
    dram_chan_log2: int

    @property
    def rows(self):
        return WAYS * self.sets

    @property
    def part_log2(self):
        return (self.parts - 1).bit_length()

    @property
    def chans(self):
        return self.parts * SLICES

    @property
    def chan_log2(self):
        return (self.chans - 1).bit_length()

    @property
    def slice_sets(self):
        return self.sets // SLICES

    @property
    def dram_linear_log2(self):
        return self.dram_chan_log2 + self.chan_log2

    @property
    def dsec_bits(self):
        return self.dram_chan_log2 - SECTOR_LOG2


FULL = Build("full", ports=12, parts=4, sets=1024, dram_chan_log2=31)
REDUCED = Build("reduced", ports=4, parts=2, sets=16, dram_chan_log2=26)
