from dataclasses import dataclass

ORDERS = ("range", "chirp", "channel")


def _swap2(x):
    return ((x & 1) << 1) | ((x >> 1) & 1)


# quadrant skews (n, r', c', v') -> quadrant; "spec" is the specified one and
# the others are candidates for the booking-lag analysis
SKEWS = {
    "spec": lambda n, r, c, v: (_swap2(r) ^ c ^ v) & 3,
    "plain": lambda n, r, c, v: (n ^ c ^ v) & 3,
    "vswap": lambda n, r, c, v: (n ^ c ^ _swap2(v)) & 3,
    "cvswap": lambda n, r, c, v: (n ^ _swap2(c) ^ _swap2(v)) & 3,
    "vfold": lambda n, r, c, v: (n ^ c ^ v ^ (v >> 2)) & 3,
}
DEFAULT_SKEW = "spec"


def skew_quad(n, r, c, v, skew=DEFAULT_SKEW):
    return SKEWS[skew](n, r, c, v)


def _log2(x):
    return (x - 1).bit_length()


@dataclass
class CubeLayout:
    bins: int = 128
    chirps: int = 64
    chans: int = 1
    elem: int = 4
    r0: int = 0
    rn: int = 16
    c0: int = 0
    cn: int = 64
    v0: int = 0
    vn: int = 1
    base_row: int = 0
    dram_base: int = 0
    tile_r_log2: int = 3
    tile_c_log2: int = 3
    tile_v_log2: int = 0
    compress: bool = False

    @property
    def range_sectors(self):
        return self.bins * self.elem // 32

    def field_widths(self):
        return _log2(self.range_sectors), _log2(self.chirps), _log2(self.chans)

    def decode(self, order, offset):
        """Cube window offset to sector coordinates, or None when outside."""
        wr, wc, wv = self.field_widths()
        x = offset >> 5
        widths = {"range": (wr, wv, wc), "chirp": (wc, wr, wv), "channel": (wv, wr, wc)}[
            ORDERS[order]
        ]
        vals = []
        for w in widths:
            vals.append(x & ((1 << w) - 1))
            x >>= w
        if x:
            return None
        if ORDERS[order] == "range":
            r, v, c = vals
        elif ORDERS[order] == "chirp":
            c, r, v = vals
        else:
            v, r, c = vals
        if r >= self.range_sectors or c >= self.chirps or v >= self.chans:
            return None
        return r, c, v

    def encode(self, order, r, c, v):
        wr, wc, wv = self.field_widths()
        if ORDERS[order] == "range":
            fields = ((r, wr), (v, wv), (c, wc))
        elif ORDERS[order] == "chirp":
            fields = ((c, wc), (r, wr), (v, wv))
        else:
            fields = ((v, wv), (r, wr), (c, wc))
        x, shift = 0, 0
        for val, w in fields:
            x |= val << shift
            shift += w
        return x << 5

    def sram_map(self, r, c, v, skew=DEFAULT_SKEW):
        """Block-relative (row, quadrant), or None outside the block."""
        rr, cc, vv = r - self.r0, c - self.c0, v - self.v0
        if not (0 <= rr < self.rn and 0 <= cc < self.cn and 0 <= vv < self.vn):
            return None
        n = (cc * self.vn + vv) * self.rn + rr
        return self.base_row + (n >> 2), skew_quad(n, rr, cc, vv, skew)

    def tile_offset(self, r, c, v):
        """(tile T, offset u in the tile) of a DRAM cube sector."""
        tr, tc, tv = self.tile_r_log2, self.tile_c_log2, self.tile_v_log2
        rt = self.range_sectors >> tr
        vt = -(-self.chans // (1 << tv))
        tile = ((c >> tc) * vt + (v >> tv)) * rt + (r >> tr)
        cu = c & ((1 << tc) - 1)
        vu = v & ((1 << tv) - 1)
        ru = r & ((1 << tr) - 1)
        return tile, (((cu << tv) + vu) << tr) + ru

    def dram_linear(self, r, c, v):
        """DRAM linear address of the sector holding (r, c, v), uncompressed or not."""
        tile, u = self.tile_offset(r, c, v)
        if self.compress:
            return self.dram_base + tile * 1024 + (u >> 1) * 32
        return self.dram_base + tile * 2048 + u * 32

    def dram_half(self, r, c, v):
        """Half of its DRAM sector that a compressed block fills."""
        return self.tile_offset(r, c, v)[1] & 1

    @property
    def elem8(self):
        return self.elem == 8
