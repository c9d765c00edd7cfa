#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only)."""
import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("+ 1'b1", "- 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|req|grant|gnt|state|pending|busy|empty|full|"
    r"_en\b|enable|drop|keep|admit|pause|xoff|last|first|start|done")

UNIT_DIRS = ["ing", "ddt", "buf", "adm", "pipe", "que", "egr", "regs"]

# Test that each unit's mutants run against
UNIT_TESTS = {
    "buf": "unit:buf",
    "ddt": "unit:ddt",
    "adm": "unit:adm",
}
TOP_TEST = "top:dv/tests"  # a draw names the whole suite; narrow it before the first run


def candidate_lines():
    """Lines of RTL logic a fault operator applies to, split by kind."""
    rows = []
    for unit in UNIT_DIRS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                stripped = text.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_assert = True
                if stripped.startswith("`endif"):
                    in_assert = False
                if in_assert or not stripped or stripped.startswith("//"):
                    continue
                if re.match(r"(input|output|logic|parameter|localparam|import|module|typedef)\b", stripped):
                    continue
                if not any(old in text for old, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                rows.append((unit, str(path.relative_to(ROOT)), number, kind, text))
    return rows


def shuf(lines, seed):
    """Shuffle with coreutils shuf and a fixed random source."""
    source = ROOT / "build" / "mutants" / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                                for block in range(4096)))
    out = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def mutate(text):
    for old, new in OPERATORS:
        if old in text:
            return old, new
    raise ValueError("no operator applies")


def draw(args):
    existing = read_table() if TABLE.exists() else []
    taken = {(row["file"], int(row["line"])) for row in existing}
    rows = candidate_lines()
    keyed = {f"{unit}|{path}|{number}|{kind}": (unit, path, number, kind, text)
             for unit, path, number, kind, text in rows if (path, number) not in taken}
    order = shuf(sorted(keyed), args.seed)
    if args.kind:
        want = {"control": 0, "data": 0}
        want[args.kind] = args.count
    else:
        want = {"control": args.count // 2, "data": args.count - args.count // 2}
    next_id = max((int(row["id"]) for row in existing), default=0) + 1
    added = []
    for key in order:
        unit, path, number, kind, text = keyed[key]
        if want[kind] == 0:
            continue
        old, new = mutate(text)
        added.append({"id": next_id, "unit": unit, "file": path, "line": number, "kind": kind,
                      "old": text.strip(), "new": text.strip().replace(old, new, 1),
                      "test": UNIT_TESTS.get(unit, TOP_TEST)})
        next_id += 1
        want[kind] -= 1
    write_table(existing + added)
    print(f"added {len(added)} rows to {TABLE.relative_to(ROOT)}")


HEADER = ("# Deliberate test bugs (mutants), one line each, applied only to a copy of the tree.\n"
          "# Drawn by scripts/mutants.py draw; later draws only add rows.\n")


def remove_gone():
    """Drop the rows whose line is no longer in its file."""
    kept = []
    for row in read_table():
        path = ROOT / row["file"]
        lines = [text.strip() for text in path.read_text().splitlines()] if path.exists() else []
        if lines.count(row["old"]) == 1 or (int(row["line"]) <= len(lines)
                                            and lines[int(row["line"]) - 1] == row["old"]):
            kept.append(row)
        else:
            print(f"m{int(row['id']):02d}: line gone, row removed ({row['file']}:{row['line']})")
    write_table(kept)
    return 0


def read_table():
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows({field: row.get(field) or "" for field in FIELDS} for row in rows)


def run_test(work, test, seed):
    """Build the mutated copy, then run the test. Only a failing test is a kill."""
    kind, name = test.split(":", 1)
    make = ["make", "-C", str(work), f"BUILD={work}/build", f"SEED={seed}", "SIM_OPT=-O0"]
    if kind == "unit":
        build_cmd = make + [f"{work}/build/unit/{name}/Vtb_{name}"]
        test_cmd = make + [f"UNITS={name}", "unit"]
    else:
        build_cmd = make + ["top-sim"]
        test_cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", name]
    build = subprocess.run(build_cmd, capture_output=True, text=True)
    if build.returncode != 0:
        return "build-error", build.stdout + build.stderr
    try:
        env = dict(os.environ, KFTM_BUILD=str(work / "build" / "top"))
        result = subprocess.run(test_cmd, capture_output=True, text=True, timeout=1800,
                                cwd=work, env=env)
    except subprocess.TimeoutExpired as expired:
        return "timeout", str(expired)
    verdict = "survived" if result.returncode == 0 else "killed"
    return verdict, build.stdout + result.stdout + result.stderr


def prepare(row):
    """Copy the tree and apply one mutant; None when its line is gone."""
    work = ROOT / "build" / "mutants" / f"m{int(row['id']):02d}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ["rtl", "dv", "Makefile"]:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, work / item)
    target = work / row["file"]
    if not target.exists():
        return None
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved since the draw; it is gone only when its
        # text is no longer in the file exactly once.
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return work


def run_one(row, seed):
    work = prepare(row)
    if work is None:
        return row, "line-gone"
    verdict, log = run_test(work, row["test"], seed)
    (work / "result.log").write_text(log)
    return row, verdict


def run(args):
    rows = read_table()
    units = set(args.units.split(",")) if args.units else None
    ids = {int(item) for item in args.ids.split(",")} if args.ids else None
    chosen = [row for row in rows if (not units or row["unit"] in units)
              and (not ids or int(row["id"]) in ids)]
    if not chosen:
        print("mutants: no rows for the units asked")
        return 1
    workers = max(1, min(len(chosen), (os.cpu_count() or 2) // 2))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(lambda row: run_one(row, args.seed), chosen))
    for row, verdict in results:
        print(f"m{int(row['id']):02d}: {verdict} ({row['unit']} {row['file']}:{row['line']})")
    # A row with a note is either proved equivalent (by eqy, with its config
    # in dv/mutants) or waived with a reason; it passes when it survives.
    good = sum(1 for row, verdict in results
               if verdict == "killed" or (verdict == "survived" and row.get("note")))
    waived = [row["id"] for row, verdict in results if verdict == "survived" and row.get("note")]
    if waived:
        print("survivors with a note: " + ", ".join(f"m{int(i):02d}" for i in waived))
    print(f"mutants: {good} passed, {len(results) - good} failed")
    return 0 if good == len(results) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["control", "data"],
                             help="draw only this kind, to replace rows whose line is gone")
    remove_parser = sub.add_parser("remove-gone")
    prepare_parser = sub.add_parser("prepare", help="apply one mutant to its copy, for an equivalence check")
    prepare_parser.add_argument("id", type=int)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="", help="comma-separated row ids")
    run_parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "remove-gone":
        return remove_gone()
    if args.command == "prepare":
        row = next(row for row in read_table() if int(row["id"]) == args.id)
        return 0 if prepare(row) else 1
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
