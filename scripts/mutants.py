#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL fault mutants
# ============================================================================

import argparse
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[1]
RTL = REPO / "rtl"
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
LEFT = REPO / "dv" / "mutants" / "left.tsv"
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
        handle.write("# Rows are drawn by scripts/mutants.py draw. Every row is a deliberate fault\n")
        handle.write("# applied only to a copy of rtl/ by scripts/mutants.py run, and its test is\n")
        handle.write("# the one pytest node that must fail on that copy.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_left():
    """Rows that left the table, as (file, old text), with the reason of each."""
    left = []
    if LEFT.exists():
        for line in LEFT.read_text().splitlines():
            if line and not line.startswith("#"):
                fields = line.split("\t")
                left.append((fields[1], fields[2]))
    return left


def left_ids():
    if not LEFT.exists():
        return []
    return [line.split("\t")[0] for line in LEFT.read_text().splitlines() if line and not line.startswith("#")]


def draw(args):
    rows = read_table()
    # Rows are matched by where their text is now, as lines move between draws
    taken = set()
    for row in rows:
        path, index = find(RTL, row)
        if path is not None:
            taken.add((str(path.relative_to(REPO)), str(index + 1)))

    # A line whose row left the table because its fault does not build is not drawn again
    left = read_left()
    pool = [c for c in candidates(args.units) if (c[1], str(c[2])) not in taken
            and (c[1], (REPO / c[1]).read_text().splitlines()[c[2] - 1].strip()) not in left]
    control = [c for c in pool if c[3] == "control"]
    data = [c for c in pool if c[3] == "data"]
    salt = str(len(rows) + len(left))
    if args.fill:
        # Refill to a number of live rows, half of them in control logic
        live = [row for row in rows if find(RTL, row)[0] is not None]
        live_control = sum(1 for row in live if row["kind"] == "control")
        missing = max(0, args.fill - len(live))
        control_count = min(missing, max(0, args.fill // 2 - live_control))
        print(f"mutants: {len(live)} live rows ({live_control} control), drawing {missing}")
    else:
        missing = args.count
        control_count = args.count // 2
    picks = shuf(control, control_count, "c" + salt) + shuf(data, missing - control_count, "d" + salt)
    rng = random.Random(SEED + salt)
    tests = unit_tests()
    for unit, path, number, kind in picks:
        line = (REPO / path).read_text().splitlines()[number - 1]
        new = mutate(line, rng)
        if new is None or new == line:
            continue
        rows.append(
            {
                "id": f"M{max([int(r['id'][1:]) for r in rows] + [int(i[1:]) for i in left_ids()] + [0]) + 1:02d}",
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
    """Index of the row's line, found by its old text. The recorded number
    only breaks a tie between identical lines."""
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]
    index = int(row["line"]) - 1
    return index if index in matches else None


def find(rtl, row):
    """File and line index of the row's text under rtl. A line that left its
    file, when a module was split, is looked for once in every other file of
    the unit and must be found there exactly once."""
    path = rtl / Path(row["file"]).relative_to("rtl")
    if path.exists():
        index = locate(path.read_text().splitlines(keepends=True), row)
        if index is not None:
            return path, index
    found = []
    for other in sorted((rtl / row["unit"]).glob("*.v")):
        if other != path:
            lines = other.read_text().splitlines()
            found += [(other, i) for i, line in enumerate(lines) if line.strip() == row["old"]]
    return found[0] if len(found) == 1 else (None, None)


def apply(rtl, row):
    """Write the row's fault into the copy of rtl/ at rtl; the file changed, or None."""
    path, index = find(rtl, row)
    if path is None:
        return None
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return path


# ----------------------------------------------------------------------------
# Campaign
# ----------------------------------------------------------------------------
def results(runs):
    """Test count and failing cocotb tests of every results file under runs."""
    counts = []
    for path in sorted(Path(runs).glob("*/run_*/*.xml")):
        tests = 0
        failing = []
        for case in ElementTree.parse(path).getroot().iter("testcase"):
            tests += 1
            failure = case.find("failure")
            # Tests left unrun after the first failure are scored as failing
            if failure is not None and failure.get("type") == "RegressionTerminated":
                continue
            if failure is not None or case.find("error") is not None:
                failing.append(case.get("name"))
        counts.append((tests, failing))
    return counts


def compiled(build, path):
    """Whether a Verilator build or a netlist synthesis under build read the file at path."""
    listings = list(Path(build).glob("sim/*/*__verFiles.dat")) + list(Path(build).glob("netlist/*.sources"))
    return any(str(path) in listing.read_text() for listing in listings)


def pytest_node(node, rtl, build, runs, timeout, build_jobs, extra_env=None):
    """Run one pytest node. Each process of the run may spend timeout seconds
    of processor time. The wall-time limit, twelve times that, only catches a
    run that waits without computing, as a run at a low priority beside other
    work can be slowed many times over."""
    env = dict(os.environ, MRX_RTL=str(rtl), MRX_BUILD=str(build), MRX_RUN_DIR=str(runs), MRX_BUILD_JOBS=str(build_jobs))
    env.update(extra_env or {})
    command = ["prlimit", f"--cpu={timeout}", sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               "-p", "no:xdist", node]
    process = subprocess.Popen(command, cwd=REPO, env=env, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                               start_new_session=True)
    # A new session gets a scheduler group of its own at nice 0 where the
    # kernel groups by session, which would let each run take as much time
    # as the whole make test. The group is given the campaign's own nice.
    try:
        Path(f"/proc/{process.pid}/autogroup").write_text(f"{os.nice(0)}\n")
    except OSError:
        pass
    try:
        stdout, stderr = process.communicate(timeout=12 * timeout)
    except subprocess.TimeoutExpired:
        # The simulator is a grandchild, so the whole session is stopped
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, stdout[-3000:] + stderr[-2000:]


def verdict(returncode, runs):
    """Outcome of one pytest run, from the cocotb results files it left.
    Only a failing cocotb test (a check, an assertion or the cycle watchdog)
    is a failure of the design; anything else is an error of the run."""
    if returncode is None:
        return "timeout", []
    counts = results(runs)
    if not counts or any(tests == 0 for tests, _ in counts):
        return "no results", []
    failing = [name for _, names in counts for name in names]
    if failing:
        return "failed", failing
    return ("passed" if returncode == 0 else "error"), []


def collect_marked(nodes):
    command = [sys.executable, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider", "-p", "no:xdist",
               "-m", "xfail or skip or skipif", *nodes]
    return subprocess.run(command, cwd=REPO, capture_output=True, text=True)


def collect(nodes):
    """The nodes that carry an xfail or skip mark, whose failure would count
    as a kill although they fail on the unmutated RTL as well, and the nodes
    that pytest does not find."""
    missing = []
    result = collect_marked(nodes)
    if "not found" in result.stdout + result.stderr:
        with ThreadPoolExecutor(max_workers=4) as pool:
            alone = dict(zip(nodes, pool.map(lambda node: collect_marked([node]), nodes)))
        missing = [node for node in nodes if "not found" in alone[node].stdout + alone[node].stderr]
        result = collect_marked([node for node in nodes if node not in missing])
    if result.returncode not in (0, 5):
        raise SystemExit(f"mutants: collection of the killing tests failed\n{result.stdout}{result.stderr}")
    marked = {line.strip() for line in result.stdout.splitlines() if "::" in line}
    return sorted(marked), missing


def baseline(node, args):
    """The killing test on the unmutated RTL, with the models of make test."""
    work = Path(tempfile.mkdtemp(prefix="mrx_base_", dir=os.environ.get("TMPDIR", "/tmp")))
    began = time.monotonic()
    returncode, output = pytest_node(node, RTL, REPO / "build", work, args.timeout, args.build_jobs)
    outcome, _ = verdict(returncode, work)
    shutil.rmtree(work, ignore_errors=True)
    return node, outcome, time.monotonic() - began, output


def mutant(row, args):
    work = Path(tempfile.mkdtemp(prefix=f"mrx_{row['id']}_", dir=os.environ.get("TMPDIR", "/tmp")))
    began = time.monotonic()
    try:
        rtl = work / "rtl"
        shutil.copytree(RTL, rtl)
        target = apply(rtl, row)
        if target is None:
            return row["id"], "line gone", 0.0, ""
        # One failing cocotb test is a kill, so the run stops at the first
        returncode, output = pytest_node(row["test"], rtl, work / "build", work / "runs", args.timeout, args.build_jobs,
                                         {"COCOTB_MAX_FAILURES": "1"})
        outcome, failing = verdict(returncode, work / "runs")
        if outcome in ("failed", "passed") and not compiled(work / "build", target):
            outcome = "not compiled"
        if outcome == "failed":
            output = "failing: " + ", ".join(failing)
        status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
        return row["id"], status, time.monotonic() - began, output
    finally:
        shutil.rmtree(work, ignore_errors=True)


def read_listed():
    """Survivors listed in dv/mutants/known_survivors.tsv, by id, with their reasons."""
    path = REPO / "dv" / "mutants" / "known_survivors.tsv"
    listed = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            row_id, reason = line.split("\t", 1)
            listed[row_id] = reason
    return listed


def locations(rows):
    """Report every row whose line moved, and return the rows that cannot run with their reasons."""
    problems = {}
    for row in rows:
        path, index = find(RTL, row)
        if path is None:
            problems[row["id"]] = f"line not found in {row['file']} or once elsewhere in rtl/{row['unit']}"
            continue
        if not row["waiver"] and "::" not in row["test"]:
            problems[row["id"]] = f"names no single test ({row['test']})"
        if path != RTL / Path(row["file"]).relative_to("rtl"):
            print(f"mutants: {row['id']} moved from {row['file']} line {row['line']} to {path.relative_to(REPO)} line {index + 1}")
        elif index + 1 != int(row["line"]):
            print(f"mutants: {row['id']} moved from {row['file']} line {row['line']} to line {index + 1}")
    return problems


def check(args):
    """Where every row's line is now, without running anything."""
    rows = read_table()
    problems = locations(rows)
    for row_id, reason in problems.items():
        print(f"mutants: {row_id} cannot run, {reason}")
    live = len(rows) - sum(1 for reason in problems.values() if reason.startswith("line not found"))
    print(f"mutants: {len(rows)} rows, {live} live, {len(problems)} that cannot run")
    return 1 if problems else 0


def run(args):
    rows = [row for row in read_table() if row["unit"] in args.units and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("mutants: no rows selected")
        return 1

    # Rows that cannot run are listed and count as unresolved
    problems = locations(rows)
    waived = [row for row in rows if row["waiver"] and row["id"] not in problems]
    argued = [row for row in waived if not row["waiver"].startswith("proved equivalent by eqy")]
    active = [row for row in rows if not row["waiver"] and row["id"] not in problems]
    nodes = sorted({row["test"] for row in active})
    marked, missing = collect(nodes)
    for row in active:
        if row["test"] in marked:
            problems[row["id"]] = f"{row['test']} is marked xfail or skip, so its failure is no kill"
        if row["test"] in missing:
            problems[row["id"]] = f"{row['test']} is not found by pytest"
    active = [row for row in active if row["id"] not in problems]

    began = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        mutant_jobs = [pool.submit(mutant, row, args) for row in active]
        baseline_jobs = [pool.submit(baseline, node, args) for node in nodes] if args.baseline else []
        outcomes = {job.result()[0]: job.result()[1:] for job in mutant_jobs}
        clean = {job.result()[0]: job.result()[1:] for job in baseline_jobs}

    # Survivors still waiting for a test stay listed as known issues, apart from the waivers
    listed = read_listed()

    # Report
    unresolved = 0
    survivors = 0
    print(f"{'id':<5} {'unit':<5} {'outcome':<13} {'time':>6}  test")
    for row in rows:
        if row["id"] in problems:
            unresolved += 1
            print(f"{row['id']:<5} {row['unit']:<5} {'not run':<13} {'':>6}  {problems[row['id']]}")
            continue
        if row["waiver"]:
            print(f"{row['id']:<5} {row['unit']:<5} {'waived':<13} {'':>6}  {row['waiver']}")
            continue
        status, seconds, output = outcomes[row["id"]]
        print(f"{row['id']:<5} {row['unit']:<5} {status:<13} {seconds:6.0f}  {row['test']}")
        if status == "killed":
            print(f"      | {output}")
        elif status == "survived" and row["id"] in listed:
            survivors += 1
            print(f"      | known issue: {listed[row['id']]}")
        else:
            unresolved += 1
            if status != "survived":
                print("\n".join("      | " + line for line in output.strip().splitlines()[-15:]))
    for node in clean:
        status, seconds, output = clean[node]
        if status != "passed":
            unresolved += 1
            print(f"mutants: {node} does not pass on the unmutated RTL ({status}), so its kills do not count")
            print("\n".join("      | " + line for line in output.strip().splitlines()[-15:]))
    if len(argued) > 2:
        unresolved += 1
        print(f"mutants: {len(argued)} rows are waived without a proof, at most two may be")
    killed = sum(1 for status, _, _ in outcomes.values() if status == "killed")
    print(
        f"mutants: {killed} killed, {len(waived)} waived or proved equivalent, "
        f"{survivors} survived and listed as known issues, {unresolved} unresolved, "
        f"{len(rows)} rows, {time.monotonic() - began:.0f} s"
    )
    return 1 if unresolved else 0


def prune(args):
    """Drop the rows whose line is gone from the RTL, the one reason a row may leave."""
    kept = []
    for row in read_table():
        anywhere = [path for path in (RTL / row["unit"]).glob("*.v")
                    if any(line.strip() == row["old"] for line in path.read_text().splitlines())]
        if anywhere:
            kept.append(row)
            if find(RTL, row)[0] is None:
                print(f"mutants: {row['id']} matches several lines, give its line number")
        else:
            print(f"mutants: {row['id']} leaves the table, its line is gone")
    write_table(kept)
    return 0


def prove(args):
    """Equivalence of a mutated unit with the original by eqy."""
    row = next(r for r in read_table() if r["id"] == args.id)
    work = REPO / "build" / "eqy" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    (work / "rtl").mkdir(parents=True)
    shutil.copytree(RTL, work / "rtl", dirs_exist_ok=True)
    target = apply(work / "rtl", row)
    if target is None:
        print(f"mutants: {row['id']} line not found")
        return 1
    source = RTL / target.relative_to(work / "rtl")
    module = re.search(r"^module\s+(\w+)", source.read_text(), re.M).group(1)
    declared = [name for name in ("NUM_ANT", "NUM_LAYER", "FFT_LOG2_MAX") if re.search(rf"parameter[^;]*\b{name}\b", source.read_text())]
    values = {"NUM_ANT": 4, "NUM_LAYER": 2, "FFT_LOG2_MAX": 12}
    params = ("chparam " + " ".join(f"-set {name} {values[name]}" for name in declared) + " " + module) if declared else ""

    def side(rtl):
        files = []
        for listing in ("common/common.f", f"{row['unit']}/{row['unit']}.f"):
            for line in (rtl / listing).read_text().splitlines():
                line = line.split("//")[0].strip()
                if line.endswith(".v") and str(rtl / line) not in files:
                    files.append(str(rtl / line))
        return f"read_verilog -I{rtl / 'common'} {' '.join(files)}\n{params}\nprep -top {module}\n"

    config = "[gold]\n" + side(RTL) + "\n[gate]\n" + side(work / "rtl")
    # A net named here is not a cut point, so the proof reaches the flops it feeds
    if args.nomatch:
        config += f"\n[match {module}]\n" + "".join(f"gold-nomatch {n}\ngate-nomatch {n}\n" for n in args.nomatch)
    config += "\n[strategy sat]\nuse sat\ndepth 5\n"
    (work / "prove.eqy").write_text(config)
    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "prove.eqy"], cwd=work, capture_output=True, text=True)
    print(result.stdout.strip().splitlines()[-1] if result.stdout else result.stderr)
    return 0 if "DONE (PASS" in result.stdout else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--fill", type=int, default=0, help="draw only as many rows as keep this many live rows")
    draw_parser.add_argument("--units", nargs="+", default=UNITS)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="+", default=UNITS)
    run_parser.add_argument("--ids", nargs="+", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--build-jobs", type=int, default=1)
    run_parser.add_argument("--timeout", type=int, default=300, help="processor-time limit of each process of a test run in seconds")
    run_parser.add_argument("--baseline", action="store_true", help="also run every killing test on the unmutated RTL")
    sub.add_parser("prune")
    sub.add_parser("check")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("id")
    prove_parser.add_argument("--nomatch", nargs="+", default=[], help="nets left unmatched between gold and gate")
    prove_parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prove":
        return prove(args)
    if args.command == "prune":
        return prune(args)
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
