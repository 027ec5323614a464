#!/usr/bin/env python3
"""Cells, flops, macros and the worst path per unit after global placement, from the flow's timing run."""
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from synth_report import unit_paths  # noqa: E402

timing_file = Path(sys.argv[1])
design = sys.argv[2]
text = timing_file.read_text(errors="replace")
problems = []

total = re.search(r"^CELLS total (\d+)$", text, re.M)
cells = re.findall(r"^UNIT (\S+) (\d+) (\d+)$", text, re.M)
wns = re.search(r"^wns max (\S+)", text, re.M)
tns = re.search(r"^tns max (\S+)", text, re.M)
area = re.search(r"^Design area (.*)$", text, re.M)
if not (total and cells):
    problems.append("no cell or flop counts")
if not (wns and tns):
    problems.append("design WNS or TNS missing")
if "SECTION end" not in text:
    problems.append("timing run did not finish")
paths = unit_paths(text, problems)
if not paths:
    problems.append("no unit paths")

lines = [f"# {design} after global placement", "",
         "ASAP7 at the slow corner (WC), clock 2.5 ns, after global placement and the flow's repair_design,",
         "with parasitics estimated from placement. Times in ps.", ""]
lines += [f"Design area {area.group(1).rstrip('.') if area else 'missing'}, {total.group(1) if total else 'missing'} cells.",
          "", "## Flops and macros per unit", "",
          "The flow flattens the design, so only registers and macros keep the unit in their names.", "",
          "| Unit | Flops | Macros |", "|---|---:|---:|"]
for unit, flops, macros in cells:
    lines.append(f"| {unit} | {flops} | {macros} |")
lines += ["", "## Worst path per unit", "",
          f"Design WNS {wns.group(1) if wns else 'missing'} ps, TNS {tns.group(1) if tns else 'missing'} ps.", "",
          "| Unit | Startpoint | Endpoint | Slack |", "|---|---|---|---:|"]
for name, (start, end, slack) in sorted(paths.items()):
    lines.append(f"| {name} | {start} | {end} | {slack:.1f} |")
if problems:
    lines += ["", "## Problems", ""] + [f"- {p}" for p in problems]
(timing_file.parent / "report.md").write_text("\n".join(lines) + "\n")
print("\n".join(lines))
sys.exit(1 if problems else 0)
