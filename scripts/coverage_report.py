#!/usr/bin/env python3
"""Line and branch coverage per unit and per build, and the count of every cover point, from one merged Verilator coverage file."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("merged", help="coverage file written by verilator_coverage --write")
parser.add_argument("--units", nargs="+", required=True, help="RTL folders that must reach the threshold")
parser.add_argument("--build", nargs=2, action="append", default=[], metavar=("NAME", "LIST"),
                    help="a shipped build and its file list")
parser.add_argument("--threshold", type=float, default=90.0)
parser.add_argument("--table", help="Markdown table of the units and modules")
parser.add_argument("--missed", help="list of the points never reached")
args = parser.parse_args()

# A record is C '<key SOH/STX pairs>' count
records = defaultdict(int)
statements = {}
unparsed = 0
for line in Path(args.merged).read_text(errors="replace").splitlines():
    if line.startswith("#") or not line.strip():
        continue
    match = re.fullmatch(r"C '(.*)' (\d+)", line)
    if not match:
        unparsed += 1
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    # The same statement seen in several benches, instances or parameter sets is one point, reached
    # if any run reached it. Verilator names a parameter set module__suffix.
    module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
    key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
           fields.get("o", ""), module,
           fields.get("h", "") if fields.get("t") == "covergroup" else "")
    records[key] += int(match.group(2))
    statements[key] = fields.get("S", "")

verdicts = []
if unparsed:
    verdicts.append(f"TEST coverage_file FAIL {unparsed} lines of {args.merged} not parsed")


def expand(listing, out):
    for text in Path(listing).read_text().splitlines():
        text = text.split("//", 1)[0].strip()
        if text.startswith("-f "):
            expand(text[3:].strip(), out)
        elif text and not text.startswith(("-", "+")):
            out.add(text)
    return out


def ratio(hit, total):
    return f"{100.0 * hit / total:.1f} % ({hit} of {total})" if total else "no points"


# Verilator 5.052 never counts an if, else or case arm whose statements hold a return, so such
# a point reads zero however often it runs. These points are set aside and counted, and a nonzero
# count among them would show that the rule is wrong.
source_lines = {}


def holds_return(path, lines):
    if path not in source_lines:
        source_lines[path] = Path(path).read_text(errors="replace").splitlines() if Path(path).exists() else []
    numbers = []
    for part in filter(None, lines.split(",")):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return any(re.search(r"\breturn\b", source_lines[path][n - 1].split("//", 1)[0])
               for n in numbers if 0 < n <= len(source_lines[path]))


# Line and branch points by file
by_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "aside": [0, 0]})
by_module = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "aside": [0, 0]})
missed = []
for key, count in sorted(records.items()):
    path, line, column, kind, comment, module, _ = key
    if kind not in ("line", "branch") or not path.startswith("rtl/"):
        continue
    if comment in ("if", "elsif", "else", "case") and holds_return(path, statements[key]):
        for table in (by_file[path], by_module[(str(Path(path).parent), module)]):
            table["aside"][1] += 1
            table["aside"][0] += count > 0
        continue
    for table in (by_file[path], by_module[(str(Path(path).parent), module)]):
        table[kind][1] += 1
        table[kind][0] += count > 0
    if count == 0:
        missed.append(f"{path}:{line}:{column} {kind} {comment} ({module})")


def summed(paths):
    total = {"line": [0, 0], "branch": [0, 0], "aside": [0, 0]}
    for path in paths:
        for kind in total:
            total[kind][0] += by_file[path][kind][0]
            total[kind][1] += by_file[path][kind][1]
    return total


def judge(name, total):
    text = f"line {ratio(*total['line'])}, branch {ratio(*total['branch'])}, {total['aside'][1]} return arms set aside"
    if not total["line"][1]:
        verdicts.append(f"TEST {name} FAIL no line points, {text}")
        return
    low = [kind for kind in ("line", "branch")
           if total[kind][1] and 100.0 * total[kind][0] / total[kind][1] < args.threshold]
    if total["aside"][0]:
        verdicts.append(f"TEST {name} FAIL {total['aside'][0]} return arms were counted, the rule that sets them aside is wrong")
    elif low:
        verdicts.append(f"TEST {name} FAIL under {args.threshold:g} %: {text}")
    else:
        verdicts.append(f"TEST {name} PASS {text}")


rows = []
for unit in args.units:
    paths = [path for path in by_file if path.startswith(unit.rstrip("/") + "/")]
    total = summed(paths)
    judge("coverage_" + Path(unit).name, total)
    rows.append((unit, total))
for name, listing in args.build:
    sources = expand(listing, set())
    total = summed(path for path in by_file if path in sources)
    judge("coverage_build_" + name, total)
    rows.append((f"build {name}", total))

# Cover properties and covergroup bins must each be reached at least once
for (path, line, column, kind, comment, module, bin_name), count in sorted(records.items()):
    if kind == "user":
        name = f"cover_{module}_{comment}" if comment != "cover" else f"cover_{module}_line{line}"
    elif kind == "covergroup":
        name = "cover_" + bin_name.replace(".", "_")
    else:
        continue
    name = re.sub(r"[^A-Za-z0-9_]", "_", name)
    verdicts.append(f"TEST {name} {'PASS' if count else 'FAIL not reached'} {count} at {path}:{line}")

if args.table:
    lines = ["| unit or module | line | branch | return arms set aside |", "|---|---|---|---|"]
    for unit, total in rows:
        lines.append(f"| {unit} | {ratio(*total['line'])} | {ratio(*total['branch'])} | {total['aside'][1]} |")
    for (folder, module), total in sorted(by_module.items()):
        lines.append(f"| {folder}/{module} | {ratio(*total['line'])} | {ratio(*total['branch'])} | {total['aside'][1]} |")
    Path(args.table).write_text("\n".join(lines) + "\n")
if args.missed:
    Path(args.missed).write_text("\n".join(missed) + "\n")
print("\n".join(verdicts))
