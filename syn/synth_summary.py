#!/usr/bin/env python3

import argparse
import glob
import os
import re
import sys

FLOP_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL)")
MACRO_CELL = re.compile(r"^fake")
CELL_LINE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)\s*$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*Peak memory: (\d+)KB")
STEP_LOGS = ["1_1_yosys_canonicalize.log", "1_2_yosys.log", "1_synth.log", "synth_timing.time"]


def read_stat(path):
    """Cells, area and flops of every module in a yosys stat report."""
    modules = {}
    current = None
    with open(path) as f:
        for line in f:
            m = re.match(r"^=== (.+) ===$", line.strip())
            if m:
                name = m.group(1)
                current = None if name == "design hierarchy" else name.lstrip("\\")
                if current is not None:
                    modules[current] = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0, "children": {}}
                continue
            if current is None:
                continue
            m = CELL_LINE.match(line)
            if not m or m.group(3) in ("cells", "submodules", "wires", "ports", "memories", "processes") \
                    or m.group(3).endswith(("bits", "wires")):
                continue
            count = int(m.group(1))
            cell = m.group(3).lstrip("\\")
            entry = modules[current]
            if "ASAP7" in cell or MACRO_CELL.match(cell):
                entry["cells"] += count
                entry["area"] += float(m.group(2)) if m.group(2) != "-" else 0.0
                if FLOP_CELL.match(cell):
                    entry["flops"] += count
                if MACRO_CELL.match(cell):
                    entry["macros"] += count
            else:
                entry["children"][cell] = entry["children"].get(cell, 0) + count
    if not modules:
        sys.exit(f"no module statistics in {path}")
    return modules


def rollup(modules, name, memo):
    if name in memo:
        return memo[name]
    entry = modules[name]
    total = {k: entry[k] for k in ("cells", "area", "flops", "macros")}
    for child, count in entry["children"].items():
        if child not in modules:
            sys.exit(f"module {child} has no statistics")
        sub = rollup(modules, child, memo)
        for k in total:
            total[k] += count * sub[k]
    memo[name] = total
    return total


def instance_path(module):
    """glg_fifo$glg_cache_flat.u_cache.u_wb -> u_cache.u_wb"""
    if "$" not in module:
        return module
    path = module.split("$", 1)[1]
    return path.split(".", 1)[1] if "." in path else path


def read_runs(log_dir):
    seconds = 0.0
    peak = 0
    found = []
    for name in STEP_LOGS:
        path = os.path.join(log_dir, name)
        if not os.path.exists(path):
            continue
        for m in ELAPSED.finditer(open(path).read()):
            hours, minutes, secs, kb = m.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(kb))
            found.append(name)
    return seconds, peak, found


def read_slack(report):
    """Worst setup slack over the unit table of a path report (report_wns stops at zero)."""
    slacks = []
    with open(report) as f:
        for line in f:
            m = re.match(r"^(glg_\w+)\s+(-?[\d.]+)\s+(\d+)$", line.strip())
            if m:
                slacks.append(float(m.group(2)))
    if not slacks:
        sys.exit(f"no timed unit in {report}")
    return min(slacks)


def main():
    parser = argparse.ArgumentParser(description="one table of the unit synthesis runs")
    parser.add_argument("--work", required=True, help="WORK_HOME of the unit runs")
    parser.add_argument("--syn", required=True, help="folder of the merged unit path reports")
    parser.add_argument("--units", nargs="+", required=True, help="unit:top pairs")
    parser.add_argument("--detail", nargs="*", default=[], help="units whose submodules are listed")
    parser.add_argument("--build", default="full")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    lines = []
    table = []
    details = []
    failing = []
    for pair in args.units:
        unit, top = pair.split(":")
        name = f"{top}_{args.build}"
        reports = os.path.join(args.work, "reports", "asap7", name, "base")
        logs = os.path.join(args.work, "logs", "asap7", name, "base")
        stat_path = os.path.join(reports, "synth_stat.txt")
        paths_path = os.path.join(args.syn, f"{name}_unit_paths.rpt")
        for path in (stat_path, paths_path):
            if not os.path.exists(path):
                sys.exit(f"{unit}: missing {path}")
        modules = read_stat(stat_path)
        total = rollup(modules, top, {})
        seconds, peak, found = read_runs(logs)
        if "1_2_yosys.log" not in found or "synth_timing.time" not in found:
            sys.exit(f"{unit}: no run time in the logs of {logs}")
        wns = read_slack(paths_path)
        table.append((unit, total, wns, seconds, peak))
        if wns < 0:
            failing.append(unit)

        if unit in args.detail:
            memo = {}
            rows = []
            for module in modules:
                if module == top:
                    continue
                sub = rollup(modules, module, memo)
                rows.append((instance_path(module), module.split("$")[0], sub, modules[module]))
            rows.sort()
            details.append((unit, top, total, modules[top], rows))

    lines.append(f"Unit synthesis at full size ({args.build} build), slow corner (WC), 2500 ps clock, "
                 "before placement.")
    lines.append("")
    lines.append(f"{'unit':12} {'cells':>9} {'area um2':>10} {'flops':>8} {'macros':>6} "
                 f"{'worst ps':>9} {'run min':>8} {'peak GB':>8}  target")
    for unit, total, wns, seconds, peak in table:
        lines.append(f"{unit:12} {total['cells']:9d} {total['area']:10.0f} {total['flops']:8d} "
                     f"{total['macros']:6d} {wns:9.1f} {seconds / 60:8.1f} {peak / 1048576:8.2f}  "
                     f"make synth-unit-{unit}")
    for unit, top, total, local, rows in details:
        lines.append("")
        lines.append(f"{unit}: modules kept by hierarchical synthesis, cells and flops including "
                     "their own kept submodules")
        lines.append(f"  {'instance':44} {'module':20} {'cells':>8} {'flops':>7}")
        lines.append(f"  {'(top, own cells)':44} {top:20} {local['cells']:8d} {local['flops']:7d}")
        for path, module, sub, _ in rows:
            lines.append(f"  {path:44} {module:20} {sub['cells']:8d} {sub['flops']:7d}")
    lines.append("")
    if failing:
        lines.append("negative slack at WC: " + ", ".join(failing))
    else:
        lines.append("no negative slack at WC")
    text = "\n".join(lines) + "\n"
    with open(args.out, "w") as out:
        out.write(text)
    sys.stdout.write(text)
    for pair in args.units:
        unit, top = pair.split(":")
        with open(os.path.join(args.syn, f"{top}_{args.build}_unit_paths.rpt")) as f:
            sys.stdout.write(f"\n{unit}: " + f.read())
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
