from dataclasses import dataclass

from glg_model import CubeLayout, PartitionMode
from glg_model.params import CUBE_WINDOW, DRAM_CUBE_BASE
from mode_steps import STATUS, part_reg

ALLOC = 0b1111
NO_ALLOC = 0b0011
FULL_STRB = (1 << 32) - 1
DRAM_BASE_LO, DRAM_BASE_HI = 0x018, 0x01C
HANDOVER_BUSY_BIT = 16
RANGE, CHIRP, CHANNEL = 0, 1, 2
ORDER_NAMES = ("range-major", "chirp-major", "channel-major")

# tile shapes as range x chirp x channel extents (log2), with the channels each needs
SHAPES = {
    "8x8x1": ((3, 3, 0), 2),
    "4x4x4": ((2, 2, 2), 4),
    "2x4x8": ((1, 2, 3), 8),
    "1x8x8": ((0, 3, 3), 8),
    "1x64x1": ((0, 6, 0), 1),
    "1x1x64": ((0, 0, 6), 64),
}


@dataclass(frozen=True)
class Format:
    bits: int
    mantissa: int
    exp_bits: int

    @property
    def count(self):
        return 256 // self.bits

    @property
    def emax(self):
        return self.bits - self.mantissa

    @property
    def used(self):
        return self.exp_bits + self.count * self.mantissa


FORMATS = {4: Format(16, 7, 4), 8: Format(32, 15, 5)}


def compressed_cube(shape, elem, dram_base, chans=None, compress=True):
    (tr, tc, tv), needed = SHAPES[shape]
    return CubeLayout(bins=128, chirps=64, chans=chans or needed, elem=elem, r0=0, rn=16, c0=0, cn=4, v0=0, vn=1,
                      base_row=0, dram_base=dram_base, tile_r_log2=tr, tile_c_log2=tc, tile_v_log2=tv,
                      compress=compress)


def cache_mode(cube, split=8, cpu=0x0F00, acc=0xF000):
    return PartitionMode(split=split, cube=cube, cpu_mask=cpu, acc_mask=acc)


async def program(env, modes, part, mode):
    """Shadow set of one partition with its DRAM base, armed for the next frame start."""
    await env.apb.write_ok(part_reg(part, DRAM_BASE_LO), mode.cube.dram_base & 0xFFFF_F800)
    await env.apb.write_ok(part_reg(part, DRAM_BASE_HI), mode.cube.dram_base >> 32)
    await modes.part(part, mode)


async def handover_busy(env, part):
    return (await env.apb.read_ok(STATUS)) >> (HANDOVER_BUSY_BIT + part) & 1


def sectors(cube):
    return cube.range_sectors * cube.chirps * cube.chans


def coords(cube, order, index):
    """Cube coordinates of window sector index in an order, innermost field first."""
    return cube.decode(order, index << 5)


def cube_addr(part, order, cube, r, c, v):
    return DRAM_CUBE_BASE + (4 * part + order) * CUBE_WINDOW + cube.encode(order, r, c, v)


def window_addr(part, order, index):
    return DRAM_CUBE_BASE + (4 * part + order) * CUBE_WINDOW + (index << 5)


def tile_place(cube, r, c, v):
    """Tile of a cube sector, and its offset in the tile."""
    tr, tc, tv = cube.tile_r_log2, cube.tile_c_log2, cube.tile_v_log2
    tiles_r = cube.range_sectors >> tr
    tiles_v = (cube.chans + (1 << tv) - 1) >> tv
    tile = ((c >> tc) * tiles_v + (v >> tv)) * tiles_r + (r >> tr)
    offset = (((c % (1 << tc)) << tv | v % (1 << tv)) << tr) | r % (1 << tr)
    return tile, offset


def block_place(cube, r, c, v):
    """DRAM linear address of the sector holding a compressed block, and its half."""
    tile, offset = tile_place(cube, r, c, v)
    return cube.dram_base + tile * 1024 + (offset >> 1) * 32, offset & 1


def partner(cube, r, c, v):
    """The block sharing a DRAM sector, a neighbour along the innermost axis above one."""
    if cube.tile_r_log2:
        return r ^ 1, c, v
    if cube.tile_v_log2:
        return r, c, v ^ 1
    return r, c ^ 1, v


# block values
def signed_width(x):
    width = 1
    while not -(1 << (width - 1)) <= x < 1 << (width - 1):
        width += 1
    return width


def pack(values, elem):
    bits = FORMATS[elem].bits
    word = 0
    for j, x in enumerate(values):
        word |= (x & ((1 << bits) - 1)) << (bits * j)
    return word


def unpack(word, elem):
    bits = FORMATS[elem].bits
    values = []
    for j in range(FORMATS[elem].count):
        x = word >> (bits * j) & ((1 << bits) - 1)
        values.append(x - (1 << bits) if x >> (bits - 1) else x)
    return values


def random_values(rng, elem):
    """One block, most of its components within a width drawn for the block."""
    f = FORMATS[elem]
    width = rng.choice((1, 2, f.mantissa, f.mantissa + 1, rng.randrange(1, f.bits + 1), f.bits))
    values = [rng.randrange(-(1 << (width - 1)), 1 << (width - 1)) for _ in range(f.count)]
    if rng.random() < 0.2:
        top = (1 << (f.bits - 1)) - 1
        values[rng.randrange(f.count)] = rng.choice((top, -top - 1, top - 1))
    return values


def edge_blocks(elem):
    """Blocks at the saturation edge and around it."""
    f = FORMATS[elem]
    top = (1 << (f.bits - 1)) - 1
    low = -top - 1
    n = f.count
    small = [(-1) ** j * j for j in range(n)]
    # values that round up past the largest mantissa at every exponent from emax down
    near = [top - (1 << (f.emax - 1)) + 1, top - (1 << (f.emax - 2)), top >> 1, (top >> 1) + 1]
    return [
        [top] + small[1:],
        [low] + small[1:],
        [top, low] + small[2:],
        [top] * n,
        [low] * n,
        [0] * (n - 1) + [low],
        near + small[len(near):],
        [(1 << (f.mantissa - 1)) - 1, -(1 << (f.mantissa - 1))] + small[2:],
        [(1 << f.mantissa) - 1, 1 << f.mantissa] + small[2:],
        [0] * n,
        [-1] * n,
        [(1 << (w - 1)) - 1 for w in range(f.bits - n + 1, f.bits + 1)],
    ]


# the specification's block format, computed here without the model's codec
def quantized(values, elem):
    """Exponent, mantissas, and for each component whether it was saturated."""
    f = FORMATS[elem]
    e = max(0, max(signed_width(x) for x in values) - f.mantissa)
    mantissas, saturated = [], []
    for x in values:
        if e == 0:
            mantissas.append(x)
            saturated.append(False)
            continue
        step = 1 << e
        m = x // step + (1 if x % step >= step // 2 else 0)
        top = (1 << (f.mantissa - 1)) - 1
        saturated.append(m > top)
        mantissas.append(min(m, top))
    return e, mantissas, saturated


def allowed_error(values, elem):
    e, _, saturated = quantized(values, elem)
    if e == 0:
        return e, [0] * len(values)
    return e, [1 << e if sat else 1 << (e - 1) for sat in saturated]


def encoded_half(values, elem):
    f = FORMATS[elem]
    e, mantissas, _ = quantized(values, elem)
    half = e
    for j, m in enumerate(mantissas):
        half |= (m & ((1 << f.mantissa) - 1)) << (f.exp_bits + f.mantissa * j)
    return half


def decoded_half(half, elem):
    f = FORMATS[elem]
    e = min(half & ((1 << f.exp_bits) - 1), f.emax)
    values = []
    for j in range(f.count):
        m = half >> (f.exp_bits + f.mantissa * j) & ((1 << f.mantissa) - 1)
        if m >> (f.mantissa - 1):
            m -= 1 << f.mantissa
        values.append(m << e)
    return values


def bound_errors(written, returned, elem, where):
    """Components of a returned block outside the specification's error of the written one."""
    e, bounds = allowed_error(written, elem)
    errors = []
    for j, (x, y, bound) in enumerate(zip(written, returned, bounds)):
        if abs(y - x) > bound or y % (1 << e):
            errors.append("%s component %d: wrote %d, read %d, exponent %d allows %d" % (where, j, x, y, e, bound))
    return errors


def sector_place(cube, r, c, v):
    """DRAM linear address of an uncompressed cube sector."""
    tile, offset = tile_place(cube, r, c, v)
    return cube.dram_base + tile * 2048 + offset * 32
