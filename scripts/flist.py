#!/usr/bin/env python3
"""Expand Verilator-style file lists (-f nested lists, plain source paths) into absolute paths."""
import sys
from pathlib import Path


def expand(root, listing, out):
    for line in (root / listing).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            expand(root, line[3:].strip(), out)
        elif not line.startswith(("-", "+")):
            path = (root / line).resolve()
            if path not in out:
                out.append(path)


root = Path(sys.argv[1]).resolve()
files = []
for item in sys.argv[2:]:
    if item.endswith(".f"):
        expand(root, item, files)
    else:
        files.append((root / item).resolve())
print(" ".join(str(f) for f in files))
