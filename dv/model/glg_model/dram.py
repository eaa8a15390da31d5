def _fold(row):
    folded = 0
    while row:
        folded ^= row & 0xF
        row >>= 4
    return folded


def _swap_halves(nibble):
    return (nibble & 3) << 2 | nibble >> 2


def dram_pins(dsec):
    """(row, bank, column) of a channel-local sector: the bank is the tile field XORed with
    every row bit, halves swapped so that the low half selects the bank group."""
    row = dsec >> 10
    return row, _swap_halves((dsec >> 6 & 0xF) ^ _fold(row)), dsec & 0x3F


def dram_sector(row, bank, col):
    """Channel-local sector of a column command to an open row."""
    return row << 10 | (_swap_halves(bank) ^ _fold(row)) << 6 | col
