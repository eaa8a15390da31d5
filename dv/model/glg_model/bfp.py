"""Block-floating-point codec of compressed DRAM cubes, bit-exact to the specification."""

SECTOR_BYTES = 32
HALF_BYTES = 16


class Format:
    """Component and field widths of one element size."""

    def __init__(self, elem8):
        self.elem8 = bool(elem8)
        self.width = 32 if elem8 else 16
        self.count = SECTOR_BYTES * 8 // self.width
        self.mantissa = 15 if elem8 else 7
        self.exp_bits = 5 if elem8 else 4
        self.emax = self.width - self.mantissa


def fmt(elem8):
    return Format(elem8)


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def components(block, elem8):
    """Signed components of a 32-byte block, lowest address first."""
    f = fmt(elem8)
    size = f.width // 8
    return [int.from_bytes(block[size * j:size * (j + 1)], "little", signed=True) for j in range(f.count)]


def from_components(values, elem8):
    f = fmt(elem8)
    size = f.width // 8
    out = bytearray()
    for x in values:
        out += (x & ((1 << f.width) - 1)).to_bytes(size, "little")
    return bytes(out)


def from_elements(elements, elem8):
    """A 32-byte block of complex elements given as (I, Q) pairs, eight of 4 bytes or
    four of 8 bytes."""
    return from_components([x for element in elements for x in element], elem8)


def to_beat(block):
    """A 32-byte block as the 256-bit data of one beat."""
    return int.from_bytes(block, "little")


def from_beat(data):
    return data.to_bytes(SECTOR_BYTES, "little")


def roundtrip(block, elem8):
    """The block a compressed cube returns after block was written."""
    return decode(encode(block, elem8), elem8)


def signed_width(x):
    """Smallest two's complement width that holds x (1 for 0 and -1)."""
    if x < 0:
        x = ~x
    return x.bit_length() + 1


def exponent(values, elem8):
    f = fmt(elem8)
    w = max(signed_width(x) for x in values)
    return max(0, w - f.mantissa)


def mantissa(x, e, elem8):
    """Rounded mantissa of component x at exponent e, and whether it saturated."""
    f = fmt(elem8)
    if e == 0:
        return x, False
    m = (x >> e) + (x >> (e - 1) & 1)
    top = (1 << (f.mantissa - 1)) - 1
    if m > top:
        return top, True
    return m, False


def encode(block, elem8):
    """The 16-byte half holding the compressed block."""
    f = fmt(elem8)
    values = components(block, elem8)
    e = exponent(values, elem8)
    bits = e
    for j, x in enumerate(values):
        m, _ = mantissa(x, e, elem8)
        bits |= (m & ((1 << f.mantissa) - 1)) << (f.exp_bits + f.mantissa * j)
    return bits.to_bytes(HALF_BYTES, "little")


def decode(half, elem8):
    """The 32-byte block a half decodes to; an exponent field above emax reads as emax."""
    f = fmt(elem8)
    bits = int.from_bytes(half, "little")
    e = min(bits & ((1 << f.exp_bits) - 1), f.emax)
    values = []
    for j in range(f.count):
        m = _signed(bits >> (f.exp_bits + f.mantissa * j), f.mantissa)
        values.append(_signed(m << e, f.width))
    return from_components(values, elem8)


def error_bounds(block, elem8):
    """Largest error the specification allows for each component of a block once decoded."""
    values = components(block, elem8)
    e = exponent(values, elem8)
    bounds = []
    for x in values:
        _, saturated = mantissa(x, e, elem8)
        if e == 0:
            bounds.append(0)
        else:
            bounds.append(1 << e if saturated else 1 << (e - 1))
    return bounds
