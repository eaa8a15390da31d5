from typing import NamedTuple

from .params import QUADS

SCHED, ARB, PARITY, OWNER, XREQ, XRRSP, XWRSP = range(7)
GROUP_NAMES = ("SCHED", "ARB", "PARITY", "OWNER", "XREQ", "XRRSP", "XWRSP")
PART_GROUPS = 4
XBAR_GROUPS = 3
XBAR_STATUS_BIT = 16
COMPARED_GROUPS = (SCHED, ARB, XREQ, XRRSP, XWRSP)

# SAFETY_TEST modes
COMPARE, TEST_PARITY, TEST_OWNER = 0, 1, 2

SAFETY_STATUS = 0x0A0
SAFETY_IRQ_EN = 0x0A4
SAFETY_ALARM_EN = 0x0A8
SAFETY_FIRST = 0x0AC
SAFETY_TIME_LO = 0x0B0
SAFETY_TIME_HI = 0x0B4
SAFETY_TEST = 0x0B8
FIRST_VALID = 1 << 31

LOCKSTEP_DELAY = 2
# a self-test write whose first access cycle is w acts in w + 2
TEST_DELAY = 2
FRAME_START_GAP = 4
SLOT_INDEX_BITS = 6
PORT_BITS = 4


def status_bit(group, part=0):
    """SAFETY_STATUS bit of a group, PART [4k + g] for partition groups."""
    if group < PART_GROUPS:
        return PART_GROUPS * part + group
    return XBAR_STATUS_BIT + group - PART_GROUPS


def bit_source(bit):
    """(group, partition) of a SAFETY_STATUS bit; crossbar groups give partition 0."""
    if bit >= XBAR_STATUS_BIT:
        return PART_GROUPS + bit - XBAR_STATUS_BIT, 0
    return bit % PART_GROUPS, bit // PART_GROUPS


def implemented_bits(parts):
    return (1 << PART_GROUPS * parts) - 1 | ((1 << XBAR_GROUPS) - 1) << XBAR_STATUS_BIT


def first_word(group, part=0):
    return group | part << 8 | FIRST_VALID


def test_word(mode, group=0, part=0, quad=0, index=0):
    return mode | group << 4 | part << 8 | quad << 12 | index << 16


def parity(value):
    return bin(value).count("1") & 1


def slot_check(word, index):
    """Check bit of a slot table entry given as its SLOT register word: the XOR of the four valid
    bits, the four owner fields and the 6-bit entry number."""
    bits = 0
    for v in range(QUADS):
        bits ^= parity(word >> 8 * v & (1 << PORT_BITS) - 1) ^ (word >> 8 * v + 7 & 1)
    return bits ^ parity(index & (1 << SLOT_INDEX_BITS) - 1)


def slot_entry_ok(word, check, index):
    return check == slot_check(word, index)


def detect_cycle(fault_cycle, copy=False):
    """Cycle x of the compare that sees a wrong value of a compared state flop or output. The
    copy runs LOCKSTEP_DELAY cycles behind, so its value of cycle e meets the main copy's value
    of cycle e - 2 in cycle e."""
    return fault_cycle if copy else fault_cycle + LOCKSTEP_DELAY


def self_test_cycle(write_cycle):
    """x of a COMPARE or PARITY self-test, and the first cycle an armed OWNER test can act in."""
    return write_cycle + TEST_DELAY


class Timeline(NamedTuple):
    detect: int
    group_output: int
    status: int
    time_cycle: int
    irq: int
    alarm: int


def timeline(x):
    """Cycles of one error detected in cycle x. time_cycle is the cycle whose time_now the
    first-error record holds."""
    return Timeline(x, x + 2, x + 3, x + 1, x + 4, x + 4)


def compares(rst_n, cycle):
    """Whether a comparator compares in cycle, given rst_n by cycle (a callable or a sequence)."""
    level = rst_n if callable(rst_n) else (lambda c: rst_n[c] if 0 <= c < len(rst_n) else 0)
    return all(level(c) for c in range(cycle - 2, cycle + 1))


def frame_starts_legal(cycles):
    """frame_start pulses at the block input must be at least FRAME_START_GAP cycles apart."""
    cycles = sorted(cycles)
    return all(b - a >= FRAME_START_GAP for a, b in zip(cycles, cycles[1:]))


def summary_load_cycles(frame_cycle):
    """Cycles in which the main copy and the copy load their table summary, and check every
    entry of the active table, for a frame start at the block input in frame_cycle."""
    return frame_cycle + 2, frame_cycle + 2 + LOCKSTEP_DELAY


def compare_test_report(group, part, index, width):
    """SAFETY_STATUS bits a COMPARE self-test reports: none for an index beyond the vector."""
    if group not in COMPARED_GROUPS or not 0 <= index < width:
        return 0
    return 1 << status_bit(group, part)


class SafetyRegs:
    """SAFETY_STATUS, the enables, the first-error record, irq_error's safety cause and
    safety_alarm, one step per cycle. After step(c) every field holds its value of cycle c + 1."""

    def __init__(self, parts):
        self.parts = parts
        self.implemented = implemented_bits(parts)
        self.reset()

    def reset(self):
        self.status = 0
        self.irq_en = 0
        self.alarm_en = self.implemented
        self.first = 0
        self.time = 0
        self.alarm = 0
        self.irq = 0

    def step(self, reports=0, time=0, clear=0, irq_en=None, alarm_en=None):
        """reports: status bits of the groups reporting to the registers in this cycle (their
        group outputs, high in x + 2); time: time_now of the cycle before; clear, irq_en and
        alarm_en: a write whose first access cycle is this one."""
        self.alarm = int(self.status & self.alarm_en != 0)
        self.irq = int(self.status & self.irq_en != 0)
        reports &= self.implemented
        kept = self.status & ~clear
        if kept == 0 and reports:
            group, part = bit_source((reports & -reports).bit_length() - 1)
            self.first = first_word(group, part)
            self.time = time
        self.status = kept | reports
        if irq_en is not None:
            self.irq_en = irq_en & self.implemented
        if alarm_en is not None:
            self.alarm_en = alarm_en & self.implemented

    def read(self, offset):
        values = {
            SAFETY_STATUS: self.status,
            SAFETY_IRQ_EN: self.irq_en,
            SAFETY_ALARM_EN: self.alarm_en,
            SAFETY_FIRST: self.first,
            SAFETY_TIME_LO: self.time & 0xFFFF_FFFF,
            SAFETY_TIME_HI: self.time >> 32,
            SAFETY_TEST: 0,
        }
        return values[offset]
