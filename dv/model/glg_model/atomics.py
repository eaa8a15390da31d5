AMO_NONE, AMO_ADD, AMO_SMIN, AMO_SMAX, AMO_UMIN, AMO_UMAX, AMO_SWAP, AMO_CAS = range(8)
AMO_NAMES = {1: "add", 2: "smin", 3: "smax", 4: "umin", 5: "umax", 6: "swap", 7: "cas"}


def _signed(x, bits):
    return x - (1 << bits) if x >> (bits - 1) else x


def amo_compute(op, nbytes, old, operand, swap_value=0):
    """New memory value of an atomic; old and operands are unsigned."""
    bits = 8 * nbytes
    mask = (1 << bits) - 1
    if op == AMO_ADD:
        return (old + operand) & mask
    if op == AMO_SMIN:
        return old if _signed(old, bits) <= _signed(operand, bits) else operand
    if op == AMO_SMAX:
        return old if _signed(old, bits) >= _signed(operand, bits) else operand
    if op == AMO_UMIN:
        return min(old, operand)
    if op == AMO_UMAX:
        return max(old, operand)
    if op == AMO_SWAP:
        return operand
    if op == AMO_CAS:
        return swap_value if old == operand else old
    raise ValueError("not an atomic opcode: %d" % op)


def amo_malformed(op, length, size, addr):
    if not 1 <= op <= 7:
        return True
    if length != 0 or size not in (2, 3):
        return True
    return addr % (1 << size) != 0
