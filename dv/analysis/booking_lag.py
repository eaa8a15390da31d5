#!/usr/bin/env python3
"""Worst reserved booking lag of four-port cube sweeps over every layout.

Every port owns one rotating slot of one partition and sweeps its own block
of the SRAM cube at one sector a cycle. The lag of a sector is its booked bank
cycle minus the first cycle of its window (booking cycle + 3). The check fails
when any lag reaches the window (9 cycles).
"""

import argparse
import os
import sys
from multiprocessing import Pool

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from glg_model.cube import DEFAULT_SKEW, ORDERS, SKEWS  # noqa: E402
from glg_model.params import QUADS, RSV_BOOK_MAX, RSV_BOOK_MIN, RSV_WINDOW  # noqa: E402
from glg_model.slots import ReservedBooker, SlotSchedule, SlotTable  # noqa: E402

SCRATCH_SECTORS = 16 * 1024 * 4
RN_VALUES = (4, 8, 16, 32, 64, 128, 256)
CN_MAX = 512
VN_MAX = 256

# skews whose terms use only the low two coordinate bits repeat every 4 steps
SKEW_PERIOD = {"spec": 4, "plain": 4, "vswap": 4, "cvswap": 4, "vfold": 16}


def coords(order, i1, i2, i3):
    """Loop indices (inner, middle, outer) to block coordinates (r, c, v)."""
    if order == 0:
        return i1, i3, i2
    if order == 1:
        return i2, i1, i3
    return i2, i3, i1


def extents(order, rn, cn, vn):
    return ((rn, vn, cn), (cn, rn, vn), (vn, rn, cn))[order]


def sweep_fixed_slot(order, n1, n2, n3, phase, skew):
    """Worst lag of one sweep on a fixed rotating slot (D = 1 or one owner).

    The port's grant in bank cycle b is quadrant (phase + b) mod 4. The loop
    skips whole groups of middle or outer iterations once the booking state
    repeats at the same position of the skew period, which is exact because the
    quadrant sequence of such a group is the same.
    """
    quad_of = SKEWS[skew]
    period = SKEW_PERIOD[skew]
    cache = {}

    def inner(j2, j3):
        key = (j2 % period, j3 % period)
        seq = cache.get(key)
        if seq is None:
            seq = []
            for i1 in range(n1):
                r, c, v = coords(order, i1, key[0], key[1])
                # rn is a multiple of four, so n[1:0] is r'[1:0]
                seq.append(quad_of(r & 3, r, c, v))
            cache[key] = seq
        return seq

    last = [-(1 << 30)] * QUADS
    s = 0
    worst = 0
    outer_states = []
    i3 = 0
    while i3 < n3:
        state = tuple(max(x - s, 2) for x in last)
        outer_states.append(state)
        if i3 >= period and outer_states[i3 - period] == state:
            skip = (n3 - i3) // period * period
            if skip:
                shift = skip * n1 * n2
                s += shift
                last = [x + shift for x in last]
                i3 += skip
                outer_states.extend([None] * skip)
                continue
        middle_states = []
        i2 = 0
        while i2 < n2:
            state = tuple(max(x - s, 2) for x in last)
            middle_states.append(state)
            if i2 >= period and middle_states[i2 - period] == state:
                skip = (n2 - i2) // period * period
                if skip:
                    shift = skip * n1
                    s += shift
                    last = [x + shift for x in last]
                    i2 += skip
                    middle_states.extend([None] * skip)
                    continue
            for q in inner(i2, i3):
                first = s + RSV_BOOK_MIN
                x = last[q] + 1
                if x < first:
                    x = first
                b = x + ((q - phase - x) & 3)
                last[q] = b
                if b - first > worst:
                    worst = b - first
                s += 1
            i2 += 1
        i3 += 1
    return worst


def block_job(args):
    order, n1, n2, n3, skew = args
    return args, max(sweep_fixed_slot(order, n1, n2, n3, ph, skew) for ph in range(QUADS))


def exhaustive_jobs(skew):
    """Every block (RN, CN, VN) that fits the full scratchpad.

    The outer axis runs to the largest extent that fits, and a shorter block
    along the outer axis is a prefix of that sweep, so it is covered.
    """
    jobs = []
    for order in range(3):
        for rn in RN_VALUES:
            if order == 0:
                for vn in range(1, VN_MAX + 1):
                    cn = min(CN_MAX, SCRATCH_SECTORS // (rn * vn))
                    if cn:
                        jobs.append((order, rn, vn, cn, skew))
            elif order == 1:
                for cn in range(1, CN_MAX + 1):
                    vn = min(VN_MAX, SCRATCH_SECTORS // (rn * cn))
                    if vn:
                        jobs.append((order, cn, rn, vn, skew))
            else:
                for vn in range(1, VN_MAX + 1):
                    cn = min(CN_MAX, SCRATCH_SECTORS // (rn * vn))
                    if cn:
                        jobs.append((order, vn, rn, cn, skew))
    return jobs


def block_of(order, n1, n2, n3):
    """(RN, CN, VN) of a job."""
    if order == 0:
        return n1, n3, n2
    if order == 1:
        return n2, n1, n3
    return n2, n3, n1


def whole_cube_jobs(skew):
    """Every layout whose whole cube fits the scratchpad."""
    jobs = set()
    for bins in (128, 256, 512, 1024):
        for elem in (4, 8):
            rn = bins * elem // 32
            for chirps in (64, 128, 256, 512):
                for vn in range(1, VN_MAX + 1):
                    if rn * chirps * vn > SCRATCH_SECTORS:
                        continue
                    for order in range(3):
                        n1, n2, n3 = extents(order, rn, chirps, vn)
                        jobs.add((order, n1, n2, n3, skew))
    return sorted(jobs)


def layout_class(order, cn, vn):
    """Residue mod 4 of the axis that is neither range nor outermost."""
    if order == 1:
        return "CN mod 4 = %d" % (cn % 4)
    return "VN mod 4 = %d" % (vn % 4)


def run_fixed(skew, pool):
    rows = {}
    worst_case = {}
    for args, lag in pool.imap(block_job, exhaustive_jobs(skew), chunksize=8):
        order, n1, n2, n3, _ = args
        rn, cn, vn = block_of(order, n1, n2, n3)
        key = (order, layout_class(order, cn, vn))
        if lag > rows.get(key, -1):
            rows[key] = lag
            worst_case[key] = (rn, cn, vn)
    whole = {}
    for args, lag in pool.imap(block_job, whole_cube_jobs(skew), chunksize=8):
        order = args[0]
        if lag > whole.get(order, (-1,))[0]:
            whole[order] = (lag, block_of(*args[:4]))
    return rows, worst_case, whole


def sweep_generic(order, rn, cn, vn, skew, table, port, pulses, start, length):
    """Worst lag of one sweep through the booking model of the reference model.

    A sector with no grant at all returns a lag far past the window.
    """
    sched = SlotSchedule(table)
    for t in pulses:
        sched.pulse(t)
    booker = ReservedBooker(port, [sched])
    n1, n2, n3 = extents(order, rn, cn, vn)
    quad_of = SKEWS[skew]
    worst = 0
    k = 0
    for i3 in range(n3):
        for i2 in range(n2):
            for i1 in range(n1):
                if k == length:
                    return worst
                r, c, v = coords(order, i1, i2, i3)
                booking = booker.book(start + k, 0, quad_of(r & 3, r, c, v))
                if booking.nogrant:
                    return RSV_WINDOW + 1000
                worst = max(worst, booking.lag)
                k += 1
                if k % 256 == 0:
                    booker.forget_before(start + k)
    return worst


def sweep_scheduled(order, rn, cn, vn, skew, table, port, pulses, start, length):
    """Same as sweep_generic for a port with one rotating slot, but faster.

    The grants come from the model's slot schedule. With one slot the port has
    one grant per bank cycle, so each quadrant's bookings are first come first
    served and the next free grant is found by a table lookup.
    """
    sched = SlotSchedule(table)
    for t in pulses:
        sched.pulse(t)
    horizon = start + length + RSV_BOOK_MAX + 8 * QUADS * table.period + 8
    grant = [None] * horizon
    for b in range(horizon):
        owners = sched.owners(b)
        for q in range(QUADS):
            if owners[q] == port:
                grant[b] = q
    next_grant = [[horizon] * (horizon + 1) for _ in range(QUADS)]
    for q in range(QUADS):
        row = next_grant[q]
        for b in range(horizon - 1, -1, -1):
            row[b] = b if grant[b] == q else row[b + 1]
    n1, n2, n3 = extents(order, rn, cn, vn)
    quad_of = SKEWS[skew]
    last = [-1] * QUADS
    worst = 0
    s = start
    for i3 in range(n3):
        for i2 in range(n2):
            for i1 in range(n1):
                if s == start + length:
                    return worst
                r, c, v = coords(order, i1, i2, i3)
                q = quad_of(r & 3, r, c, v)
                first = s + RSV_BOOK_MIN
                b = next_grant[q][max(first, last[q] + 1)]
                if b >= horizon:
                    return RSV_WINDOW + 1000
                last[q] = b
                worst = max(worst, b - first)
                s += 1
    return worst


def rotating_job(args):
    order, rn, cn, vn, skew, duration, spacing, first, length = args
    table = SlotTable.rotating(list(range(QUADS)), QUADS, duration)
    pulses = list(range(64 + first, 64 + length + 64, spacing)) if spacing else []
    worst = 0
    for port in range(QUADS):
        lag = sweep_scheduled(order, rn, cn, vn, skew, table, port, pulses, 64, length)
        worst = max(worst, lag)
    return args, worst


def rotating_jobs(skew, length):
    blocks = set()
    for vn in (1, 2, 3, 5, 7, 12, 192, 256):
        for rn in (4, 16):
            blocks.add((rn, min(CN_MAX, SCRATCH_SECTORS // (rn * vn)), vn))
    for cn in (2, 3, 5, 7, 64):
        blocks.add((16, cn, 64))
    jobs = []
    for rn, cn, vn in sorted(blocks):
        for order in range(3):
            for duration in (2, 4, 5, 8, 64):
                for spacing in (0, 97, 98, 99, 100):
                    for first in range(4) if spacing else (0,):
                        jobs.append((order, rn, cn, vn, skew, duration, spacing, first, length))
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--skew", default=DEFAULT_SKEW, choices=sorted(SKEWS))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--rotating-length", type=int, default=1200)
    parser.add_argument(
        "--rotating",
        action="store_true",
        help="also report tables whose entries rotate the owners (not part of the check)",
    )
    opts = parser.parse_args()

    print("window: bank cycles %d to %d after booking (W = %d)" % (RSV_BOOK_MIN, RSV_BOOK_MAX, RSV_WINDOW))
    print("skew: %s" % opts.skew)
    failed = False
    with Pool(opts.jobs) as pool:
        rows, worst_case, whole = run_fixed(opts.skew, pool)
        print()
        print("fixed rotating slot (D = 1), every block RN x CN x VN <= %d sectors" % SCRATCH_SECTORS)
        print("%-8s %-14s %5s  %s" % ("order", "class", "lag", "worst block (RN, CN, VN)"))
        for order in range(3):
            for residue in range(4):
                cls = layout_class(order, residue, residue)
                lag = rows[(order, cls)]
                failed |= lag >= RSV_WINDOW
                print("%-8s %-14s %5d  %s" % (ORDERS[order], cls, lag, worst_case[(order, cls)]))
        print()
        print("whole cube in the scratchpad (every B, C, V, E that fits)")
        for order in range(3):
            lag, block = whole[order]
            failed |= lag >= RSV_WINDOW
            print("%-8s %5d  %s" % (ORDERS[order], lag, block))

        if opts.rotating:
            table_rows = {}
            for args, lag in pool.imap(
                rotating_job, rotating_jobs(opts.skew, opts.rotating_length), chunksize=4
            ):
                order, rn, cn, vn, _, duration, spacing, first, _ = args
                key = (ORDERS[order], duration, spacing % 4 if spacing else "none")
                if lag > table_rows.get(key, (-1,))[0]:
                    table_rows[key] = (lag, (rn, cn, vn, spacing, first))
            print()
            print("rotating owners (L = 4, entry e gives port i slot (i + e) mod 4), first %d sectors" % opts.rotating_length)
            print("%-8s %4s %8s %5s  %s" % ("order", "D", "chirp%4", "lag", "worst (RN, CN, VN, spacing, first)"))
            for key in sorted(table_rows, key=str):
                lag, case = table_rows[key]
                print("%-8s %4d %8s %5d  %s" % (key[0], key[1], key[2], lag, case))

    print()
    print("FAIL: a lag reaches the window" if failed else "PASS: every lag is below the window")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
