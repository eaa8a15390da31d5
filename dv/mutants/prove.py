#!/usr/bin/env python3
"""Prove a surviving mutant equivalent with eqy and record the proof."""

import argparse
import csv
import hashlib
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
PROOFS = HERE / "equivalent.tsv"
COLUMNS = ["id", "top", "sources", "digest", "reason"]


def digest(root, sources):
    """Hash of the unmutated sources a proof was made on."""
    hasher = hashlib.sha256()
    for source in sources:
        hasher.update(source.encode())
        hasher.update((root / source).read_bytes())
    return hasher.hexdigest()[:16]


def read_proofs():
    if not PROOFS.exists():
        return []
    with PROOFS.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_proofs(rows):
    with PROOFS.open("w", newline="") as handle:
        writer = csv.DictWriter(
            handle, fieldnames=COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
            lineterminator="\n",
        )
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row[key] for key in COLUMNS})


def eqy_script(top, sources, side):
    files = " ".join(f"{side}/{source}" for source in sources)
    return (
        f"[{side}]\n"
        f"read_slang -D GLG_REDUCED {files} --top {top}\n"
        f"prep -top {top}\n"
        "memory_map\n\n"
    )


def prove(row, top, sources, work, jobs):
    sys.path.insert(0, str(HERE))
    import run  # noqa: E402  the line matching rules of the runner

    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        for source in sources:
            target = work / side / source
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copyfile(ROOT / source, target)
    path = work / "gate" / row["file"]
    lines, index, note = run.locate(path, int(row["line"]), row["old"])
    if index is None:
        print(f"{row['id']}: {note}", file=sys.stderr)
        return False
    lines[index] = row["new"] + "\n"
    path.write_text("".join(lines))

    config = work / f"{row['id']}.eqy"
    config.write_text(
        eqy_script(top, sources, "gold")
        + eqy_script(top, sources, "gate")
        + "[strategy sat]\nuse sat\ndepth 5\n"
    )
    log = work / "eqy.log"
    with log.open("w") as handle:
        result = subprocess.run(
            ["eqy", "-f", "-j", str(jobs), config.name], cwd=work, stdout=handle,
            stderr=subprocess.STDOUT,
        )
    return result.returncode == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--top", required=True, help="flat-port module that holds the unit")
    parser.add_argument("--sources", nargs="+", required=True, help="files, in compile order")
    parser.add_argument("--reason", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    with (HERE / "mutants.tsv").open() as handle:
        table = {row["id"]: row for row in csv.DictReader(
            handle, delimiter="\t", quoting=csv.QUOTE_NONE)}
    row = table[args.id]
    work = ROOT / "build" / "mutants" / f"eqy_{args.id}"
    if not prove(row, args.top, args.sources, work, args.jobs):
        print(f"{args.id}: not proved, see {work / 'eqy.log'}", file=sys.stderr)
        return 1

    proofs = [proof for proof in read_proofs() if proof["id"] != args.id]
    proofs.append({
        "id": args.id,
        "top": args.top,
        "sources": " ".join(args.sources),
        "digest": digest(work / "gold", args.sources),
        "reason": args.reason,
    })
    write_proofs(sorted(proofs, key=lambda proof: proof["id"]))
    print(f"{args.id}: equivalent, recorded in {PROOFS}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
