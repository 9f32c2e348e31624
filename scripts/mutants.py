#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL fault mutants
# ============================================================================
"""Deliberate one-line faults applied to a copy of rtl/ to measure the tests.

draw: picks lines with shuf across the units, half in control logic, and
      appends rows to the table (existing rows are never redrawn).
run:  applies each row to its own copy of rtl/ and runs the row's test,
      which must fail for the mutant to count as killed.
"""

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]
SEED = "malambo-rx mutants"

# Fault operators, tried in a seeded order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" >>> ", " >> "),
    (r"~", ""),
]

CONTROL = re.compile(r"\bif\s*\(|\bcase\b|state|valid|ready|ptr|count|busy|enable|full|empty|last|first|done|pending|owner|free")
SKIP = re.compile(r"^\s*(//|\*|`|input|output|wire\s*\[|reg\s*\[|localparam|parameter|module|endmodule|\.)")


def unit_tests():
    """pytest target of each unit's own tests."""
    return {unit: f"dv/units/{unit}" for unit in UNITS}


UNITS = ["ctl", "fe", "sync", "cp", "fft", "map", "ls", "tfit", "ffit", "eq", "llr"]


def candidates(units):
    rows = []
    for unit in units:
        for path in sorted((REPO / "rtl" / unit).glob("*.v")):
            text = path.read_text().splitlines()
            if any("generated" in line.lower() for line in text[:6]):
                continue
            for number, line in enumerate(text, 1):
                if SKIP.match(line) or not line.strip():
                    continue
                code = line.split("//")[0]
                if not any(re.search(pattern, code) for pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((unit, str(path.relative_to(REPO)), number, kind))
    return rows


def shuf(items, count, salt):
    """Pick count items with coreutils shuf and a fixed random source."""
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((SEED + salt).encode() * 4096)
        source_path = source.name
    text = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source_path}"],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    os.unlink(source_path)
    return [items[int(i)] for i in out]


def mutate(line, rng):
    code, _, comment = line.partition("//")
    order = list(range(len(OPERATORS)))
    rng.shuffle(order)
    for index in order:
        pattern, replacement = OPERATORS[index]
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + (("//" + comment) if comment else "")
    return None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# " + "=" * 76 + "\n")
        handle.write("# mutants.tsv : deliberate test bugs, one line each\n")
        handle.write("# " + "=" * 76 + "\n")
        handle.write("# Written by scripts/mutants.py draw. Every row is a deliberate fault\n")
        handle.write("# applied only to a copy of rtl/ by scripts/mutants.py run.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.units) if (c[1], str(c[2])) not in taken]
    control = [c for c in pool if c[3] == "control"]
    data = [c for c in pool if c[3] == "data"]
    salt = str(len(rows))
    picks = shuf(control, args.count // 2, "c" + salt) + shuf(data, args.count - args.count // 2, "d" + salt)
    rng = random.Random(SEED + salt)
    tests = unit_tests()
    for unit, path, number, kind in picks:
        line = (REPO / path).read_text().splitlines()[number - 1]
        new = mutate(line, rng)
        if new is None or new == line:
            continue
        rows.append(
            {
                "id": f"M{max([int(r['id'][1:]) for r in rows] + [0]) + 1:02d}",
                "unit": unit,
                "file": path,
                "line": str(number),
                "kind": kind,
                "old": line.strip(),
                "new": new.strip(),
                "test": tests[unit],
                "waiver": "",
            }
        )
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows")


def locate(lines, row):
    """Index of the row's line: its own number, or the one unique line with its text after edits above it."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def builds(rtl, unit):
    """Whether the mutated unit still elaborates in Verilator with both parameter sets."""
    files = []
    for listing in (rtl / "common" / "common.f", rtl / unit / f"{unit}.f"):
        for line in listing.read_text().splitlines():
            line = line.split("//")[0].strip()
            if line:
                files.append(str(rtl / line))
    for params in (["-GNUM_ANT=4", "-GNUM_LAYER=2", "-GFFT_LOG2_MAX=12"], ["-GNUM_ANT=2", "-GNUM_LAYER=1", "-GFFT_LOG2_MAX=11"]):
        top = rtl / unit / f"mrx_{unit}.v"
        header = top.read_text()
        flags = [p for p in params if p[2:].split("=")[0] in header]
        result = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", f"-I{rtl / 'common'}", *flags,
             "--top-module", f"mrx_{unit}", *files],
            capture_output=True,
            text=True,
            timeout=300,
        )
        if result.returncode != 0:
            return False
    return True


def run_one(row, units):
    work = Path(tempfile.mkdtemp(prefix=f"mrx_{row['id']}_", dir=os.environ.get("TMPDIR", "/tmp")))
    rtl = work / "rtl"
    shutil.copytree(REPO / "rtl", rtl)
    target = rtl / Path(row["file"]).relative_to("rtl")
    if not target.exists():
        shutil.rmtree(work)
        return row["id"], "line gone"
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        shutil.rmtree(work)
        return row["id"], "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    if not builds(rtl, row["unit"]):
        shutil.rmtree(work, ignore_errors=True)
        return row["id"], "build error"
    env = dict(os.environ, MRX_RTL=str(rtl), MRX_BUILD=str(work / "build"))
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-rf", "-p", "no:cacheprovider", row["test"]],
            cwd=REPO,
            env=env,
            capture_output=True,
            text=True,
            timeout=1800,
        )
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill: only the testbench's cycle watchdog counts
        shutil.rmtree(work, ignore_errors=True)
        return row["id"], "timeout"
    shutil.rmtree(work, ignore_errors=True)
    tail = result.stdout.strip().splitlines()[-1:] or [""]
    if "error" in tail[0] and "failed" not in tail[0]:
        return row["id"], "build error"
    if result.returncode == 0:
        return row["id"], "survived"
    failed = [line.split()[1] for line in result.stdout.splitlines() if line.startswith("FAILED ")]
    return row["id"], "killed by " + failed[0] if failed else "killed"


def prune(args):
    """Drop the rows whose line is gone from the RTL, the one reason a row may leave."""
    kept = []
    for row in read_table():
        path = REPO / row["file"]
        if path.exists() and locate(path.read_text().splitlines(), row) is not None:
            kept.append(row)
        else:
            print(f"mutants: {row['id']} leaves the table, its line is gone")
    write_table(kept)
    return 0


def run(args):
    rows = [row for row in read_table() if row["unit"] in args.units]
    if not rows:
        print("mutants: no rows for the selected units")
        return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(pool.map(lambda row: run_one(row, args.units), rows))
    survivors = 0
    for row in rows:
        status = results[row["id"]]
        waived = bool(row["waiver"])
        print(f"{row['id']}\t{row['unit']}\t{status}{' (waived: ' + row['waiver'] + ')' if waived and not status.startswith('killed') else ''}")
        if args.record and status.startswith("killed by ") and "::" not in row["test"]:
            row["test"] = status[len("killed by "):]
        if status == "survived" and not waived:
            survivors += 1
        if status == "timeout":
            print(f"mutants: {row['id']} timed out, which is no kill")
            survivors += 1
        if status in ("build error", "line gone"):
            print(f"mutants: {row['id']} is {status} and must leave the table")
            survivors += 1
    killed = sum(1 for status in results.values() if status.startswith("killed"))
    if args.record:
        # Narrow each folder entry to the test case that killed the mutant
        recorded = {row["id"]: row for row in rows}
        write_table([recorded.get(row["id"], row) for row in read_table()])
    print(f"mutants: {killed} killed, {survivors} unresolved, {len(rows)} run")
    return 1 if survivors else 0


def prove(args):
    """Equivalence of a mutated module with the original by eqy."""
    row = next(r for r in read_table() if r["id"] == args.id)
    work = REPO / "build" / "eqy" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    source = REPO / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        print(f"mutants: {row['id']} line gone")
        return 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    (work / "gate.v").write_text("".join(lines))
    module = re.search(r"^module\s+(\w+)", source.read_text(), re.M).group(1)
    others = " ".join(str(p) for p in sorted((REPO / "rtl" / "common").glob("*.v")))
    declared = [name for name in ("NUM_ANT", "NUM_LAYER", "FFT_LOG2_MAX") if re.search(rf"parameter[^;]*\b{name}\b", source.read_text())]
    values = {"NUM_ANT": 4, "NUM_LAYER": 2, "FFT_LOG2_MAX": 12}
    params = ("chparam " + " ".join(f"-set {name} {values[name]}" for name in declared) + " " + module) if declared else ""
    side = "read_verilog -I{inc} {others} {design}\n" + params + "\nprep -top " + module + "\n"
    config = "[gold]\n" + side.format(inc=REPO / "rtl" / "common", others=others, design=source)
    config += "\n[gate]\n" + side.format(inc=REPO / "rtl" / "common", others=others, design=work / "gate.v")
    config += "\n[strategy sat]\nuse sat\ndepth 5\n"
    (work / "prove.eqy").write_text(config)
    result = subprocess.run(["eqy", "-f", "prove.eqy"], cwd=work, capture_output=True, text=True)
    print(result.stdout.strip().splitlines()[-1] if result.stdout else result.stderr)
    return 0 if "DONE (PASS" in result.stdout else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--units", nargs="+", default=UNITS)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="+", default=UNITS)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--record", action="store_true", help="write the killing test case into the table")
    sub.add_parser("prune")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("id")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prove":
        return prove(args)
    if args.command == "prune":
        return prune(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
