#!/usr/bin/env python3
"""Worst and mean data-bus utilization, and placements below 85%, of each timing set over the logs
of tiled stream tests."""
import re
import sys

from test_tiled_streams import LIMIT_9, LOW_LIMIT_PLACEMENTS, TARGET

LINE = re.compile(r"make -C dv/top, (\w+): placement \d+, set ([AB]),.* data-bus utilization ([\d.]+)%")
EXPECTED = {"tiled_streams_limit_9": len(LIMIT_9)}


def main(paths):
    shares = {"A": [], "B": []}
    for path in paths:
        try:
            text = open(path).read()
        except OSError as exc:
            sys.exit("%s: %s" % (path, exc))
        found = [(m.group(2), float(m.group(3))) for m in LINE.finditer(text)]
        name = path.rsplit("/", 1)[-1][:-len(".log")]
        if len(found) != EXPECTED.get(name, LOW_LIMIT_PLACEMENTS):
            sys.exit("%s: %d placements logged" % (path, len(found)))
        for timing_set, share in found:
            shares[timing_set].append(share)
    for timing_set, values in shares.items():
        if not values:
            sys.exit("no placement in set %s" % timing_set)
        below = sum(v < 100 * TARGET for v in values)
        print("set %s: %d placements, worst %.1f%%, mean %.1f%%, %d below %.0f%%"
              % (timing_set, len(values), min(values), sum(values) / len(values), below, 100 * TARGET))


if __name__ == "__main__":
    main(sys.argv[1:])
