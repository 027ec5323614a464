#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run the table's active rows on copies of the tree."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ACTIVE = ROOT / "dv" / "mutants" / "active_units.txt"
# A mutant that hangs its bench past this is not killed; the bench needs a cycle watchdog
MUTANT_SECONDS = 900
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Unit of each RTL file and the test target that must catch its faults
UNITS = [
    (r"rtl/engine/msl_mmul", "mmul", "test-mmul"),
    (r"rtl/engine/msl_addsub", "addsub", "test-addsub"),
    (r"rtl/engine/msl_opram", "opram", "test-opram"),
    (r"rtl/engine/msl_scalar", "scalar", "test-scalar"),
    (r"rtl/engine/msl_seq", "seq", "test-seq"),
    (r"rtl/host/msl_regs", "regs", "test-regs"),
    (r"rtl/host/msl_qm", "qm", "test-qm"),
    (r"rtl/host/msl_dma", "dma", "test-dma"),
    (r"rtl/host/msl_entropy", "entropy", "test-entropy"),
    (r"rtl/host/msl_dispatch", "dispatch", "test-dispatch"),
    (r"rtl/host/msl_keystore", "keystore", "test-keystore"),
]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"if \((.*)\)", r"if (!(\1))"),
    (r"~", ""),
    (r"\^", "&"),
]

CONTROL = re.compile(r"state|valid|ready|count|ptr|req|gnt|busy|done|credit|pending|idle|last|stall|lock|grant|flush|abort")
ASSIGN = re.compile(r"(<=|=)")
VERDICT = re.compile(r"^TEST (\S+) (PASS|FAIL)", re.M)


def unit_of(path):
    for prefix, unit, test in UNITS:
        if path.startswith(prefix):
            return unit, test
    return None, None


def mutate(text):
    for pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, text, count=1)
        if count and new != text:
            return new
    return None


def candidates():
    lines = []
    for path in sorted(ROOT.glob("rtl/**/*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        unit, _ = unit_of(rel)
        if unit is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//", 1)[0].strip()
            if not code or code.startswith(("input", "output", "logic", "localparam", "parameter", "module", "import", "typedef")):
                continue
            if not ASSIGN.search(code) and not code.startswith("if"):
                continue
            if mutate(code) is None:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            lines.append((rel, number, kind))
    return lines


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def draw(args):
    rows = [r for r in read_table() if r["id"] not in set(args.drop)]
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken]
    picked = []
    kinds = (args.kind,) if args.kind else ("control", "data")
    for kind in kinds:
        subset = [f"{f}:{n}" for f, n, k in pool if k == kind]
        drawn = subprocess.run(
            ["shuf", "-n", str(args.count // len(kinds)), "--random-source", "/dev/zero" if args.zero_seed else "/dev/urandom"],
            input="\n".join(subset), capture_output=True, text=True, check=True).stdout.split()
        picked += [(d, kind) for d in drawn]
    next_id = max((int(r["id"]) for r in rows), default=0) + 1
    for location, kind in picked:
        rel, number = location.rsplit(":", 1)
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        unit, test = unit_of(rel)
        rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": rel, "line": number,
                     "old": text.strip(), "new": mutate(text.strip()), "test": test})
        next_id += 1
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the tree, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")


def run_one(row, build, baseline, make_jobs=2):
    work = Path(build) / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts", "syn", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item)
        elif source.exists():
            shutil.copy2(source, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # An edit above the line moves it; the nearest line with the same text is taken
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        matches = [i for i in matches if abs(i - index) <= 40]
        if not matches:
            return row, "FAIL line gone, the row must be redrawn"
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    process = subprocess.Popen(["make", "--no-print-directory", row["test"], "BUILD=build", f"JOBS={make_jobs}"],
                               cwd=work, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                               start_new_session=True)
    try:
        returncode = process.wait(timeout=MUTANT_SECONDS)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return row, f"FAIL wall-clock time-out after {MUTANT_SECONDS} s, not a kill"
    log = work / "build" / "logs" / f"{row['test']}.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    verdicts = dict(VERDICT.findall(text))
    if not verdicts:
        return row, f"FAIL no verdict (make exit {returncode})"
    build_logs = "".join(p.read_text(errors="replace") for p in (work / "build").rglob("*build*.log"))
    compile_error = r"%Error: \S+\.sv:\d+:\d+:|%Error: Exiting due to|^\S+\.(cpp|h):\d+:\d+: error:"
    if re.search(compile_error, text + build_logs, re.M) or "exit status 127" in text:
        return row, "FAIL mutant does not build, the row must be replaced"
    newly_failed = sorted(n for n, v in verdicts.items() if v == "FAIL" and baseline.get(n) != "FAIL")
    if newly_failed:
        return row, f"PASS killed by {newly_failed[0]}"
    return row, "FAIL survived"


def baseline_verdicts(test, build):
    """Verdicts of the unmutated tree: the CI log when present, else a fresh run."""
    log = Path(os.environ.get("BUILD", "build")) / "logs" / f"{test}.log"
    if not log.exists():
        subprocess.run(["make", "--no-print-directory", test, f"BUILD={build}/baseline"], cwd=ROOT,
                       capture_output=True, text=True)
        log = Path(build) / "baseline" / "logs" / f"{test}.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    return dict(VERDICT.findall(text))


def active_rows():
    active = set()
    if ACTIVE.exists():
        active = {l.split("#", 1)[0].strip() for l in ACTIVE.read_text().splitlines()} - {""}
    return [r for r in read_table() if r["unit"] in active]


def run(args):
    selected = active_rows()
    if args.ids:
        known = {r["id"] for r in selected}
        for missing in sorted(set(args.ids) - known):
            print(f"TEST mutant-{missing} FAIL no active row with this id")
        selected = [r for r in selected if r["id"] in args.ids]
    if not selected:
        print("TEST mutants FAIL no active mutant rows")
        return
    baselines = {test: baseline_verdicts(test, args.build) for test in sorted({r["test"] for r in selected})}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = pool.map(lambda r: run_one(r, args.build, baselines[r["test"]], args.make_jobs), selected)
        for row, verdict in runs:
            print(f"TEST mutant-{row['id']}-{row['unit']} {verdict}")


def rules(args):
    """Make rules with one goal per active row, each after the run of its own bench."""
    selected = active_rows()
    if not selected:
        print("CI_MUTANT_LOGS := mutants")
        print("ci-mutants:\n\t@scripts/run_test.sh mutants python3 scripts/mutants.py run")
        return
    print(f"CI_MUTANT_LOGS := {' '.join('mutant-' + r['id'] for r in selected)}")
    for row in selected:
        print(f"ci-mutant-{row['id']}: {row['test']}")
        print(f"\t@scripts/run_test.sh mutant-{row['id']} python3 scripts/mutants.py run --build $(BUILD)/mutants "
              f"--jobs 1 --make-jobs $(JOBS) --ids {row['id']}")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--zero-seed", action="store_true")
    d.add_argument("--drop", nargs="*", default=[], help="ids of rows that do not build or whose line is gone")
    d.add_argument("--kind", choices=("control", "data"), help="draw replacement rows of one kind")
    r = sub.add_parser("run")
    r.add_argument("--build", default="build/mutants")
    r.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    r.add_argument("--make-jobs", type=int, default=2, help="Verilator build jobs of each mutant")
    r.add_argument("--ids", nargs="*", help="run only these rows")
    sub.add_parser("rules")
    args = parser.parse_args()
    {"draw": draw, "run": run, "rules": rules}[args.command](args)


if __name__ == "__main__":
    main()
