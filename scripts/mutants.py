#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run the table's active rows on copies of the tree."""
import argparse
import concurrent.futures
import csv
import ctypes
import filecmp
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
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
    header = [l for l in TABLE.read_text().splitlines(keepends=True) if l.startswith("#")] if TABLE.exists() else []
    with TABLE.open("w", newline="") as handle:
        handle.write("".join(header) or "# Deliberate test bugs: each row is a one-line fault applied to a copy of the tree, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")


def copy_mutated(row, work, items=("rtl", "dv", "scripts", "syn", "Makefile")):
    """Copy the tree into work and apply the row; False when its line is gone."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in items:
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
            return False
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def build_failure(work, text):
    build_logs = "".join(p.read_text(errors="replace") for p in (work / "build").rglob("*build*.log"))
    compile_error = r"%Error: \S+\.sv:\d+:\d+:|%Error: Exiting due to|^\S+\.(cpp|h):\d+:\d+: error:"
    return bool(re.search(compile_error, text + build_logs, re.M)) or "exit status 127" in text


def adopt_orphans():
    """Become the parent of the processes of a stopped bench, so that their time is counted here."""
    try:
        ctypes.CDLL(None, use_errno=True).prctl(36, 1, 0, 0, 0)  # PR_SET_CHILD_SUBREAPER
    except (OSError, AttributeError):
        pass


def stop_group(group):
    """Kill a process group and reap all of it; the user and system seconds of what was reaped."""
    try:
        os.killpg(group, signal.SIGKILL)
    except ProcessLookupError:
        return 0.0
    seconds = 0.0
    while True:
        try:
            _, _, usage = os.wait4(-group, 0)
        except ChildProcessError:
            return seconds
        seconds += usage.ru_utime + usage.ru_stime


def cache_counts(path):
    """Hits and calls in a ccache statistics log."""
    if not path.exists():
        return 0, 0
    calls = path.read_text(errors="replace").split("\n# ")
    hits = sum(1 for c in calls if "direct_cache_hit" in c or "preprocessed_cache_hit" in c)
    return hits, sum(1 for c in calls if c.strip())


class TreeVerdicts:
    """Verdicts of the unmutated tree's run of one bench, read from its log as they come."""

    def __init__(self, test, build, beside):
        self.log = Path(os.environ.get("BUILD", "build")) / "logs" / f"{test}.log"
        self.times = self.log.with_suffix(".time")
        if not beside and not self.log.exists():
            subprocess.run(["make", "--no-print-directory", test, f"BUILD={build}/baseline"], cwd=ROOT,
                           capture_output=True, text=True)
            self.log = Path(build) / "baseline" / "logs" / f"{test}.log"
            self.times = self.log.with_suffix(".time")
        self.beside = beside

    def finished(self):
        if not self.beside:
            return True
        return self.times.exists() and self.times.stat().st_size > 0

    def verdict(self, name):
        """PASS or FAIL of a case on the tree, None while the tree's run has not reached it."""
        done = self.finished()
        text = self.log.read_text(errors="replace") if self.log.exists() else ""
        verdicts = dict(VERDICT.findall(text))
        if name in verdicts:
            return verdicts[name]
        return "PASS" if done else None


def same_model(work):
    """True when the copy's one Verilator model equals the tree's in every generated C++ file."""
    listings = list((work / "build").rglob("*__verFiles.dat"))
    if len(listings) != 1:
        return False
    copy_dir = listings[0].parent
    tree_dir = ROOT / os.environ.get("BUILD", "build") / copy_dir.relative_to(work / "build")
    names = sorted(p.name for p in copy_dir.iterdir() if p.suffix in (".cpp", ".h"))
    tree_names = sorted(p.name for p in tree_dir.iterdir() if p.suffix in (".cpp", ".h")) if tree_dir.is_dir() else []
    if not names or names != tree_names:
        return False
    return all(filecmp.cmp(copy_dir / n, tree_dir / n, shallow=False) for n in names)


def run_one(row, build, tree, make_jobs=2):
    """Run the row's bench on its copy and stop it at the first case that fails there and not on the tree."""
    work = Path(build) / f"m{row['id']}"
    if not copy_mutated(row, work):
        return row, "FAIL line gone, the row must be redrawn"
    log = work / "build" / "logs" / f"{row['test']}.log"

    # Line-buffered output from every process of the bench, so a verdict reaches the log when it is printed
    environment = dict(os.environ, PYTHONUNBUFFERED="1")
    cache_log = (work / "ccache.log").resolve()
    if environment.get("OBJCACHE"):
        environment["CCACHE_STATSLOG"] = str(cache_log)

    # JOBS reaches the copy's make from the environment, as it reaches the tree's build in CI. On the
    # command line it would override the Makefile's per-target JOBS. Where Verilator groups its
    # output files, another -j splits the model differently, and every object misses the cache.
    environment.update(JOBS=str(make_jobs), PWD=str(work.resolve()))
    command = ["make", "--no-print-directory", row["test"], "BUILD=build"]
    process = subprocess.Popen(["stdbuf", "-oL", "-eL"] + command, cwd=work, env=environment,
                               stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, start_new_session=True)
    deadline = time.monotonic() + MUTANT_SECONDS
    killed_by = None
    returncode = None
    seconds = 0.0

    # A case that fails on the copy is a kill once the tree has passed it. The tree's own run
    # can still be going, so an undecided case is looked at again every second.
    def first_kill():
        text = log.read_text(errors="replace") if log.exists() else ""
        for name, verdict in VERDICT.findall(text):
            if verdict == "FAIL" and tree.verdict(name) == "PASS":
                return name
        return None

    # The same model in the same bench gives the tree's verdicts, so its run is not repeated
    compared = False
    while returncode is None:
        time.sleep(1)
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            returncode = os.waitstatus_to_exitcode(status)
            process.returncode = returncode
            seconds = usage.ru_utime + usage.ru_stime + stop_group(process.pid)
        if returncode is None and not compared and list((work / "build").rglob("*__verFiles.dat")):
            compared = True
            if same_model(work):
                seconds = stop_group(process.pid)
                return row, f"FAIL survived, its model is byte-identical to the tree's, bench not run ({seconds:.0f} CPU-s)"
        killed_by = first_kill() if returncode is None else None
        if returncode is None and (killed_by or time.monotonic() > deadline):
            seconds = stop_group(process.pid)
            process.returncode = -signal.SIGKILL
            break
    cpu = f"{seconds:.0f} CPU-s"
    hits, compiles = cache_counts(cache_log)
    if compiles:
        cpu += f", {hits} of {compiles} compiles from the cache"
    if killed_by is None and returncode is None:
        return row, f"FAIL wall-clock time-out after {MUTANT_SECONDS} s, not a kill ({cpu})"

    text = log.read_text(errors="replace") if log.exists() else ""
    verdicts = VERDICT.findall(text)
    if not verdicts:
        return row, f"FAIL no verdict (make exit {returncode}, {cpu})"
    if build_failure(work, text):
        return row, f"FAIL does not build, which is no kill ({cpu})"
    while killed_by is None and not tree.finished() and time.monotonic() < deadline:
        killed_by = first_kill()
        time.sleep(1)
    killed_by = killed_by or first_kill()
    if killed_by:
        stopped = ", bench stopped there" if returncode is None else ""
        return row, f"PASS killed by {killed_by}{stopped} ({cpu})"
    if not tree.finished():
        return row, f"FAIL the tree's run of {row['test']} did not end in time, not a kill ({cpu})"
    return row, f"FAIL survived ({cpu})"


def active_rows():
    active = set()
    if ACTIVE.exists():
        active = {l.split("#", 1)[0].strip() for l in ACTIVE.read_text().splitlines()} - {""}
    return [r for r in read_table() if r["unit"] in active]


def use_cache(build):
    """Compiler cache for the copies when the caller has not set one: a copy's objects match the tree's."""
    if "OBJCACHE" in os.environ or not shutil.which("ccache"):
        return
    os.environ["OBJCACHE"] = str(ROOT / "scripts" / "objcache.sh")
    os.environ["CCACHE_PCH_EXTSUM"] = "true"
    os.environ.setdefault("CCACHE_BASEDIR", os.path.commonpath([str(ROOT), str(Path(build).resolve())]))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")


# PROVED ROWS
PROOF_TABLE = ROOT / "dv" / "mutants" / "equiv" / "rows.tsv"


def proved_rows():
    """Ids whose proof settings carry the verdict proved; a table without the column proves nothing."""
    if not PROOF_TABLE.exists():
        return set()
    with PROOF_TABLE.open() as handle:
        entries = csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")
        return {e["id"] for e in entries if (e.get("verdict") or "").strip() == "proved"}


def prove_one(row, build):
    """The row's equivalence proof in place of its bench. Only a passing proof counts."""
    work = Path(build) / f"m{row['id']}"
    work.mkdir(parents=True, exist_ok=True)
    log = work / "proof.log"
    command = [sys.executable, str(Path(__file__).resolve()), "equiv", "--build", str(Path(build) / "equiv"), row["id"]]
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
    deadline = time.monotonic() + MUTANT_SECONDS
    returncode = None
    seconds = 0.0
    while returncode is None and time.monotonic() < deadline:
        time.sleep(1)
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            returncode = os.waitstatus_to_exitcode(status)
            seconds = usage.ru_utime + usage.ru_stime + stop_group(process.pid)
    if returncode is None:
        seconds = stop_group(process.pid)
        return row, f"FAIL proof wall-clock time-out after {MUTANT_SECONDS} s ({seconds:.0f} CPU-s)"
    verdicts = re.findall(r"^TEST \S+ (PASS|FAIL)\b ?(.*)$", log.read_text(errors="replace"), re.M)
    if returncode != 0 or len(verdicts) != 1 or verdicts[0][0] != "PASS":
        reason = verdicts[-1][1] if verdicts else "no verdict"
        return row, f"FAIL proof did not pass (exit {returncode}, {reason}, {seconds:.0f} CPU-s)"
    reason = verdicts[0][1] if "proved equivalent" in verdicts[0][1] else f"proved equivalent, {verdicts[0][1]}"
    return row, f"PASS {reason} ({seconds:.0f} CPU-s)"


def run(args):
    use_cache(args.build)
    adopt_orphans()
    selected = active_rows()
    if args.ids:
        args.ids = [i for entry in args.ids for i in entry.split(",") if i]
        known = {r["id"] for r in selected}
        for missing in sorted(set(args.ids) - known):
            print(f"TEST mutant-{missing} FAIL no active row with this id")
        selected = [r for r in selected if r["id"] in args.ids]
    if not selected:
        print("TEST mutants FAIL no active mutant rows")
        return
    proved = proved_rows()
    benches = sorted({r["test"] for r in selected if r["id"] not in proved})
    trees = {test: TreeVerdicts(test, args.build, args.beside_tree) for test in benches}

    def one(row):
        if row["id"] in proved:
            return prove_one(row, args.build)
        return run_one(row, args.build, trees[row["test"]], args.make_jobs)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(one, selected):
            print(f"TEST mutant-{row['id']}-{row['unit']} {verdict}")


# EQUIVALENCE PROOFS
EQUIV_DIR = ROOT / "dv" / "mutants" / "equiv"
EQUIV_SECONDS = int(os.environ.get("EQUIV_SECONDS", "600"))
EQUIV_MEMORY = 3 * 1024 ** 3
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*$")


def equiv_settings(row_id):
    with (EQUIV_DIR / "rows.tsv").open() as handle:
        for entry in csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"):
            if entry["id"] == row_id:
                return entry
    return None


def limited():
    resource.setrlimit(resource.RLIMIT_AS, (EQUIV_MEMORY, EQUIV_MEMORY))
    os.nice(5)


def tool(command, cwd, log, seconds):
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   preexec_fn=limited, start_new_session=True)
        try:
            return process.wait(timeout=seconds)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def prepare_side(tree, top, name, work, seconds, exposed=True, params=()):
    """Elaborate one copy of the unit flat, with every register as an extra output unless asked not to."""
    script = work / f"{name}.ys"
    overrides = "".join(f" -G {p}" for p in params)
    text = (f"read_slang --top {top}{overrides} -f rtl/msl_pke.f\n"
            f"hierarchy -top {top}\nprep -top {top}\nflatten\nmemory_map\nsetundef -undriven -zero\nopt_clean\nhierarchy -top {top}\n"
            f"tee -q -o {work / (name + '_ports.txt')} portlist\n")
    if exposed:
        text += f"expose -dff w:*\ntee -q -o {work / (name + '_exposed.txt')} portlist\n"
    text += f"rename {top} equiv_{name}\nwrite_rtlil {work / (name + '.il')}\n"
    script.write_text(text)
    return tool(["yosys", "-q", "-s", str(script)], tree, work / f"{name}.log", seconds)


def read_ports(path):
    ports = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("module") or line.strip() == "endmodule":
            continue
        match = PORT.match(line)
        if not match:
            raise ValueError(f"unparsed port line in {path.name}: {line!r}")
        direction, high, low, name = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        ports[name.lstrip("\\")] = (direction, width)
    return ports


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def is_free(name, free):
    return any(name == f or name.startswith(f + "[") or name.startswith(f + ".") for f in free)


def wrapper(ports, exposed, free, checks):
    """Both copies on the same inputs, reset in the first cycle, outputs and registers compared.
    A free input reaches each copy from an input of its own, which the checks relate."""
    inputs = [n for n, (d, _) in ports.items() if d == "input"]
    outputs = [n for n, (d, _) in exposed.items() if d == "output"]
    declared = []
    for n in inputs:
        for name in ([f"ref_{n}", f"mut_{n}"] if is_free(n, free) else [n]):
            declared.append(f"    input wire [{ports[n][1] - 1}:0] {escaped(name)}")
    lines = ["module equiv_top (", ",\n".join(declared), ");"]
    # Every output and register is named after itself, so that a row's checks can use it.
    # A register whose name clashes with a port gets _q appended.
    names = {}
    for name in sorted(outputs, key=lambda n: n not in ports):
        wire = re.sub(r"\W", "_", name)
        while wire in names.values():
            wire += "_q"
        names[name] = wire
        lines.append(f"  wire [{exposed[name][1] - 1}:0] ref_{names[name]}, mut_{names[name]};  // {name}")
    for side in ("ref", "mut"):
        connections = [f".{escaped(n)}({escaped(side + '_' + n if is_free(n, free) else n)})" for n in inputs]
        connections += [f".{escaped(n)}({side}_{names[n]})" for n in outputs]
        lines.append(f"  equiv_{side} {side}_unit (\n    " + ",\n    ".join(connections) + ");")
    lines += ["  reg init = 1'b1;", "  always @(posedge clk) init <= 1'b0;",
              "  always @* if (init) assume (!rst_n);", "  always @* if (!init) begin"]
    lines += [f"    assert (ref_{names[n]} == mut_{names[n]});" for n in outputs if not is_free(n, free)]
    lines.append("  end")
    # Registers without a reset power up alike in both copies, except the free ones
    lines.append("  always @* if (init) begin")
    lines += [f"    assume (ref_{names[n]} == mut_{names[n]});" for n in outputs
              if n not in ports and not is_free(n, free)]
    lines.append("  end")
    if checks:
        lines.append(checks)
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def equiv_one(row, build):
    started = time.monotonic()
    settings = equiv_settings(row["id"])
    if settings is None:
        return "FAIL no proof settings for this row"
    work = (Path(build) / f"m{row['id']}").resolve()
    tree = work / "tree"
    work.mkdir(parents=True, exist_ok=True)
    if not copy_mutated(row, tree, items=("rtl",)):
        return "FAIL line gone, the row must be redrawn"
    top = settings.get("top", "-")
    if top in ("-", "", None):
        top = re.search(r"^module\s+(\w+)", (tree / row["file"]).read_text(), re.M).group(1)
    params = [p for p in (settings.get("params") or "-").split(",") if p != "-"]
    if settings.get("engine") == "sat":
        return matched_one(top, work, tree, params, started)
    free = [f for f in settings["free"].split(",") if f and f != "-"]
    relation = settings.get("relation") or "-"
    relation_text = ""
    if relation != "-":
        if not (EQUIV_DIR / relation).exists():
            return f"FAIL no relation file {relation}"
        relation_text = (EQUIV_DIR / relation).read_text()
    own = EQUIV_DIR / f"m{row['id']}.sv"
    checks = relation_text + (own.read_text() if own.exists() else "")
    verdict = lockstep_one(settings, top, work, tree, free, params, checks, started)
    if not verdict.startswith("PASS"):
        return verdict
    readers = [r for r in (settings.get("readers") or "-").split(",") if r != "-"]
    design = settings.get("fanout") or "-"
    if design != "-":
        registers = [f for f in free if f not in read_ports(work / "ref_ports.txt")]
        found = fanout_one(design, top, free, registers, readers, work)
        if not found.startswith("PASS"):
            return found
        verdict += f", {found[5:]}"

    # Each reader of the free signals must ignore them where the row's invariant does not hold. The
    # relation the top proof asserts on its outputs is assumed on the reader's inputs, word for word.
    for reader in readers:
        part = work / reader
        part.mkdir(parents=True, exist_ok=True)
        own = EQUIV_DIR / f"m{row['id']}_{reader}.sv"
        if not own.exists() and not relation_text:
            return f"FAIL no checks file {own.name} for reader {reader}"
        checks = re.sub(r"\bassert\b", "assume", relation_text) + (own.read_text() if own.exists() else "")
        result = lockstep_one(settings, reader, part, tree, free, params, checks, started, reader=True)
        if not result.startswith("PASS"):
            return f"FAIL reader {reader}: {result[5:]}"
    return verdict + (f", free signals ignored by {', '.join(readers)} where the invariant fails" if readers else "")


# The free registers' bits and their aliases are split into nets of their own, the combinational
# cone behind them is mapped to gates and every gate whose output nothing uses is removed. A gate
# left that reads one of those nets is a reader, and the file of its logic names its module.
# Multipliers stay whole and are kept as readers when anything uses them.
FANOUT_CHECK = """read_slang -f rtl/msl_pke.f {design} --top {shell}
hierarchy -top {shell}
proc
splitnets {wires}
select -set free {names}
select -assert-min 1 @free
select -set cone @free %co*:-$dff,$adff,$dffe,$adffe,$sdff,$sdffe,$sdffce,$aldff,$mem_v2
techmap @cone t:$mul %d
opt_clean
select -set readers @free %x*:+[$nothing] %co1 t:* %i
select @readers
write_rtlil -selected {output}
"""
INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", re.M)


def module_files():
    return {path.stem: path for path in (ROOT / "rtl").rglob("*.sv")}


def instantiated(path, files):
    return {name for name in INSTANCE.findall(path.read_text()) if name in files and name != path.stem}


def inside(top):
    """Modules below top that nothing outside top's own subtree instantiates."""
    files = module_files()
    below, queue = set(), [top]
    while queue:
        for name in instantiated(files[queue.pop()], files) - below:
            below.add(name)
            queue.append(name)
    users = {}
    for name, path in files.items():
        for child in instantiated(path, files):
            users.setdefault(child, set()).add(name)
    return {name for name in below if users.get(name, set()) <= below | {top}}


def fanout_one(design, top, free, registers, readers, work):
    """Every module whose logic reads a free register is top, a module only top holds, or a listed reader."""
    if not registers:
        return "FAIL no free register to trace"
    if not (ROOT / design).exists():
        return f"FAIL no fanout design {design}"
    shell = re.search(r"^module\s+(\w+)", (ROOT / design).read_text(), re.M).group(1)
    part = work / "fanout"
    part.mkdir(parents=True, exist_ok=True)
    output = part / "readers.il"
    output.unlink(missing_ok=True)
    (part / "fanout.ys").write_text(FANOUT_CHECK.format(
        design=design, shell=shell, output=output,
        names=" ".join(f"w:*.{r} w:*.{r}[*" for r in registers),
        wires=" ".join(f"w:*{f}*" for f in free)))
    code = tool(["yosys", "-q", "-l", str(part / "fanout.log"), "-s", str(part / "fanout.ys")], ROOT,
                part / "fanout.out", EQUIV_SECONDS)
    if code != 0 or not output.exists():
        return f"FAIL fanout check ended without a result (exit {code}), see {part / 'fanout.log'}"
    modules = set()
    for cell in re.findall(r"((?:  attribute .*\n)*)  cell ", output.read_text()):
        source = re.search(r'attribute \\src "([^"]*)"', cell)
        if not source:
            return f"FAIL a reader of {', '.join(registers)} has no source, see {output}"
        modules |= {Path(item.split(":")[0]).stem for item in source.group(1).split("|")}
    unproved = sorted(modules - {top} - set(readers) - inside(top))
    if unproved:
        return f"FAIL no proof for {', '.join(unproved)}, whose gates read {', '.join(registers)}"
    outside = sorted(modules & set(readers))
    return f"PASS {', '.join(registers)} read outside {top} only by {', '.join(outside) or 'none'}"


def lockstep_one(settings, top, work, tree, free, params, checks, started, reader=False):
    """Lock-step k-induction of the two copies of top, all registers compared except the free ones.
    The top must hold every free signal, and a reader at least one of them as an input."""
    for name, source in (("ref", ROOT), ("mut", tree)):
        code = prepare_side(source, top, name, work, EQUIV_SECONDS, params=params)
        if code != 0:
            return f"FAIL {name} copy of {top} does not elaborate, see {work / (name + '.log')}"
    ports = read_ports(work / "ref_ports.txt")
    exposed = read_ports(work / "ref_exposed.txt")
    if read_ports(work / "mut_ports.txt") != ports or read_ports(work / "mut_exposed.txt") != exposed:
        return "FAIL the two copies differ in ports or register names"
    if reader:
        if not any(is_free(n, free) and d == "input" for n, (d, _) in ports.items()):
            return f"FAIL no free signal is an input of {top}"
    else:
        for name in free:
            if not any(is_free(n, [name]) for n in exposed):
                return f"FAIL free signal {name} not found in {top}"
    if "clk" not in ports or "rst_n" not in ports:
        return f"FAIL {top} has no clk and rst_n inputs"
    (work / "equiv_top.sv").write_text(wrapper(ports, exposed, free, checks))
    (work / "equiv.sby").write_text(
        "[options]\nmode prove\n"
        f"depth {settings['depth']}\ntimeout {EQUIV_SECONDS}\n\n"
        f"[engines]\n{settings.get('engine') or 'smtbmc yices'}\n\n"
        "[script]\nread_rtlil ref.il\nread_rtlil mut.il\nread_verilog -formal -sv equiv_top.sv\n"
        "prep -top equiv_top\n\n"
        f"[files]\n{work / 'ref.il'}\n{work / 'mut.il'}\n{work / 'equiv_top.sv'}\n")
    code = tool(["sby", "-f", "equiv.sby"], work, work / "sby.log", EQUIV_SECONDS + 60)
    seconds = time.monotonic() - started
    status = (work / "equiv" / "status").read_text().split() if (work / "equiv" / "status").exists() else []
    if code is None:
        return f"FAIL wall-clock time-out after {seconds:.0f} s"
    if code == 0 and status[:1] == ["PASS"]:
        return f"PASS proved equivalent at the ports of {top} in {seconds:.0f} s, depth {settings['depth']}"
    return f"FAIL proof {' '.join(status) or 'ended without status'} (exit {code}) after {seconds:.0f} s, see {work / 'sby.log'}"


# Every register and RAM bit of the two copies becomes a shared input (its output) and a compared
# output (its next value). No flip-flop, memory or latch may be left over, because one that stayed
# would hide a difference behind it.
MATCHED_CHECK = """read_rtlil ref.il
read_rtlil mut.il
dffunmap
opt_clean
select -assert-none t:$mem* t:$*latch* t:$adff* t:$aldff* t:$dffsr* t:$sr
expose -evert-dff
opt_clean
select -assert-none t:$*dff* t:$ff
miter -equiv -flatten -make_outputs equiv_ref equiv_mut miter
hierarchy -top miter
opt -fast
sat -verify -prove trigger 0 miter
"""


def matched_one(top, work, tree, params, started):
    """Both copies with registers matched by name, their next-state and output logic proved equal."""
    for name, source in (("ref", ROOT), ("mut", tree)):
        code = prepare_side(source, top, name, work, EQUIV_SECONDS, exposed=False, params=params)
        if code != 0:
            return f"FAIL {name} copy of {top} does not elaborate, see {work / (name + '.log')}"
    if read_ports(work / "mut_ports.txt") != read_ports(work / "ref_ports.txt"):
        return "FAIL the two copies differ in ports"
    (work / "matched.ys").write_text(MATCHED_CHECK)
    log = work / "matched.log"
    code = tool(["yosys", "-q", "-l", str(log), "-s", "matched.ys"], work, work / "matched.out", EQUIV_SECONDS)
    seconds = time.monotonic() - started
    if code is None:
        return f"FAIL wall-clock time-out after {seconds:.0f} s"
    text = log.read_text(errors="replace") if log.exists() else ""
    if code == 0 and "SAT proof finished - no model found: SUCCESS!" in text:
        return (f"PASS next state and outputs of {top} proved equal for every common state and input, "
                f"registers matched by name, in {seconds:.0f} s")
    if "SAT proof finished - model found: FAIL!" in text:
        return f"FAIL the copies differ for some common state and input after {seconds:.0f} s, see {log}"
    return f"FAIL check ended without a result (exit {code}) after {seconds:.0f} s, see {work / 'matched.out'}"


def child_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def equiv(args):
    rows = {r["id"]: r for r in read_table()}
    failed = False
    for row_id in args.rows:
        if row_id not in rows:
            print(f"TEST mutant-equiv-{row_id} FAIL no row with this id")
            failed = True
            continue
        cpu = child_seconds()
        try:
            verdict = equiv_one(rows[row_id], args.build)
        except (OSError, ValueError, AttributeError) as error:
            verdict = f"FAIL {error}"
        failed = failed or not verdict.startswith("PASS")
        print(f"TEST mutant-equiv-{row_id} {verdict}, {child_seconds() - cpu:.0f} CPU s", flush=True)
    sys.exit(1 if failed else 0)

def bench_builds():
    """Goals that build a bench of their own (named *-bench), by the test that runs it."""
    database = subprocess.run(["make", "--no-print-directory", "-prq", "-f", "Makefile", "print-tests"], cwd=ROOT,
                              capture_output=True, text=True).stdout
    builds = {}
    for test, names in re.findall(r"^(test-[\w-]+):(?![:=])([^=\n]*)$", database, re.M):
        goals = [n for n in names.replace("|", " ").split() if n.endswith("-bench")]
        if goals:
            builds[test] = goals
    return builds


def rules(args):
    """Make rules with one goal per active row, each after the build of its own bench."""
    selected = active_rows()
    if not selected:
        print("CI_MUTANT_LOGS := mutants")
        print("ci-mutants:\n\t@scripts/run_test.sh mutants python3 scripts/mutants.py run")
        return
    print(f"CI_MUTANT_LOGS := {' '.join('mutant-' + r['id'] for r in selected)}")
    proved = proved_rows()
    builds = bench_builds()
    # Known survivors run their whole bench, so they start first within their group
    known = ROOT / "dv" / "known_failures.txt"
    survivors = set(re.findall(r"^mutant-(\d+)-", known.read_text(), re.M)) if known.exists() else set()
    for row in sorted(selected, key=lambda r: (r["id"] not in survivors, int(r["id"]))):
        # A proved row needs no bench. A bench built inside its test's own recipe is ready only
        # when that test ends, so such a row waits for the whole test.
        if row["id"] in proved:
            after = ""
        else:
            after = " ".join(builds.get(row["test"], [row["test"]]))
        beside = " --beside-tree" if row["id"] not in proved else ""
        print(f"ci-mutant-{row['id']}: {after}".rstrip())
        print(f"\t@scripts/run_test.sh mutant-{row['id']} python3 scripts/mutants.py run --build $(BUILD)/mutants "
              f"--jobs 1 --make-jobs $(JOBS){beside} --ids {row['id']}")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--zero-seed", action="store_true")
    d.add_argument("--drop", nargs="*", default=[], help="ids of rows whose line is gone")
    d.add_argument("--kind", choices=("control", "data"), help="draw replacement rows of one kind")
    r = sub.add_parser("run")
    r.add_argument("--build", default="build/mutants")
    r.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    r.add_argument("--make-jobs", type=int, default=2, help="Verilator build jobs of each mutant")
    r.add_argument("--ids", nargs="*", help="run only these rows, apart or joined by commas")
    r.add_argument("--beside-tree", action="store_true",
                   help="the tree's run of each bench is in progress beside the rows, read its log as it grows")
    sub.add_parser("rules")
    e = sub.add_parser("equiv")
    e.add_argument("rows", nargs="+", help="table rows to prove equivalent to the original")
    e.add_argument("--build", default="build/mutants/equiv")
    args = parser.parse_args()
    {"draw": draw, "run": run, "rules": rules, "equiv": equiv}[args.command](args)


if __name__ == "__main__":
    main()
