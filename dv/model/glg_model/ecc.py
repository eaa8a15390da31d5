# data bits of each check bit of the (39,32) hsiao code
CHECK_ROWS = [
    list(range(0, 14)),
    [0, 1, 2, 3] + list(range(14, 24)),
    [0, 4, 5, 6, 7, 14, 15, 16, 17] + list(range(24, 29)),
    [1, 4, 8, 9, 10, 14, 18, 19, 20, 24, 25, 29, 30, 31],
    [5, 8, 11, 12, 15, 18, 21, 22, 24, 26, 27, 29, 30],
    [2, 6, 9, 11, 13, 16, 19, 21, 23, 26, 28, 29, 31],
    [3, 7, 10, 12, 13, 17, 20, 22, 23, 25, 27, 28, 30, 31],
]
CHECK_MASKS = [sum(1 << bit for bit in row) for row in CHECK_ROWS]
CHECK_BITS = len(CHECK_ROWS)
DATA_BITS = 32
POISON_CHECK = (1 << CHECK_BITS) - 1

# decode outcomes
CLEAN, CORRECTED, UNCORRECTABLE = "clean", "corrected", "uncorrectable"


def ecc_check(data):
    return sum((bin(data & mask).count("1") & 1) << r for r, mask in enumerate(CHECK_MASKS))


def codeword(data, poison=False):
    """39-bit codeword, data in bits 31:0; poison is zero data with every check bit set."""
    if poison:
        return POISON_CHECK << DATA_BITS
    return (ecc_check(data) << DATA_BITS) | data


def data_column(bit):
    return sum(1 << r for r, mask in enumerate(CHECK_MASKS) if mask >> bit & 1)


def decode(word):
    """(data, outcome) of a stored codeword; uncorrectable data reads as zero."""
    data = word & ((1 << DATA_BITS) - 1)
    syndrome = ecc_check(data) ^ (word >> DATA_BITS)
    if syndrome == 0:
        return data, CLEAN
    for bit in range(DATA_BITS):
        if data_column(bit) == syndrome:
            return data ^ (1 << bit), CORRECTED
    if bin(syndrome).count("1") == 1:
        return data, CORRECTED
    return 0, UNCORRECTABLE
