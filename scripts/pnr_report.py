#!/usr/bin/env python3
"""Verdict and table row of one unit from the flow's reports and the corner timing run, after routing or global routing."""
import re
import sys
from pathlib import Path

work, design, corners = Path(sys.argv[1]), sys.argv[2], sys.argv[3].split()
stage = sys.argv[4] if len(sys.argv) > 4 else "route"
reports = work / "reports/asap7" / design / "base"
logs = work / "logs/asap7" / design / "base"
timing_file = work / design / ("grt_timing.txt" if stage == "grt" else "timing.txt")
problems = []


def read(path):
    if not path.is_file():
        problems.append(f"missing {path}")
        return ""
    return path.read_text(errors="replace")


text = read(timing_file)
sections = dict(re.findall(r"^SECTION (.+?)\n(.*?)(?=^SECTION )", text, re.M | re.S))
if "SECTION end" not in text:
    problems.append("timing run did not finish")

area = re.search(r"^Design area (\S+) um\^2 (\S+)% utilization", sections.get("design", ""), re.M)
if not area:
    problems.append("no design area")

results = {}
for corner in corners:
    for check in ("setup", "hold"):
        worst = sections.get(f"{check} {corner} worst")
        violators = sections.get(f"{check} {corner} violators")
        if worst is None or violators is None:
            problems.append(f"no {check} section at {corner}")
            continue
        slack = re.search(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((?:MET|VIOLATED)\)", worst, re.M)
        if not slack:
            problems.append(f"no {check} slack at {corner}")
            continue
        negatives = []
        for line in violators.splitlines():
            row = re.match(r"^\S+(?: \(\w+\))?\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((?:VIOLATED|MET)\)$", line)
            if row:
                negatives.append(float(row.group(1)))
            elif line.strip() and not re.match(r"^(No paths found\.|\w+_delay/\w+ group \S+|\s+Required Actual|"
                                               r"Endpoint\s+Delay\s+Delay\s+Slack|-+)$", line):
                problems.append(f"unparsed {check} {corner} line: {line.strip()}")
        results[(check, corner)] = (float(slack.group(1)), sum(negatives))

# Wall time and peak memory of every stage the flow logged
stages = []
for log in sorted(logs.glob("[0-9]*.log")):
    if ".tmp." in log.name:
        continue
    usage = re.search(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                      log.read_text(errors="replace"), re.M)
    if not usage:
        problems.append(f"no time or memory in {log.name}")
        continue
    hours, minutes, seconds, peak = usage.groups()
    wall = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    stages.append((log.stem, wall, int(peak) / 1024))
if not stages:
    problems.append(f"no stage logs in {logs}")

if stage == "grt":
    unrouted, drc = None, 0
else:
    unrouted = re.search(r"^UNROUTED (\d+)$", sections.get("routing", ""), re.M)
    if not unrouted:
        problems.append("no routing section")
    drc_text = read(reports / "5_route_drc.rpt")
    drc = len(re.findall(r"^\s*violation type", drc_text, re.M))

stat = read(reports / "synth_stat.txt")
cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", stat, re.M)
flops = sum(int(n) for n in re.findall(r"^\s*(\d+)\s+\S+\s+DFF\S*$", stat, re.M))
macros = sum(int(n) for n in re.findall(r"^\s*(\d+)\s+\S+\s+fake\S*$", stat, re.M))

failed = list(problems)
for (check, corner), (slack, tns) in results.items():
    if slack < 0:
        failed.append(f"{check} slack {slack} ps at {corner}")
if unrouted and int(unrouted.group(1)):
    failed.append(f"{unrouted.group(1)} unrouted nets")
if drc:
    failed.append(f"{drc} router DRC violations")

cols = [design, cells.group(1) if cells else "?", str(flops), str(macros), area.group(1) if area else "?"]
for check in ("setup", "hold"):
    for corner in corners:
        slack, tns = results.get((check, corner), (None, None))
        cols.append("?" if slack is None else f"{slack:.1f} / {tns:.1f}")
if stage == "grt":
    cols += ["global route", f"{max(m for _, _, m in stages) / 1024:.1f} GB" if stages else "?"]
else:
    cols += ["yes" if unrouted and not int(unrouted.group(1)) else "no", str(drc)]
print("| " + " | ".join(cols) + " |")
for name, wall, peak in stages:
    print(f"STAGE {name} {wall:.0f} s {peak:.0f} MB")
for corner, check in ((corners[0], "setup"), (corners[-1], "hold")):
    path = re.search(r"^Startpoint: (\S+).*?^Endpoint: (\S+)", sections.get(f"{check} {corner} worst", ""), re.M | re.S)
    if path:
        print(f"WORST {check} {corner} {path.group(1)} -> {path.group(2)}")
for line in failed:
    print(f"FAIL {design}: {line}")
print(f"TEST pnr_{design} {'FAIL' if failed else 'PASS'}")
sys.exit(1 if failed else 0)
