#!/usr/bin/env python3
"""Cells, flops and macros per unit from the Yosys statistics, and the worst path per unit from OpenSTA."""
import argparse
import json
import re
import sys
from pathlib import Path

FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHL|DLL)")
INSTANCE = re.compile(r"^\s+(\\?\S+)\s+(\\?\S+)\s*\($")
CELL_CHAIN = re.compile(r"_[A-Za-z0-9]+_ASAP7_75t_[A-Z]+_.*$")


def short(name):
    """A flop named by autoname carries the net it was named after and the cells in between."""
    return CELL_CHAIN.sub("", name)


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_hierarchy(netlist, modules):
    children = {m: [] for m in modules}
    current = None
    with netlist.open() as handle:
        for line in handle:
            if line.startswith("module "):
                current = plain(line.split()[1].split("(")[0])
            elif current and line.startswith("  ") and line.rstrip().endswith("("):
                match = INSTANCE.match(line.rstrip())
                if match and plain(match.group(1)) in modules:
                    children[current].append((plain(match.group(2)), plain(match.group(1))))
    return children


def unit_paths(text, problems):
    """Worst path of each unit from the SECTION unit blocks of a timing report."""
    paths = {}
    for block in re.split(r"^SECTION ", text, flags=re.M)[1:]:
        head = block.splitlines()[0]
        if not head.startswith("unit "):
            continue
        name = head.split()[1]
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not (start and end and slack):
            problems.append(f"no path reported for unit {name}")
            continue
        paths[name] = (start.group(1), end.group(1), float(slack.group(1)))
    return paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("top")
    parser.add_argument("--macros", nargs="+", required=True)
    parser.add_argument("--cells-only", action="store_true", help="no timing report to read")
    args = parser.parse_args()
    build = Path(args.build)
    problems = []

    stat = json.loads((build / "stat.json").read_text())
    own = {}
    for name, data in stat["modules"].items():
        own[plain(name)] = {plain(k): v for k, v in data["num_cells_by_type"].items()}
    children = read_hierarchy(build / "netlist.v", set(own))

    def totals(module):
        cells = flops = 0
        macros = {}
        for cell, count in own[module].items():
            if cell in own:
                continue
            cells += count
            if FLOP.match(cell):
                flops += count
            if cell in args.macros:
                macros[cell] = macros.get(cell, 0) + count
        for _, child in children[module]:
            sub = totals(child)
            cells += sub[0]
            flops += sub[1]
            for macro, count in sub[2].items():
                macros[macro] = macros.get(macro, 0) + count
        return cells, flops, macros

    if args.top not in own:
        print(f"synth report: top {args.top} is not in the statistics")
        return 1
    units = []
    glue = dict(own[args.top])
    for instance, module in children[args.top]:
        if module.startswith("msl_engine") and children[module]:
            for sub_instance, sub_module in children[module]:
                units.append((f"{instance}/{sub_instance}", sub_module))
            units.append((f"{instance} (glue)", None, module))
        else:
            units.append((instance, module))

    rows = []
    for unit in units:
        if unit[1] is None:
            module = unit[2]
            local = {k: v for k, v in own[module].items() if k not in own}
            cells = sum(local.values())
            flops = sum(v for k, v in local.items() if FLOP.match(k))
            macros = {k: v for k, v in local.items() if k in args.macros}
        else:
            cells, flops, macros = totals(unit[1])
        rows.append((unit[0], cells, flops, macros))
    top_cells, top_flops, top_macros = totals(args.top)
    local = {k: v for k, v in glue.items() if k not in own}
    rows.append(("top glue", sum(local.values()), sum(v for k, v in local.items() if FLOP.match(k)), {}))

    # TIMING
    if not args.cells_only:
        timing = (build / "timing.txt").read_text(errors="replace")
        wns = re.search(r"^wns max (\S+)", timing, re.M)
        tns = re.search(r"^tns max (\S+)", timing, re.M)
        if not wns or not tns:
            problems.append("design WNS or TNS missing from the timing report")
        if "SECTION end" not in timing:
            problems.append("timing report did not finish")
        paths = {name: (short(start), short(end), slack)
                 for name, (start, end, slack) in unit_paths(timing, problems).items()}
        if not paths:
            problems.append("no unit paths in the timing report")

    lines = [f"# Synthesis of {args.top}", ""]
    if args.cells_only:
        lines += ["ASAP7 RVT cells at the slow corner (SS). Cells, flops and macros only, with no timing run.", ""]
    else:
        lines += ["ASAP7 RVT cells at the slow corner (SS), clock 2.5 ns. The netlist is unplaced and unbuffered,",
                  "so high-fanout nets are slow. Resets are unbuffered before placement, so only data pins are",
                  "timed (rst_n is a false path). Times in ps. Flops are named after a net next to them",
                  "(Yosys autoname), shortened to that net; timing.txt has the full names.", ""]
    lines += ["## Cells per unit", "", "| Unit | Cells | Flops | Macros |", "|---|---:|---:|---|"]
    for name, cells, flops, macros in rows:
        text = ", ".join(f"{count} {macro}" for macro, count in sorted(macros.items())) or "none"
        lines.append(f"| {name} | {cells} | {flops} | {text} |")
    lines.append(f"| total | {top_cells} | {top_flops} | "
                 + (", ".join(f"{c} {m}" for m, c in sorted(top_macros.items())) or "none") + " |")
    lines += ["", "## Macros", ""]
    for macro in args.macros:
        lines.append(f"- {macro}: {top_macros.get(macro, 0)}")
    if not args.cells_only:
        lines += ["", "## Worst path per unit", "",
                  f"Design WNS {wns.group(1) if wns else 'missing'} ps, TNS {tns.group(1) if tns else 'missing'} ps.", "",
                  "| Unit | Startpoint | Endpoint | Slack |", "|---|---|---|---:|"]
        for name, (start, end, slack) in sorted(paths.items()):
            lines.append(f"| {name} | {start} | {end} | {slack:.1f} |")
    if problems:
        lines += ["", "## Problems", ""] + [f"- {p}" for p in problems]
    (build / "report.md").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
