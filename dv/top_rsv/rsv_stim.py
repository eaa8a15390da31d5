from glg_env import TestFailure
from glg_model import CubeLayout, PartitionMode
from glg_model.rsv_timing import fixed_table

MAX_BEATS = 256


class Burst:
    """The address channel fields of a burst."""

    def __init__(self, addr, length, size, burst, txid, cache, user=0):
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.txid = txid
        self.cache = cache
        self.user = user


def block_sweep(cube, order):
    """Block coordinates (r, c, v) of a sweep in one order, innermost axis first."""
    r0, c0, v0 = cube.r0, cube.c0, cube.v0
    rn, cn, vn = cube.rn, cube.cn, cube.vn
    if order == 0:
        for c in range(cn):
            for v in range(vn):
                for r in range(rn):
                    yield r0 + r, c0 + c, v0 + v
    elif order == 1:
        for v in range(vn):
            for r in range(rn):
                for c in range(cn):
                    yield r0 + r, c0 + c, v0 + v
    else:
        for c in range(cn):
            for r in range(rn):
                for v in range(vn):
                    yield r0 + r, c0 + c, v0 + v


def sweep_layout(chans, elem, order, bins=128, chirps=64, sectors=1024, shift=0):
    """A cube and a block of it whose sweep in the given order runs in long bursts.

    Range-major takes the whole range and as many channels as fit, chirp-major
    every chirp of four range sectors, channel-major every channel. shift moves
    the block along the axes it does not fill.
    """
    rsec = bins * elem // 32
    if order == 0:
        rn = rsec
        vn = min(chans, max(1, sectors // rn))
        cn = min(chirps, max(1, sectors // (rn * vn)))
        r0, v0, c0 = 0, (chans - vn) * shift // 4, (chirps - cn) * shift // 4
    elif order == 1:
        rn = 4
        cn = min(chirps, sectors // rn)
        vn = min(chans, max(1, sectors // (cn * rn)))
        c0, r0, v0 = 0, 4 * ((rsec // 4 - 1) * shift // 4), (chans - vn) * shift // 4
    else:
        vn = chans
        rn = rsec
        while rn > 4 and rn * vn > sectors:
            rn //= 2
        cn = min(chirps, max(1, sectors // (rn * vn)))
        v0, r0, c0 = 0, rn * ((rsec // rn - 1) * shift // 4), (chirps - cn) * shift // 4
    return layout(bins, chirps, chans, elem, r0, rn, c0, cn, v0, vn)


def sweep_coords(cube, order):
    """Sweep order of a block; a channel-major sweep of every channel also runs over the padding
    channels of the address field, as one INCR burst would."""
    if order == 2 and cube.vn == cube.chans and cube.chans & (cube.chans - 1):
        width = 1 << (cube.chans - 1).bit_length()
        for c in range(cube.cn):
            for r in range(cube.rn):
                for v in range(width):
                    yield cube.r0 + r, cube.c0 + c, v
        return
    yield from block_sweep(cube, order)


def bursts_of(addrs, max_beats=MAX_BEATS):
    """Contiguous sector addresses merged into INCR bursts: (addr, beats)."""
    bursts = []
    for a in addrs:
        if bursts and a == bursts[-1][0] + 32 * bursts[-1][1] and bursts[-1][1] < max_beats:
            bursts[-1][1] += 1
        else:
            bursts.append([a, 1])
    return [tuple(b) for b in bursts]


def layout(bins, chirps, chans, elem, r0, rn, c0, cn, v0, vn, base_row=0):
    cube = CubeLayout(bins=bins, chirps=chirps, chans=chans, elem=elem, r0=r0, rn=rn, c0=c0, cn=cn,
                      v0=v0, vn=vn, base_row=base_row)
    if r0 + rn > cube.range_sectors or c0 + cn > chirps or v0 + vn > chans:
        raise TestFailure("block outside the cube: %s" % cube)
    return cube


def one_slot_table(ports, length=1, duration=1, first_slot=0):
    """Port ports[i] owns rotating slot (first_slot + i) mod 4 in every entry."""
    owners = [None] * 4
    for i, p in enumerate(ports):
        owners[(first_slot + i) % 4] = p
    return fixed_table(owners, length, duration)


def mode(split=16, cube=None, cpu_mask=0x00FF, acc_mask=0xFF00):
    return PartitionMode(split=split, cube=cube or CubeLayout(chans=4, vn=4), cpu_mask=cpu_mask,
                         acc_mask=acc_mask)


def cache_mode(split):
    """Scratchpad below the split, every cache way given to the CPU class."""
    return mode(split=split, cpu_mask=0xFFFF & ~((1 << split) - 1), acc_mask=0)


def rand_data(rng):
    return rng.getrandbits(256)
