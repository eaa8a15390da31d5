from .atomics import AMO_NONE, amo_compute
from .params import SCRATCH_BASE, SCRATCH_WINDOW, SECTOR_BYTES

GRANULES = SECTOR_BYTES // 4
AMO_OPS = list(range(1, 8))


def operand_granules(strb, dword):
    """Granule mask of an atomic operand, placed at the lowest strobe as the bank does."""
    offset = (strb & -strb).bit_length() - 1 if strb else 0
    if dword:
        return (0x3 << (2 * (offset >> 3))) & 0xFF
    return 1 << (offset >> 2)


def reserved_after_atomic(write, operand, rsv_bank, rsv_gmask):
    """Whether a reserved write to an atomic's row takes effect after the atomic.

    The atomic writes on bank cycle write and operates on its operand as it stands
    after bank cycle write - 2. A reserved write on write - 1 that covers an operand
    granule is ordered after the atomic and keeps its data. Reserved writes on
    earlier cycles are merged into the held row first.
    """
    return rsv_bank == write - 1 and rsv_gmask & operand != 0


class Granule:
    __slots__ = ("value", "poisoned", "flips", "pcode")

    def __init__(self, value=0):
        self.value = value
        self.poisoned = False
        self.flips = 0
        self.pcode = False

    def state(self):
        """Decode outcome of the stored word: (data, poisoned, single, fresh double)."""
        if self.pcode and self.flips == 0:
            return 0, True, False, False
        if self.flips >= 2:
            return 0, True, False, True
        if self.flips == 1:
            return self.value, False, True, False
        return self.value, False, False, False

    def rewrite(self):
        # scrub or rmw fix: corrected data, or the poison code for a fresh double
        if self.flips >= 2:
            self.value = 0
            self.poisoned = True
            self.pcode = True
        self.flips = 0


class ArrayModel:
    """Scratchpad array of one partition by quadrant, row and granule, with the
    ECC state of every granule (bit flips injected since its last write, and
    whether it holds the poison code)."""

    def __init__(self, quads, rows, part):
        self.quads = quads
        self.rows = rows
        self.part = part
        self.reset()

    def reset(self):
        self.mem = [[[Granule() for _ in range(GRANULES)] for _ in range(self.rows)]
                    for _ in range(self.quads)]

    def address(self, quad, row, granule):
        sector = (row << 2) | (quad ^ (row & 3))
        return (SCRATCH_BASE + self.part * SCRATCH_WINDOW + sector * SECTOR_BYTES
                + 4 * granule)

    def read(self, quad, row):
        """Returns data, poison and the ecc event (single, double, address) or None."""
        data = 0
        poison = False
        single = double = False
        first = None
        for g, gran in enumerate(self.mem[quad][row]):
            value, poisoned, s, d = gran.state()
            data |= value << (32 * g)
            poison |= poisoned
            if (s or d) and first is None:
                first = g
            single |= s
            double |= d
        event = (single, double, self.address(quad, row, first)) if first is not None else None
        return data, poison, event

    def write_granules(self, quad, row, gmask, data):
        for g in range(GRANULES):
            if gmask >> g & 1:
                self.mem[quad][row][g] = Granule((data >> (32 * g)) & 0xFFFFFFFF)

    def write_full(self, quad, row, strb, data):
        gmask = sum(1 << g for g in range(GRANULES) if (strb >> (4 * g)) & 0xF == 0xF)
        self.write_granules(quad, row, gmask, data)

    def rmw(self, quad, row, amo, dword, strb, data):
        """Performs a partial write, atomic or scrub. Returns (err, old)."""
        grans = self.mem[quad][row]
        err = False
        old = 0
        if amo == AMO_NONE:
            touched = [(strb >> (4 * g)) & 0xF != 0 for g in range(GRANULES)]
            full = [(strb >> (4 * g)) & 0xF == 0xF for g in range(GRANULES)]
            err = any(touched[g] and not full[g] and grans[g].state()[1] for g in range(GRANULES))
            modify = [t and not err for t in touched]
            if not err:
                for g in range(GRANULES):
                    if not touched[g]:
                        continue
                    value = grans[g].state()[0]
                    for b in range(4):
                        if strb >> (4 * g + b) & 1:
                            byte = (data >> (8 * (4 * g + b))) & 0xFF
                            value = (value & ~(0xFF << (8 * b))) | (byte << (8 * b))
                    grans[g] = Granule(value)
        else:
            size = 8 if dword else 4
            offset = (strb & -strb).bit_length() - 1 if strb else 0
            malformed = (amo not in AMO_OPS or strb == 0 or offset % size != 0
                         or strb != ((1 << size) - 1) << offset)
            first = offset // 4
            operand_grans = list(range(first, first + size // 4)) if not malformed else []
            err = malformed or any(grans[g].state()[1] for g in operand_grans)
            modify = [g in operand_grans and not err for g in range(GRANULES)]
            if not err:
                bits = 8 * size
                mask = (1 << bits) - 1
                current = 0
                for i, g in enumerate(operand_grans):
                    current |= grans[g].state()[0] << (32 * i)
                operand = (data >> (8 * offset)) & mask
                swap = (data >> (8 * ((offset + 16) % 32))) & mask
                result = amo_compute(amo, size, current, operand, swap)
                old = current
                for i, g in enumerate(operand_grans):
                    grans[g] = Granule((result >> (32 * i)) & 0xFFFFFFFF)
        for g in range(GRANULES):
            if not modify[g]:
                grans[g].rewrite()
        return err, old
