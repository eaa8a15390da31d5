#!/usr/bin/env python3
"""Summarize merged Verilator line, branch and cover-point coverage per design file."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# case items and if/else-if arms are recorded as line points, but are branch arms
BRANCH_ARMS_AS_LINES = {"case", "if", "elsif", "else"}

EXCLUSION_HEAD = re.compile(r"^(?P<file>\S+?)(?:\s+\((?P<kind>\w+)\))?:\s+(?P<text>.+)$")


def span_lines(span, first):
    if not span:
        return set()
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def read_points(data_file):
    points = defaultdict(lambda: {"count": 0, "lines": set()})
    with open(data_file, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(part.split("\x02", 1) for part in key.split("\x01") if part)
            path = Path(fields["f"]).resolve()
            try:
                name = str(path.relative_to(ROOT))
            except ValueError:
                continue
            line = int(fields["l"])
            ident = (name, line, fields.get("n", ""), fields["t"], fields.get("o", ""))
            point = points[ident]
            point["count"] += int(count)
            point["lines"] |= span_lines(fields.get("S", ""), line)
    return points


def read_exclusions(path):
    entries = []
    current = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        if text[0].isspace():
            if current is None:
                sys.exit(f"{path}:{number}: reason without an entry")
            current["reason"] = (current["reason"] + " " + text.strip()).strip()
            continue
        match = EXCLUSION_HEAD.match(text)
        if not match:
            sys.exit(f"{path}:{number}: expected 'file[ (kind)]: source text'")
        current = dict(match.groupdict(), reason="", where=f"{path}:{number}")
        entries.append(current)
    for entry in entries:
        if not entry["reason"]:
            sys.exit(f"{entry['where']}: exclusion without a reason")
    return entries


def locate(entry):
    source = ROOT / entry["file"]
    if not source.is_file():
        return None, f"{entry['where']}: {entry['file']} not found"
    found = [
        number
        for number, text in enumerate(source.read_text().splitlines(), 1)
        if entry["text"].strip() in text
    ]
    if len(found) != 1:
        return None, f"{entry['where']}: text found on {len(found)} lines of {entry['file']}, needs exactly one"
    return found[0], None


def is_branch(point_type, kind):
    return point_type == "branch" or (point_type == "line" and kind in BRANCH_ARMS_AS_LINES)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data from verilator_coverage --write")
    parser.add_argument("--filelist", required=True, help="design file list (.f)")
    parser.add_argument("--skip", default="_pkg.sv", help="file name ending left out of the figures")
    parser.add_argument("--checkers", default="rtl/glg_chk.f", help="file list whose cover points are reported")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0, help="minimum line and branch percentage")
    parser.add_argument("--uncovered", help="write every uncovered line and branch arm here")
    args = parser.parse_args()

    def listed(filelist):
        return [
            entry.strip()
            for entry in (ROOT / filelist).read_text().splitlines()
            if entry.strip() and not entry.startswith(("+", "-", "#", "//"))
        ]

    design = [name for name in listed(args.filelist) if not name.endswith(args.skip)]
    checkers = set(listed(args.checkers))
    points = read_points(args.data)
    failures = []

    excluded = {}
    for entry in read_exclusions(ROOT / args.exclusions):
        line, problem = locate(entry)
        if problem:
            failures.append(problem)
            continue
        matched = [
            ident
            for ident in points
            if ident[0] == entry["file"] and ident[1] == line and (not entry["kind"] or ident[4] == entry["kind"])
        ]
        if not matched:
            failures.append(f"{entry['where']}: no coverage point on {entry['file']}:{line}")
        for ident in matched:
            excluded[ident] = entry
            if points[ident]["count"]:
                failures.append(f"{entry['where']}: excluded point {ident[0]}:{ident[1]} {ident[4]} was hit")
    for ident in excluded:
        del points[ident]

    by_file = defaultdict(list)
    for ident, point in points.items():
        by_file[ident[0]].append((ident, point))

    rows = []
    uncovered = []
    totals = [0, 0, 0, 0]
    for name in design:
        line_counts = {}
        branches_hit = branches = 0
        for ident, point in by_file.get(name, []):
            _, line, _, point_type, kind = ident
            if point_type not in ("line", "branch"):
                continue
            for covered_line in point["lines"] or ({line} if point_type == "line" else set()):
                line_counts[covered_line] = max(line_counts.get(covered_line, 0), point["count"])
            if is_branch(point_type, kind):
                branches += 1
                branches_hit += point["count"] > 0
                if not point["count"]:
                    uncovered.append(f"{name}:{line}: branch {kind}")
        if not line_counts and not branches:
            continue
        lines_hit = sum(count > 0 for count in line_counts.values())
        uncovered += [f"{name}:{line}: line" for line, count in sorted(line_counts.items()) if not count]
        rows.append((name, lines_hit, len(line_counts), branches_hit, branches))
        for index, value in enumerate((lines_hit, len(line_counts), branches_hit, branches)):
            totals[index] += value

    missing = [name for name in design if name not in by_file and (ROOT / name).is_file()]
    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    for name, lines_hit, lines, branches_hit, branches in sorted(rows):
        print(
            f"{name:34} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}%"
            f" {branches_hit:5}/{branches:<5} {percent(branches_hit, branches):5.1f}%"
        )
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(
        f"{'total':34} {totals[0]:5}/{totals[1]:<5} {line_total:5.1f}%"
        f" {totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}%"
    )
    if missing:
        print("\nno coverage points (no procedural code): " + " ".join(missing))

    print("\ncover points")
    covers = defaultdict(int)
    for ident, point in points.items():
        if ident[3] == "user" and ident[0] in checkers:
            covers[(ident[0], ident[4])] += point["count"]
    for (name, label), count in sorted(covers.items()):
        print(f"  {name:30} {label:24} {count:9}")
        if not count:
            failures.append(f"cover point {label} in {name} never hit")
    if not covers:
        failures.append("no cover points in the data")

    print(f"\n{len(excluded)} coverage points excluded")
    for ident, entry in sorted(excluded.items()):
        print(f"  {ident[0]}:{ident[1]} {ident[3]} {ident[4]}: {entry['reason']}")

    if not rows:
        failures.append("no design file has coverage data")
    if line_total < args.min:
        failures.append(f"line coverage {line_total:.1f}% is below {args.min:g}%")
    if branch_total < args.min:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.min:g}%")

    if args.uncovered:
        Path(args.uncovered).write_text("".join(item + "\n" for item in uncovered))

    for failure in failures:
        print("FAIL: " + failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
