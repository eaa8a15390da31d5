#!/usr/bin/env python3

import argparse
import json
import os
import re
import sys

UNITS = [
    "glg_regs", "glg_xbar", "glg_axi_port", "glg_port_be", "glg_port_rsv",
    "glg_cube_map", "glg_partition", "glg_slot_sched", "glg_be_arb", "glg_bank",
    "glg_cache", "glg_tag", "glg_mshr", "glg_aou", "glg_dram_sched",
]


def read_hierarchy(rtlil):
    paths = {}
    names = []
    with open(rtlil) as f:
        for line in f:
            m = re.match(r"module \\(\S+)", line)
            if m:
                names.append(m.group(1))
    tops = [n for n in names if "$" not in n and n.startswith("glg_")]
    tops = [t for t in tops if any(n.split("$", 1)[1].startswith(t + ".")
                                   for n in names if "$" in n)] or tops
    if len(tops) != 1:
        sys.exit(f"cannot tell the top module from {tops}")
    top = tops[0]
    for name in names:
        if "$" in name:
            module, path = name.split("$", 1)
            if path.startswith(top + "."):
                paths[path[len(top) + 1:]] = module
    return top, paths


def owner(path, paths, top):
    """The unit that owns an instance path: its nearest enclosing unit instance."""
    parts = path.split(".")
    for i in range(len(parts), 0, -1):
        prefix = ".".join(parts[:i])
        if paths.get(prefix) in UNITS:
            return paths[prefix]
    return top


def tcl_regex(prefixes):
    if not prefixes:
        return "^$"
    return "^(" + "|".join(re.escape(p) for p in sorted(prefixes)) + r")\."


def write_units(args):
    top, paths = read_hierarchy(args.rtlil)
    owners = {p: owner(p, paths, top) for p in paths}
    with open(args.out, "w") as out:
        out.write(f"set top {top}\n")
        out.write("set units {\n")
        for unit in [u for u in UNITS if u in owners.values()] + [top]:
            if unit == top:
                roots = None
                include = "."
            else:
                roots = {p for p in paths if paths[p] == unit}
                include = tcl_regex(roots)
            others = set()
            for p, o in owners.items():
                if o == unit:
                    continue
                if roots is None or any(p.startswith(r + ".") for r in roots):
                    if not any(p.startswith(q + ".") for q in others):
                        others.add(p)
            others = {p for p in others if not any(p.startswith(q + ".") for q in others)}
            out.write("  {%s {%s} {%s}}\n" % (unit, include, tcl_regex(others)))
        out.write("}\n")


def load_checks(path):
    with open(path) as f:
        text = f.read().strip()
    if not text:
        return []
    return json.loads(text)["checks"]


def write_report(args):
    top, paths = read_hierarchy(args.rtlil)
    rows = []
    sections = []
    for unit in [top] + UNITS:
        path = os.path.join(args.dir, f"paths_{unit}.json")
        if not os.path.exists(path):
            continue
        checks = load_checks(path)
        if not checks:
            rows.append((unit, None, 0))
            continue
        failing = 0
        groups = {}
        count_file = os.path.join(args.dir, f"failing_{unit}.txt")
        if os.path.exists(count_file):
            count_lines = open(count_file).read().splitlines()
            failing = int(count_lines[0].split()[0])
            for line in count_lines[1:]:
                slack, start, end = line.split()
                shape = tuple(re.sub(r"\[\d+\]", "[]", p) for p in (start, end))
                worst, count = groups.get(shape, (0.0, 0))
                groups[shape] = (min(worst, float(slack)), count + 1)
            if len(count_lines) - 1 != failing:
                sys.exit(f"{count_file}: {failing} failing endpoints but {len(count_lines) - 1} listed")
        worst = min(c["slack"] for c in checks) * 1e12
        rows.append((unit, worst, failing))
        lines = [f"== {unit}"]
        if groups:
            lines.append("failing endpoints by start and end (worst slack ps, endpoints):")
            for (start, end), (worst, count) in sorted(groups.items(), key=lambda g: g[1][0]):
                lines.append(f"  {worst:8.1f} {count:5d}  {start} -> {end}")
        seen = set()
        for check in sorted(checks, key=lambda c: c["slack"]):
            shape = tuple(re.sub(r"\[\d+\]", "[]", check[k]) for k in ("startpoint", "endpoint"))
            if shape in seen or len(seen) == args.per_unit:
                continue
            seen.add(shape)
            points = check.get("source_path", [])
            cells = {p["instance"] for p in points if p.get("instance")}
            start = check["startpoint"]
            end = check["endpoint"]
            start_unit = owner(re.sub(r"\$.*$", "", start.replace("/", ".")), paths, top)
            lines.append(f"slack {check['slack'] * 1e12:.1f} ps, {len(cells)} cells")
            lines.append(f"  from {start} ({start_unit})")
            lines.append(f"  to   {end}")
            for p in points:
                if p.get("pin", "").endswith(("/Y", "/QN", "/Q", "/CON", "/SN")) or not p.get("instance"):
                    net = p.get("net", p.get("pin", ""))
                    lines.append(f"    {p['arrival'] * 1e12:8.1f}  {p.get('cell', ''):24} {net}")
        sections.append("\n".join(lines))
    if not rows:
        sys.exit("no per-unit path reports in " + args.dir)

    with open(args.out, "w") as out:
        out.write(f"Worst setup paths of {top} by unit, slow corner (WC), "
                  f"clock period 2500 ps, before placement.\n\n")
        out.write(f"{'unit':16} {'worst slack ps':>15} {'failing endpoints':>18}\n")
        for unit, worst, failing in sorted(rows, key=lambda r: (r[1] is None, r[1] or 0)):
            text = "no timed path" if worst is None else f"{worst:.1f}"
            out.write(f"{unit:16} {text:>15} {failing:18d}\n")
        out.write("\n" + "\n\n".join(sections) + "\n")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    units = sub.add_parser("units", help="write the Tcl list of units and the instances each owns")
    units.add_argument("--rtlil", required=True)
    units.add_argument("--out", required=True)
    report = sub.add_parser("report", help="merge the per-unit path reports into one text report")
    report.add_argument("--rtlil", required=True)
    report.add_argument("--dir", required=True)
    report.add_argument("--out", required=True)
    report.add_argument("--per-unit", type=int, default=3)
    args = parser.parse_args()
    if args.command == "units":
        write_units(args)
    else:
        write_report(args)


if __name__ == "__main__":
    main()
