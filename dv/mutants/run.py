#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the design and run its test."""

import argparse
import concurrent.futures
import contextlib
import csv
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

import prove

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
SOURCE = ROOT
COPIED = ["rtl", "dv", "sw"]

# watchdog and time limits
WATCHDOG_FACTOR = 3
WATCHDOG_MARGIN_NS = 20_000
BUILD_LIMIT_S = 1200
RUN_FACTOR = 8
RUN_MIN_S = 300
MAX_WAIVERS = 2

# a top-level build takes minutes and gigabytes, so fewer of them run at once than jobs
TOP_BUILDS = threading.BoundedSemaphore(1)


def read_tsv(path):
    if not path.exists():
        return []
    with path.open() as handle:
        rows = csv.DictReader(
            (line for line in handle if not line.startswith("#")),
            delimiter="\t",
            quoting=csv.QUOTE_NONE,
        )
        return list(rows)


def parse_test(spec):
    """'bench::module:test|test;module:test' to (bench, [(module, [tests]), ...])."""
    bench, rest = spec.split("::", 1)
    groups = []
    for group in rest.split(";"):
        module, names = group.split(":", 1)
        groups.append((module, names.split("|")))
    return bench, groups


def make_copy(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        source = SOURCE / name
        if source.exists():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__", "sim_build", "results.xml"))


def run_limited(command, cwd, env, log, limit):
    """Run a command in its own process group; return (exit code, timed out)."""
    with log.open("a") as handle:
        handle.write(f"$ {' '.join(command)}\n")
        handle.flush()
        process = subprocess.Popen(
            command, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=limit), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True


def bench_env(copy, bench):
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(
        [str(HERE), env.get("PYTHONPATH", "")]
    ).strip(os.pathsep)
    makefile = (copy / "dv" / bench / "Makefile").read_text()
    if "COCOTB_RANDOM_SEED" not in makefile:
        env["COCOTB_RANDOM_SEED"] = "1"
    env.setdefault("TMPDIR", "/tmp")
    env["COVERAGE"] = "0"
    return env


def top_level(bench_dir):
    """Top-level suites run each test in a simulation of its own, because the DRAM device
    models keep their contents from one test to the next, and their default goal is the suite."""
    return "suite.mk" in (bench_dir / "Makefile").read_text()


def keeps_running(bench_dir):
    """Benches whose simulator runs on after an assertion fails, which their suites then
    fail on the log."""
    return "+verilator+error+limit" in (bench_dir / "Makefile").read_text()


def make_args(copy, module, tests):
    sim_build = copy / "build" / "sim"
    results = copy / "results.xml"
    test_filter = "^" + re.escape(module) + r"\.(" + "|".join(tests) + r")$"
    return sim_build, results, [
        f"SIM_BUILD={sim_build}",
        f"COCOTB_RESULTS_FILE={results}",
        f"COCOTB_TEST_MODULES={module},mutant_watchdog",
        f"MODULE={module},mutant_watchdog",
        # quoted for the recipe shell, with make's dollar escaped
        "COCOTB_TEST_FILTER='" + test_filter.replace("$", "$$") + "'",
    ]


def read_results(path, module=None):
    """Per test: (passed, message, simulated ns, skipped, wall seconds)."""
    outcome = {}
    for case in ET.parse(path).iter("testcase"):
        if module and case.get("classname") != module:
            continue
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        skipped = case.find("skipped") is not None
        duration = 0.0
        for prop in case.iter("property"):
            if prop.get("name") == "sim_time_duration":
                duration = float(prop.get("value"))
        message = ""
        if problem is not None:
            message = (problem.get("message") or problem.text or "failed").strip().splitlines()[0]
        wall = float(case.get("time") or 0.0)
        outcome[case.get("name")] = (problem is None and not skipped, message, duration, skipped, wall)
    return outcome


def build_and_run(copy, bench, groups, env, limits, run_limit):
    """Build once and run each test module in turn, the first to fail killing the mutant.

    Return (status, detail, wall seconds, results per module)."""
    log = copy / "run.log"
    bench_dir = copy / "dv" / bench
    sim_build, _, args = make_args(copy, groups[0][0], groups[0][1])
    with TOP_BUILDS if top_level(bench_dir) else contextlib.nullcontext():
        start = time.monotonic()
        code, late = run_limited(
            ["make", "-C", str(bench_dir)] + args + [str(sim_build / "Vtop")],
            copy, env, log, BUILD_LIMIT_S,
        )
    if late:
        return "build-timeout", "", time.monotonic() - start, {}
    if code != 0 or not (sim_build / "Vtop").exists():
        return "no-build", "", time.monotonic() - start, {}

    wall = 0.0
    outcomes = {}
    for module, tests in groups:
        status, detail, seconds, outcome = run_module(
            copy, bench, module, tests, env, limits.get(module, {}), run_limit - wall
        )
        wall += seconds
        outcomes[module] = outcome
        if status != "survived":
            return status, detail, wall, outcomes
    return "survived", "", wall, outcomes


def run_module(copy, bench, module, tests, env, limits, run_limit):
    """Run one test module on the build that is in place; return (status, detail, wall, results)."""
    if not top_level(copy / "dv" / bench):
        return run_simulation(copy, bench, module, tests, env, limits, run_limit)
    wall = 0.0
    outcome = {}
    for name in tests:
        status, detail, seconds, result = run_simulation(
            copy, bench, module, [name], env, limits, run_limit - wall
        )
        wall += seconds
        outcome.update(result)
        if status != "survived":
            return status, detail, wall, outcome
    return "survived", "", wall, outcome


def run_simulation(copy, bench, module, tests, env, limits, run_limit):
    """Run tests of one module in one simulation; return (status, detail, wall, results)."""
    log = copy / "run.log"
    bench_dir = copy / "dv" / bench
    sim_build, results, args = make_args(copy, module, tests)
    if results.exists():
        results.unlink()
    env = dict(env)
    env["GLG_WATCHDOG_NS"] = json.dumps(limits)
    if limits:
        env["GLG_MUTANT_RUN"] = "1"

    log_start = log.stat().st_size if log.exists() else 0
    run_start = time.monotonic()
    code, late = run_limited(
        ["make", "-C", str(bench_dir)] + args + (["sim"] if top_level(bench_dir) else []),
        copy, env, log, max(run_limit, 1),
    )
    wall = time.monotonic() - run_start
    if late:
        return "timeout", f"wall-clock limit {run_limit:.0f} s", wall, {}
    if not results.exists():
        # an assertion can abort the simulator before cocotb writes its results
        text = log.read_text(errors="replace")
        failed = re.search(r"cocotb\.regression\s+\S+\.(\w+) failed", text)
        stopped = re.search(r"^\S*\s*%Error: (.*Assertion failed.*)$", text, re.MULTILINE)
        if failed:
            return "killed", f"{failed.group(1)} (fail): simulator aborted", wall, {}
        if stopped:
            return "killed", f"(stopped): {stopped.group(1)[:160]}", wall, {}
        return "error", "no results written", wall, {}
    outcome = read_results(results)
    missing = [name for name in tests if name not in outcome]
    failed = [
        name for name in tests if name in outcome and not outcome[name][0] and not outcome[name][3]
    ]
    if failed:
        name = failed[0]
        message = outcome[name][1]
        if "SimTimeoutError" in message or "timeout" in message.lower():
            kind = "watchdog"
        elif "ended prematurely" in message:
            kind = "stopped"
            stops = re.findall(r"^%Error: (.*)$", log.read_text(errors="replace"), re.MULTILINE)
            message = stops[0] if stops else "simulation ended early"
        else:
            kind = "fail"
        return "killed", f"{name} ({kind}): {message[:160]}", wall, outcome
    if keeps_running(bench_dir):
        with log.open(errors="replace") as handle:
            handle.seek(log_start)
            errors = re.findall(r"^\S*\s*%Error: (.*)$", handle.read(), re.MULTILINE)
        if errors:
            return "killed", f"{'|'.join(tests)} (assertion): {errors[0][:160]}", wall, outcome
    if missing:
        return "error", "tests not run: " + ",".join(missing), wall, outcome
    skipped = [name for name in tests if outcome[name][3]]
    if skipped:
        return "error", "tests skipped: " + ",".join(skipped), wall, outcome
    return "survived", "", wall, outcome


def baseline(bench, module, tests, work):
    copy = work / "baseline" / f"{bench.replace('/', '_')}_{module}"
    make_copy(copy)
    env = bench_env(copy, bench)
    status, detail, wall, outcomes = build_and_run(
        copy, bench, [(module, tests)], env, {}, BUILD_LIMIT_S
    )
    if status != "survived":
        return None, f"{status} {detail}".strip(), copy
    outcome = outcomes[module]
    limits = {
        name: int(WATCHDOG_FACTOR * outcome[name][2] + WATCHDOG_MARGIN_NS)
        for name in tests
    }
    run_limit = max(RUN_MIN_S, RUN_FACTOR * wall)
    return (limits, run_limit), "", copy


def suite_baseline(bench, module, tests, suites):
    """Limits from the suite's own run of the unmutated design, as the test target left it.

    A bench whose tests run in more than one simulation leaves one results file for each, and
    a top-level suite one for every test."""
    folder = suites / bench.replace("/", "_")
    outcome = {}
    for results in sorted(folder.glob("*.xml")):
        outcome.update(read_results(results, module))
    if not outcome:
        return None, f"no suite results of {module} in {folder}"
    failed = [name for name in tests if name not in outcome or not outcome[name][0]]
    if failed:
        return None, "suite run failed: " + ",".join(failed)
    limits = {
        name: int(WATCHDOG_FACTOR * outcome[name][2] + WATCHDOG_MARGIN_NS)
        for name in tests
    }
    wall = sum(outcome[name][4] for name in tests)
    return (limits, max(RUN_MIN_S, RUN_FACTOR * wall)), ""


def same_text(text, old):
    """Equal up to runs of blanks, which the formatter realigns."""
    return re.sub(r"\s+", " ", text.strip()) == re.sub(r"\s+", " ", old.strip())


def locate(path, line, old):
    """Find the mutated line: at its number, or the one identical line elsewhere."""
    lines = path.read_text().splitlines(keepends=True)
    if 0 < line <= len(lines) and same_text(lines[line - 1], old):
        return lines, line - 1, ""
    matches = [index for index, text in enumerate(lines) if same_text(text, old)]
    if len(matches) == 1:
        return lines, matches[0], f"moved to line {matches[0] + 1}"
    return lines, None, "line gone" if not matches else "line ambiguous"


def run_mutant(row, setting, work, keep):
    copy = work / row["id"]
    make_copy(copy)
    bench, groups = parse_test(row["test"])
    path = copy / row["file"]
    if not path.exists():
        return "line-gone", "file gone", 0.0
    lines, index, note = locate(path, int(row["line"]), row["old"])
    if index is None:
        return "line-gone", note, 0.0
    lines[index] = row["new"] + "\n"
    path.write_text("".join(lines))

    limits, run_limit = setting
    env = bench_env(copy, bench)
    status, detail, wall, _ = build_and_run(copy, bench, groups, env, limits, run_limit)
    if note:
        detail = f"{detail} [{note}]".strip()
    if not keep:
        shutil.rmtree(copy / "build", ignore_errors=True)
    return status, detail, wall


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--waivers", type=Path, default=HERE / "waivers.tsv")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--units", nargs="*", help="units to run (default: all)")
    parser.add_argument("--ids", nargs="*", help="mutant ids to run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--top-builds", type=int, default=1, help="top-level builds at once")
    parser.add_argument("--keep", action="store_true", help="keep mutant builds")
    parser.add_argument("--source", type=Path, default=ROOT, help="tree to copy")
    parser.add_argument(
        "--suites", type=Path,
        help="results of the suite runs to take the baseline from, instead of running it here",
    )
    args = parser.parse_args()
    global SOURCE, TOP_BUILDS
    SOURCE = args.source.resolve()
    TOP_BUILDS = threading.BoundedSemaphore(args.top_builds)

    rows = read_tsv(args.table)
    if not rows:
        print(f"no mutants in {args.table}", file=sys.stderr)
        return 1
    units = set()
    for entry in args.units or []:
        units.update(entry.split())
    if units:
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in set(args.ids)]
    if not rows:
        print("no mutant selected", file=sys.stderr)
        return 1

    waivers = {row["id"]: row["reason"] for row in read_tsv(args.waivers)}
    equivalent = {row["id"]: row for row in read_tsv(HERE / "equivalent.tsv")}
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} allowed", file=sys.stderr)
        return 1
    args.work = args.work.resolve()
    args.work.mkdir(parents=True, exist_ok=True)

    # unmutated run of every test set, for the watchdog and to prove the tests pass
    groups = {}
    for spec in {row["test"] for row in rows}:
        bench, modules = parse_test(spec)
        for module, tests in modules:
            groups.setdefault((bench, module), set()).update(tests)
    measured = {}
    if args.suites:
        for (bench, module), tests in groups.items():
            measured[(bench, module)] = suite_baseline(bench, module, sorted(tests), args.suites.resolve())
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {
                pool.submit(baseline, bench, module, sorted(tests), args.work): (bench, module)
                for (bench, module), tests in groups.items()
            }
            for future in concurrent.futures.as_completed(futures):
                measured[futures[future]] = future.result()[:2]
    settings = {}
    broken = {}
    for spec in {row["test"] for row in rows}:
        bench, modules = parse_test(spec)
        limits = {}
        run_limit = 0.0
        for module, tests in modules:
            setting, problem = measured[(bench, module)]
            if setting is None:
                print(f"baseline {bench}::{module}: {problem}", file=sys.stderr)
                broken[spec] = problem
                break
            limits[module] = {name: setting[0][name] for name in tests}
            run_limit += setting[1]
        else:
            settings[spec] = (limits, run_limit)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in rows:
            if row["test"] in broken:
                results[row["id"]] = ("error", "baseline " + broken[row["test"]], 0.0)
                continue
            futures[pool.submit(run_mutant, row, settings[row["test"]], args.work, args.keep)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                results[row["id"]] = future.result()
            except Exception as error:  # a runner fault fails the mutant run
                results[row["id"]] = ("error", repr(error), 0.0)
            status, detail, wall = results[row["id"]]
            print(f"{row['id']} {row['unit']:6} {status:9} {wall:6.0f} s  {detail}", flush=True)

    if not args.keep:
        for copy in (args.work / "baseline").glob("*"):
            shutil.rmtree(copy / "build", ignore_errors=True)

    # verdicts
    failing = 0
    report = args.work / "results.tsv"
    with report.open("w") as handle:
        handle.write("id\tunit\tfile\tline\tclass\toperator\tstatus\tverdict\tdetail\n")
        for row in rows:
            status, detail, _ = results[row["id"]]
            if status == "killed":
                verdict = "ok"
            elif status == "survived" and row["id"] in equivalent:
                # a proof holds only for the sources it was made on
                proof = equivalent[row["id"]]
                if prove.digest(SOURCE, proof["sources"].split()) == proof["digest"]:
                    verdict = "equivalent"
                else:
                    verdict = "FAIL"
                    detail = "equivalence proof out of date, rerun prove.py"
                    failing += 1
            elif status == "survived" and row["id"] in waivers:
                verdict = "waived"
            else:
                verdict = "FAIL"
                failing += 1
            handle.write(
                f"{row['id']}\t{row['unit']}\t{row['file']}\t{row['line']}\t{row['class']}\t"
                f"{row['operator']}\t{status}\t{verdict}\t{detail}\n"
            )
    counts = {}
    for status, _, _ in results.values():
        counts[status] = counts.get(status, 0) + 1
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"{len(rows)} mutants: {summary}; {failing} failing; table in {report}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
