#!/usr/bin/env python3
"""Collect TEST verdict lines from the logs of the requested targets and print the totals."""
import re
import sys
from pathlib import Path

build = Path(sys.argv[1])
targets = sys.argv[2:]
known = set()
waived = set()
known_file = Path("dv/known_failures.txt")
if known_file.exists():
    for line in known_file.read_text().splitlines():
        entry, _, reason = line.partition("#")
        if entry.strip():
            known.add(entry.split()[0])
            if reason.strip().startswith("waived"):
                waived.add(entry.split()[0])

passed = failed = known_failed = 0
unexpected = []
# Mutant rows by outcome. Only a kill or a passing proof is a pass.
outcomes = {"killed": 0, "proved equivalent": 0, "waived": 0, "survived": 0, "does not build": 0, "other failures": 0}
for target in targets:
    log = build / "logs" / f"{target}.log"
    lines = log.read_text(errors="replace").splitlines() if log.exists() else []
    verdicts = [l for l in lines if l.startswith("TEST ")]
    if not verdicts:
        verdicts = [f"TEST {target} FAIL no log or no verdict"]
    for line in verdicts:
        match = re.match(r"TEST (\S+) (PASS|FAIL)\b(.*)", line)
        if not match:
            failed += 1
            unexpected.append(f"unparsed: {line}")
            continue
        name, verdict = match.group(1), match.group(2)
        if re.fullmatch(r"mutant-\d+(-\w+)?", name):
            reason = match.group(3)
            if verdict == "PASS":
                outcome = "proved equivalent" if "proved equivalent" in reason else "killed"
            elif "does not build" in reason:
                outcome = "does not build"
            elif "survived" in reason:
                outcome = "waived" if name in waived else "survived"
            else:
                outcome = "other failures"
            outcomes[outcome] += 1
        if verdict == "PASS":
            passed += 1
        elif name in known or target in known:
            known_failed += 1
            print(f"known failure: {line}")
        else:
            failed += 1
            unexpected.append(line)

for line in unexpected:
    print(f"unexpected failure: {line}")
if sum(outcomes.values()):
    print("mutant rows: " + ", ".join(f"{count} {outcome}" for outcome, count in outcomes.items()))
print(f"known failures (listed in the README): {known_failed}")
print(f"{passed} passed, {failed + known_failed} failed")
sys.exit(1 if failed else 0)
