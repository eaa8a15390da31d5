#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table."""

import argparse
import csv
import hashlib
import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# unit files and the testbench that runs them
UNITS = {
    "regs": [(r"glg_regs(_\w+)?\.sv", "regs")],
    "dram": [(r"glg_dram_\w+\.sv", "dram")],
    "rsv": [(r"glg_port_rsv\.sv", "rsv"), (r"glg_rsv_\w+\.sv", "rsv")],
    "bank": [
        (r"glg_bank(_\w+)?\.sv", "bank"),
        (r"glg_ecc_\w+\.sv", "bank"),
        (r"glg_be_arb(_\w+)?\.sv", "bank"),
        (r"glg_aou\.sv", "bank"),
        (r"glg_amo_alu\.sv", "bank"),
    ],
    "route": [
        (r"glg_xbar(_\w+)?\.sv", "route/xbar"),
        (r"glg_slot_(sched|core)\.sv", "route/slot_sched"),
        (r"glg_rr_arb_lockstep\.sv", "route/xbar"),
        (r"glg_cube_map\.sv", "route/cube_map"),
    ],
    "port": [(r"glg_axi_port\.sv", "port"), (r"glg_port_\w+\.sv", "port")],
    "bfp": [(r"glg_bfp_\w+\.sv", "bfp")],
    "cache": [
        (r"glg_cache(_\w+)?\.sv", "cache"),
        (r"glg_tag(_\w+)?\.sv", "cache"),
        (r"glg_mshr(_\w+)?\.sv", "cache"),
    ],
    "top": [(r"glg_(mss|partition)\.sv", "top")],
}

# test modules a mutant runs against, per testbench, each in a simulation of its own;
# measurement-only tests stay out
BENCH_TESTS = {
    "regs": ["test_regs"],
    "dram": ["test_dram"],
    "rsv": ["test_rsv"],
    "bank": ["test_bank", "test_lockstep"],
    "port": ["test_port"],
    "bfp": ["test_bfp"],
    "cache": ["test_cache"],
    "route/xbar": ["test_xbar"],
    "route/slot_sched": ["test_slot_sched", "test_slot_sched_faults"],
    "route/cube_map": ["test_cube_map"],
    "top": ["test_channels"],
}
MEASUREMENT = re.compile(r"^(test_)?(util_|throughput)|^channel_sweep_")

# packages, interfaces, checkers and shared primitives (the lockstep pipe and comparator
# serve the slot scheduler, the quadrant arbiters and the crossbar alike)
EXCLUDED = re.compile(
    r"(_pkg|_if|_chk)\.sv$|^glg_(fifo|rr_arb|lockstep_\w+|sram_\w+)\.sv$"
)

# Only the slice and channel links of the top wiring are drawn: lines in a generate loop over
# the slices, and lines naming a signal with a slice or channel dimension. The loop index
# operator flips bit 0 of a loop index there, which links the neighbouring slice or channel.
WIRING = {"glg_mss.sv", "glg_partition.sv"}
WIRING_DIMENSION = re.compile(r"\[[^\]]*\b(SLICES|NUM_CHANS)\b[^\]]*\]")
SLICE_LOOP = re.compile(r"\bfor\s*\(\s*genvar\s+\w+\s*=\s*0\s*;\s*\w+\s*<\s*SLICES\b")

OPERATORS = [
    "cond_invert",
    "and_or",
    "eq_ne",
    "rel_bound",
    "add_sub",
    "const_off",
    "drop_or_term",
    "swap_handshake",
    "bit_index",
    "drop_not",
    "stuck_reg",
    "swap_ternary",
]
WIRING_OPERATORS = ["loop_index"]

CONTROL_NAMES = re.compile(
    r"(state|valid|ready|vld|rdy|count|cnt|ptr|full|empty|busy|pend|credit|"
    r"req|gnt|grant|ack|push|pop|head|tail|stall|hold|issue|fire|done|start|"
    r"last|due|force|running|owed|accept|take|hit|miss|avail|free|alloc|age|"
    r"wait|lock|arm|drain|book|enable|tick|_en$|^en$|sel|(^|_)(rd|wr|we|re|ok)$)",
    re.IGNORECASE,
)
SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|import|parameter|localparam|typedef|"
    r"genvar|function|endfunction|task|endtask|package|interface|modport|"
    r"generate|endgenerate|for\s*\(|foreach|initial|final|assert|assume|cover|"
    r"property|endproperty|sequence|bind|`|\$|logic\b|bit\b|int\b|wire\b|reg\b|"
    r"integer\b|automatic\b|(unique|priority)?\s*case\b.*\binside\b\s*$)"
)
DECLARATION = re.compile(
    r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+\s*)*;$"
)
KEYWORDS = {
    "if", "else", "case", "unique", "priority", "begin", "end", "endcase",
    "default", "always_ff", "always_comb", "always_latch", "assign", "posedge",
    "negedge", "or", "and", "not", "inside", "return", "for", "int", "logic",
}


def strip_comment(text, in_block):
    out = []
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return "".join(out), True
            i = end + 2
            in_block = False
            continue
        if text.startswith("//", i):
            break
        if text.startswith("/*", i):
            in_block = True
            i += 2
            continue
        out.append(text[i])
        i += 1
    return "".join(out), in_block


def unit_of(name):
    for unit, rules in UNITS.items():
        for pattern, bench in rules:
            if re.fullmatch(pattern, name):
                return unit, bench
    return None, None


def assignment_split(code):
    """Return (lhs, op, rhs_start) of an assignment statement, or None."""
    body = re.sub(r"^\s*(assign\s+|\w+\s*:\s*(?!:))", "", code)
    offset = len(code) - len(body)
    match = re.match(r"\s*(\{[^}]*\}|[\w.]+(\s*\[[^\]]*\]|\.\w+)*)\s*(<=|=)(?!=)", body)
    if not match:
        return None
    return match.group(1), match.group(3), offset + match.end()


LVALUE = r"(\{[^}]*\}|[\w.]+(\s*\[[^\]]*\]|\.\w+)*)"


def nonblocking(code):
    """Positions of the <= operators that are assignments, not comparisons."""
    positions = set()
    for match in re.finditer(r"<=", code):
        prefix = code[: match.start()].rstrip()
        lvalue = re.search(LVALUE + r"$", prefix)
        if not lvalue:
            continue
        before = prefix[: lvalue.start()].rstrip()
        if before == "" or before.endswith((")", ":")) or re.search(r"\b(else|begin)$", before):
            positions.add(match.start())
    return positions


def classify(code, wiring=False):
    stripped = code.strip()
    port = re.match(r"\.(\w+)\s*\(", stripped)
    if wiring and port:
        return "control" if CONTROL_NAMES.search(port.group(1)) else "datapath"
    if re.search(r"\b(if|case|while)\s*\(", stripped):
        return "control"
    if re.search(r"&&|\|\||==|!=|[^<]<[^<=]|>=|[^>=]>[^>]|\?", stripped):
        split = assignment_split(code)
        rhs = code[split[2]:] if split else stripped
        if re.search(r"&&|\|\||==|!=|<|>|\?", rhs):
            return "control"
    split = assignment_split(code)
    if split and CONTROL_NAMES.search(re.sub(r"\[[^\]]*\]", "", split[0]).split(".")[-1]):
        return "control"
    return "datapath"


def protected_spans(code):
    """Spans whose characters must not change (identifiers, based literals)."""
    spans = []
    for match in re.finditer(r"\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xz]", code):
        spans.append((match.start(), match.end()))
    return spans


def inside(pos, spans):
    return any(start <= pos < end for start, end in spans)


def sites(code, operator, file_text):
    """Every (start, end, replacement) for an operator on one line of code."""
    found = []
    split = assignment_split(code)
    nba = nonblocking(code)
    lits = protected_spans(code)

    if operator == "cond_invert":
        for match in re.finditer(r"\b(if)\s*\(", code):
            start = match.end() - 1
            depth = 0
            for pos in range(start, len(code)):
                if code[pos] == "(":
                    depth += 1
                elif code[pos] == ")":
                    depth -= 1
                    if depth == 0:
                        inner = code[start + 1:pos]
                        found.append((start, pos + 1, f"(!({inner}))"))
                        break
    elif operator == "and_or":
        for match in re.finditer(r"&&|\|\|", code):
            other = "||" if match.group() == "&&" else "&&"
            found.append((match.start(), match.end(), other))
        for match in re.finditer(r"(?<=[\w\])]\s)[&|](?=\s[\w(!~{])", code):
            other = "|" if match.group() == "&" else "&"
            found.append((match.start(), match.end(), other))
    elif operator == "eq_ne":
        for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
            other = "!=" if match.group() == "==" else "=="
            found.append((match.start(), match.end(), other))
    elif operator == "rel_bound":
        for match in re.finditer(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", code):
            if match.start() in nba:
                continue
            if match.start() > 0 and code[match.start() - 1] in "<>":
                continue
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
            found.append((match.start(), match.end(), swap))
    elif operator == "add_sub":
        for match in re.finditer(r"(?<=[\w\])'}]\s)([+-])(?=\s[\w('{])", code):
            other = "-" if match.group() == "+" else "+"
            found.append((match.start(), match.end(), other))
    elif operator == "const_off":
        for match in re.finditer(r"(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", code):
            width = int(match.group(1))
            base = {"b": 2, "d": 10, "h": 16}[match.group(3).lower()]
            value = int(match.group(4).replace("_", ""), base)
            new = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {2: "b", 10: "d", 16: "h"}[base]
            text = format(new, {2: "b", 10: "d", 16: "x"}[base])
            if base == 2:
                text = text.zfill(len(match.group(4).replace("_", "")))
            found.append(
                (match.start(), match.end(), f"{width}'{match.group(2)}{digits}{text}")
            )
        for match in re.finditer(r"'([01])(?![\w'])", code):
            if match.start() > 0 and code[match.start() - 1].isalnum():
                continue
            found.append((match.start(), match.end(), "'1" if match.group(1) == "0" else "'0"))
        for match in re.finditer(r"(?<![\w'.\[])(\d+)(?![\w'.])", code):
            if inside(match.start(), lits):
                continue
            before = code[: match.start()].rstrip()
            if before.endswith("[") or before.endswith(":"):
                continue
            value = int(match.group(1))
            found.append((match.start(), match.end(), str(value + 1)))
    elif operator == "drop_or_term":
        term = r"[!~]?[\w.]+(\[[^\]]*\])*"
        for match in re.finditer(rf"(?<=[\w\])])\s*(\|\||\|)\s*{term}", code):
            found.append((match.start(), match.end(), ""))
    elif operator == "swap_handshake":
        pairs = [("valid", "ready"), ("ready", "valid"), ("vld", "rdy"), ("rdy", "vld")]
        for match in re.finditer(r"\b\w+\b", code):
            word = match.group()
            for old, new in pairs:
                if old in word:
                    swapped = word.replace(old, new)
                    if re.search(rf"\b{re.escape(swapped)}\b", file_text):
                        found.append((match.start(), match.end(), swapped))
    elif operator == "bit_index":
        for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", code):
            value = int(match.group(1))
            new = value - 1 if value > 0 else value + 1
            found.append((match.start(), match.end(), f"[{new}]"))
    elif operator == "drop_not":
        for match in re.finditer(r"(?<![=!<>])[!~](?![=])", code):
            found.append((match.start(), match.end(), ""))
    elif operator == "stuck_reg":
        if split and split[1] == "<=" and re.fullmatch(r"[\w.]+(\[[^\]]*\]|\.\w+)*", split[0]):
            end = code.rfind(";")
            if end > split[2]:
                rhs = code[split[2]:end].strip()
                if rhs != split[0]:
                    found.append((split[2], end, " " + split[0]))
    elif operator == "loop_index":
        for match in re.finditer(r"(?<![\w.'$])(\w+)(?!\w)", code):
            if match.group(1) not in loop_indices(file_text) or inside(match.start(), lits):
                continue
            flipped = f"{match.group(1)} ^ 1"
            enclosed = code[match.start() - 1:match.start()] + code[match.end():match.end() + 1]
            if enclosed not in ("[]", "()"):
                flipped = f"({flipped})"
            found.append((match.start(), match.end(), flipped))
    elif operator == "swap_ternary":
        match = re.search(r"\?\s*([^?:]+?)\s*:\s*([^?:;]+?)\s*(;|$)", code)
        if match and match.group(1) != match.group(2):
            found.append(
                (match.start(), match.end(3), f"? {match.group(2)} : {match.group(1)}{match.group(3)}")
            )
    return [site for site in found if code[site[0]:site[1]] != site[2]]


def loop_indices(file_text):
    """Generate loop variables, and the parameters a loop derives from them."""
    names = set(re.findall(r"\bgenvar\s+(\w+)", file_text))
    for match in re.finditer(r"\blocalparam\s+(?:int\s+)?(\w+)\s*=([^;]*);", file_text):
        if names & set(re.findall(r"\w+", match.group(2))):
            names.add(match.group(1))
    return names


def wiring_signals(file_text):
    """Signals and interface arrays declared with a slice or channel dimension."""
    names = set()
    in_block = False
    for raw in file_text.splitlines():
        code, in_block = strip_comment(raw, in_block)
        code = code.strip()
        if not WIRING_DIMENSION.search(code) or "=" in code or re.match(r"(assign|for|if)\b|\.", code):
            continue
        match = re.search(r"(\w+)\s*(\[[^\]]*\]\s*)*(\(\s*\))?\s*[,;]?$", code)
        if match:
            names.add(match.group(1))
    return names


def candidates(rtl_dir, units, files=None):
    rows = []
    for path in sorted(rtl_dir.glob("glg_*.sv")):
        if EXCLUDED.search(path.name):
            continue
        if files and path.name not in files:
            continue
        unit, bench = unit_of(path.name)
        if unit is None or unit not in units:
            continue
        text = path.read_text()
        wiring = path.name in WIRING
        operators = OPERATORS + (WIRING_OPERATORS if wiring else [])
        signals = wiring_signals(text) if wiring else set()
        in_block = False
        in_enum = False
        depth = 0
        reset_depth = None
        slice_depth = None
        for number, raw in enumerate(text.splitlines(), start=1):
            code, in_block = strip_comment(raw, in_block)
            stripped = code.strip()

            # reset branches hold reset values only
            in_reset = reset_depth is not None
            if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b", code):
                reset_depth = depth
            if slice_depth is None and SLICE_LOOP.search(code):
                slice_depth = depth
            in_slice = slice_depth is not None
            for token in re.findall(r"\b(begin|end)\b", code):
                depth += 1 if token == "begin" else -1
                if reset_depth is not None and token == "end" and depth == reset_depth:
                    reset_depth = None
                if slice_depth is not None and token == "end" and depth == slice_depth:
                    slice_depth = None
            if in_reset and reset_depth is not None:
                continue
            if wiring and not in_slice and not signals & set(re.findall(r"\w+", code)):
                continue
            if re.match(r"^(assign\s+)?unused\w*\s*=", stripped):
                continue
            if in_enum:
                if "}" in stripped:
                    in_enum = False
                continue
            if re.match(r"^typedef\b.*\{\s*$", stripped):
                in_enum = True
                continue
            if not stripped or SKIP_START.match(stripped) or DECLARATION.match(stripped):
                continue
            if re.fullmatch(r"(end|begin|else|endcase|join)\b.*", stripped) and not re.search(
                r"<=|=|\bif\b", stripped
            ):
                continue
            if not raw.startswith(code) or "rst_n" in code:
                continue
            if re.search(r"\bbegin\s*:", stripped):
                continue
            if stripped.startswith(".") and not re.search(r"[&|!=<>?+~-]", stripped) and not wiring:
                continue
            applicable = [op for op in operators if sites(code, op, text)]
            if not applicable:
                continue
            rows.append(
                {
                    "unit": unit,
                    "bench": bench,
                    "file": f"rtl/{path.name}",
                    "line": number,
                    "class": classify(code, wiring),
                    "old": raw,
                    "code": code,
                    "operators": applicable,
                    "file_text": text,
                }
            )
    return rows


def shuf(items, seed):
    """Order items with shuf and a fixed random source."""
    if not items:
        return []
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input=keys,
        capture_output=True,
        text=True,
        check=True,
    )
    return [items[int(key)] for key in result.stdout.split()]


def shares(sizes, total):
    """Largest-remainder split of total over units in proportion to size."""
    whole = sum(sizes.values())
    if whole == 0:
        return {unit: 0 for unit in sizes}
    exact = {unit: total * size / whole for unit, size in sizes.items()}
    result = {unit: int(value) for unit, value in exact.items()}
    order = sorted(sizes, key=lambda unit: (exact[unit] - result[unit], unit), reverse=True)
    for unit in order[: total - sum(result.values())]:
        result[unit] += 1
    return result


def mutations(row, seed):
    """Every mutation of a row, in a fixed pseudo-random order."""
    key = f"{seed}:{row['file']}:{row['line']}"
    rng = random.Random(int(hashlib.sha256(key.encode()).hexdigest(), 16))
    operators = list(row["operators"])
    rng.shuffle(operators)
    code = row["code"]
    comment = row["old"][len(code):]
    options = []
    for operator in operators:
        places = sites(code, operator, row["file_text"])
        rng.shuffle(places)
        for start, end, replacement in places:
            options.append((operator, code[:start] + replacement + code[end:] + comment))
    return options


def builds(rtl_dir, file, line, new_text, work):
    """Lint the reduced build with the mutant applied, as the testbenches compile it."""
    target = work / "rtl"
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(rtl_dir, target)
    if file is not None:
        path = work / file
        lines = path.read_text().splitlines(keepends=True)
        lines[line - 1] = new_text + "\n"
        path.write_text("".join(lines))
    commands = [
        ["slang", "-q", "-f", "rtl/glg_reduced.f", "-f", "rtl/glg_chk.f", "--top", "glg_mss"],
        [
            "verilator",
            "--lint-only",
            "rtl/lint.vlt",
            "-f",
            "rtl/glg_reduced.f",
            "-f",
            "rtl/glg_chk.f",
            "--top-module",
            "glg_mss",
        ],
    ]
    for command in commands:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True)
        if result.returncode != 0:
            return False
    return True


def bench_tests(root, bench, modules=None):
    groups = []
    for module in (modules or {}).get(bench, ",".join(BENCH_TESTS[bench])).split(","):
        path = root / "dv" / bench / f"{module}.py"
        if not path.exists():
            return None
        names = re.findall(r"@cocotb\.test\([^)]*\)\s*\n\s*async def (\w+)", path.read_text())
        names = [name for name in names if not MEASUREMENT.match(name)]
        if not names:
            return None
        groups.append(f"{module}:" + "|".join(names))
    return f"{bench}::" + ";".join(groups)


def read_table(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(path, rows):
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(
            handle, fieldnames=COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
            escapechar=None, lineterminator="\n",
        )
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row[key] for key in COLUMNS})


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="glenelg")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--units", nargs="+", default=sorted(UNITS))
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--files", nargs="+", help="draw only from these rtl file names")
    parser.add_argument("--module", nargs="+", default=[], metavar="BENCH=MODULE",
                        help="run a bench's rows against other test modules of it (comma list)")
    parser.add_argument("--list", action="store_true", help="list candidate lines and stop")
    args = parser.parse_args()

    rtl_dir = args.root / "rtl"
    existing = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in existing}
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)

    modules = dict(item.split("=", 1) for item in args.module)
    rows = [row for row in candidates(rtl_dir, set(args.units), args.files)]
    runnable = {}
    for row in rows:
        if row["bench"] not in runnable:
            runnable[row["bench"]] = bench_tests(args.root, row["bench"], modules)
    rows = [row for row in rows if runnable[row["bench"]]]
    rows = [row for row in rows if (row["file"], row["old"]) not in taken]

    if args.list:
        for row in rows:
            print(f"{row['unit']}\t{row['file']}:{row['line']}\t{row['class']}\t"
                  f"{','.join(row['operators'])}\t{row['old'].strip()}")
        return 0

    drawn = []
    with tempfile.TemporaryDirectory(dir=args.root / "build") as work:
        work = Path(work)
        if not builds(rtl_dir, None, 0, None, work):
            print("the unmutated design does not build", file=sys.stderr)
            return 1
        for klass, total in (("control", args.control), ("datapath", args.datapath)):
            pool = [row for row in rows if row["class"] == klass]
            sizes = {}
            for row in pool:
                sizes[row["unit"]] = sizes.get(row["unit"], 0) + 1
            quota = shares(sizes, total)
            for unit in sorted(quota):
                order = shuf([row for row in pool if row["unit"] == unit], f"{args.seed}-{klass}-{unit}")
                picked = 0
                for row in order:
                    if picked == quota[unit]:
                        break
                    for operator, new_text in mutations(row, args.seed):
                        if builds(rtl_dir, row["file"], row["line"], new_text, work):
                            row["operator"] = operator
                            row["new"] = new_text
                            drawn.append(row)
                            picked += 1
                            break
                print(f"{klass:8} {unit:6} {picked}/{quota[unit]} of {len(order)} lines",
                      file=sys.stderr)

    drawn.sort(key=lambda row: (row["unit"], row["file"], row["line"]))
    for row in drawn:
        row["id"] = f"m{next_id:03d}"
        row["test"] = runnable[row["bench"]]
        next_id += 1
    args.table.parent.mkdir(parents=True, exist_ok=True)
    write_table(args.table, existing + drawn)
    print(f"{len(drawn)} rows added to {args.table}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
