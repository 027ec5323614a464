#!/usr/bin/env python3
"""Split an elaborated design into check parts, one module of each distinct netlist, and judge
the check results of one build: a latch, a logic loop, an undriven or multiply driven net, a module
left unchecked or an output that cannot be read fails it."""
import argparse
import hashlib
import re
import sys
from pathlib import Path

SUMMARY = re.compile(r"Found and reported (\d+) problems\.")
CHECKING = re.compile(r"Checking module (\S+)\.\.\.$")
ALL_X = re.compile(r"^\d+'x+$")
PROBLEM = re.compile(r"warning|error|logic loop|conflicting drivers|no driver|undriven|latch", re.IGNORECASE)


def file_list(paths, seen=None):
    """Source files of nested -f lists, each once, in order."""
    seen = set() if seen is None else seen
    files = []
    for path in paths:
        tokens = Path(path).read_text().split()
        index = 0
        while index < len(tokens):
            token = tokens[index]
            if token == "-f":
                files += file_list([tokens[index + 1]], seen)
                index += 2
                continue
            if token not in seen:
                seen.add(token)
                files.append(token)
            index += 1
    return files


MODULE = re.compile(r"((?:^attribute [^\n]*\n)*)^module (\S+)\n(.*?)^end\n", re.MULTILINE | re.DOTALL)
CELL = re.compile(r"^  cell (\S+) ", re.MULTILINE)
PORT = re.compile(r"^  wire .*\b(?:input|output|inout) .*\n", re.MULTILINE)
BUFFER = re.compile(r"^  cell \$buf \S+\n(?:    parameter .*\n)*    connect \\A (\d+'x+)\n    connect \\Y (.*)$",
                    re.MULTILINE)


def read_rtlil(path):
    """Modules of an RTLIL file: name -> (attribute text, body text)."""
    text = Path(path).read_text()
    return {match.group(2): (match.group(1), match.group(3)) for match in MODULE.finditer(text)}


class Design:
    def __init__(self, modules):
        self.modules = modules
        self.digests = {}

    def is_box(self, name):
        return "attribute \\blackbox 1\n" in self.modules[name][0]

    def children(self, name):
        return [child for child in CELL.findall(self.modules[name][1]) if child in self.modules]

    def digest(self, name):
        """Digest of a module's netlist with every submodule replaced by its own digest, so two
        instances of one parameterization match. The frontend numbers private names per module.
        Were it to number them across the design, copies would differ and be checked each."""
        if name in self.digests:
            return self.digests[name]
        attributes, body = self.modules[name]

        def submodule(match):
            child = match.group(1)
            return f"  cell <{self.digest(child)}> " if child in self.modules else match.group(0)

        hasher = hashlib.sha256(name.split("$")[0].encode())
        hasher.update(attributes.replace("attribute \\top 1\n", "").encode())
        hasher.update(CELL.sub(submodule, body).encode())
        self.digests[name] = hasher.hexdigest()[:16]
        return self.digests[name]

    def below(self, top):
        """Every module under a top, the top included."""
        found = [top]
        seen = {top}
        for name in found:
            for child in self.children(name):
                if child not in seen:
                    seen.add(child)
                    found.append(child)
        return found

    def undriven(self, name):
        """Signals that the frontend ties to x. It does so for every bit of a variable that
        nothing assigns, which the check pass cannot tell from a driven net."""
        return [match.group(2) for match in BUFFER.finditer(self.modules[name][1])]

    def cost(self, name):
        """Rough check effort, the length of the netlist before processes are lowered"""
        return len(self.modules[name][1])

    def stub(self, name):
        """Ports of a module only, enough for a parent's check to know their directions."""
        return f"attribute \\blackbox 1\nmodule {name}\n" + "".join(PORT.findall(self.modules[name][1])) + "end\n"

    def text(self, name):
        attributes, body = self.modules[name]
        return attributes.replace("attribute \\top 1\n", "") + f"module {name}\n{body}end\n"


def plan(args):
    folder = Path(args.folder)
    design = Design(read_rtlil(args.design))
    builds = dict(pair.split("=") for pair in args.builds)

    # MODULE TABLES
    checked = {}
    for build, top in builds.items():
        top_name = "\\" + top
        if top_name not in design.modules:
            print(f"elab: top {top} missing from the elaborated design")
            return 1
        rows = []
        for name in design.below(top_name):
            if design.is_box(name):
                rows.append(f"{name[1:]} box\n")
                continue
            digest = design.digest(name)
            checked.setdefault(digest, name)
            rows.append(f"{name[1:]} {checked[digest][1:]}\n")
        (folder / f"modules_{build}.txt").write_text("".join(rows))

    undriven = [f"{name[1:]} {signal}\n" for name in checked.values() for signal in design.undriven(name)]
    (folder / "undriven.txt").write_text("".join(undriven))

    # CHECK PARTS
    # Longest first onto the lightest part, so one large module does not hold a part alone.
    parts = [[] for _ in range(max(1, min(args.jobs, len(checked))))]
    loads = [0] * len(parts)
    for name in sorted(checked.values(), key=design.cost, reverse=True):
        index = loads.index(min(loads))
        parts[index].append(name)
        loads[index] += design.cost(name)
    for index, names in enumerate(parts):
        text = []
        full = set(names)
        stubs = {}
        for name in names:
            text.append(design.text(name))
            for child in design.children(name):
                if child not in full:
                    stubs[child] = None
        text += [design.stub(child) for child in stubs]
        (folder / f"part_{index}.il").write_text("".join(text))
        script = [f"read_rtlil {folder}/part_{index}.il\n"]
        for name in names:
            pattern = re.sub(r"[\[\]]", "?", name[1:])
            script.append(f"proc -noopt {pattern}\n")
            script.append(f"tee -q -a {folder}/check_{index}.txt check -nolatches {pattern}\n")
        (folder / f"part_{index}.ys").write_text("".join(script))
    print(f"elab: {len(checked)} distinct modules in {len(parts)} parts")
    return 0


def results(folder):
    """Problems of every module whose check finished: name -> list of lines."""
    found = {}
    for check in sorted(folder.glob("check_*.txt")):
        current = []
        names = []
        for line in check.read_text().splitlines():
            match = CHECKING.match(line.strip())
            if match:
                names.append(match.group(1))
                continue
            match = SUMMARY.match(line.strip())
            if match:
                if len(names) != 1:
                    current.append(f"check covered {len(names)} modules: {' '.join(names)}")
                elif int(match.group(1)) and not current:
                    current.append(line.strip())
                for name in names:
                    found[name] = current
                current = []
                names = []
                continue
            if PROBLEM.search(line):
                current.append(line.strip())
        if names or current:
            for name in names:
                found.setdefault(name, current + ["check did not finish"])
    return found


def report(args):
    folder = Path(args.folder)
    table = folder / f"modules_{args.build}.txt"
    if not table.exists():
        print(f"elab: module table of {args.build} missing, the read or the plan did not finish")
        return 1
    if not (folder / "undriven.txt").exists():
        print("elab: list of undriven variables missing, the plan did not finish")
        return 1
    found = results(folder)
    undriven = {}
    for line in (folder / "undriven.txt").read_text().splitlines():
        name, signal = line.split(" ", 1)
        undriven.setdefault(name, []).append(f"undriven, tied to x by the frontend: {signal}")
    for name, lines in undriven.items():
        if name in found:
            found[name] = found[name] + lines
    rows = [line.split() for line in table.read_text().splitlines() if line.strip()]
    problems = []
    checked = set()
    for row in rows:
        if len(row) != 2:
            problems.append(f"unreadable table line: {' '.join(row)}")
            continue
        name, representative = row
        if representative == "box":
            problems.append(f"{name}: black box, not elaborated")
            continue
        if representative not in found:
            problems.append(f"{name}: not checked (as {representative})")
            continue
        checked.add(representative)
        for line in found[representative]:
            problems.append(f"{name}: {line}" if representative == name else f"{name} (as {representative}): {line}")
    for name, representative in (row for row in rows if len(row) == 2):
        if representative == name:
            print(f"elab: checked {name}")
        elif representative != "box":
            print(f"elab: {name} same netlist as {representative}")
    for problem in problems:
        print(f"elab: {problem}")
    print(f"elab: {args.build}: {len(rows)} modules, {len(checked)} distinct netlists checked, {len(problems)} problems")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    files = commands.add_parser("files")
    files.add_argument("lists", nargs="+")
    split = commands.add_parser("plan")
    split.add_argument("folder")
    split.add_argument("design")
    split.add_argument("jobs", type=int)
    split.add_argument("builds", nargs="+", help="build=top")
    judge = commands.add_parser("report")
    judge.add_argument("folder")
    judge.add_argument("build")
    args = parser.parse_args()
    if args.command == "files":
        print("\n".join(file_list(args.lists)))
        return 0
    return plan(args) if args.command == "plan" else report(args)


if __name__ == "__main__":
    sys.exit(main())
