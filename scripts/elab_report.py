#!/usr/bin/env python3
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


# CELL SLICES
# The loop search of the check pass copies a whole port for every bit edge, so its time grows with
# the square of a cell's width. Wide bitwise cells are therefore cut into slices of SLICE bits.
# Every output bit keeps exactly its own input bits, so loops, drivers and loads stay the same.
SLICE = 64
# A wide $bmux is left whole. The check pass already models it coarsely, in linear time, and its
# slices would be modelled in detail at a cost of the square of 2**S_WIDTH.
BITWISE = {"$mux": ("A", "B", "S", "Y"), "$bwmux": ("A", "B", "S", "Y"), "$not": ("A", "Y"),
           "$and": ("A", "B", "Y"), "$or": ("A", "B", "Y"), "$xor": ("A", "B", "Y"), "$xnor": ("A", "B", "Y"),
           "$demux": ("A", "S", "Y")}
WHOLE = {"$mux": "S", "$demux": "S"}  # select inputs that every slice reads whole
BANKED = {"$demux": "Y"}  # ports of 2**S_WIDTH words of WIDTH bits
WIRE = re.compile(r"^  wire (?:width (\d+) )?.*?(\S+)$", re.MULTILINE)
SIG_TOKEN = re.compile(r"\{|\}|\d+'[01xzm-]*|\[\d+(?::\d+)?\]|\S+")


def sig_bits(text, widths):
    """Bits of an RTLIL signal, least significant first, as (wire, index) or (None, state)."""
    tokens = SIG_TOKEN.findall(text)
    parts = []
    for token in tokens:
        if token in "{}":
            continue
        if token[0] == "[":
            wire = parts.pop()[0][0]
            bounds = [int(b) for b in token[1:-1].split(":")]
            high, low = bounds[0], bounds[-1]
            parts.append([(wire, index) for index in range(low, high + 1)])
        elif re.match(r"\d+'", token):
            width, states = token.split("'")
            # An all-x constant is written as a single x
            states = states * int(width) if states == "x" else states
            if len(states) != int(width):
                raise ValueError(token)
            parts.append([(None, state) for state in reversed(states)])
        else:
            parts.append([(token, index) for index in range(widths[token])])
    return [bit for part in reversed(parts) for bit in part]


def sig_text(bits):
    """RTLIL text of bits given least significant first."""
    chunks = []
    for wire, index in reversed(bits):
        last = chunks[-1] if chunks else None
        if wire is None and last and last[0] is None:
            last[1] += index
        elif wire is not None and last and last[0] == wire and last[2] == index + 1:
            last[2] = index
        else:
            chunks.append([wire, index, index] if wire is not None else [None, index])
    words = []
    for chunk in chunks:
        if chunk[0] is None:
            words.append(f"{len(chunk[1])}'{chunk[1]}")
        elif chunk[1] == chunk[2]:
            words.append(f"{chunk[0]} [{chunk[1]}]")
        else:
            words.append(f"{chunk[0]} [{chunk[1]}:{chunk[2]}]")
    return words[0] if len(words) == 1 else "{ " + " ".join(words) + " }"


def slice_cell(lines, widths):
    """Slices of one cell given as its lines from the cell line to its end, or the lines unchanged."""
    kind, name = lines[0].split()[1:3]
    if kind not in BITWISE:
        return lines
    params = {}
    ports = {}
    for line in lines[1:-1]:
        words = line.strip().split(None, 2)
        if words[0] == "parameter":
            params[words[1][1:]] = words[2]
        elif words[0] == "connect":
            ports[words[1][1:]] = words[2]
    width = int(params.get("WIDTH", params.get("Y_WIDTH", "0")))
    if width <= SLICE or any(int(params.get(key, width)) != width for key in ("A_WIDTH", "B_WIDTH")):
        return lines
    try:
        bits = {port: sig_bits(ports[port], widths) for port in BITWISE[kind]}
    except (KeyError, ValueError, IndexError):
        return lines
    words = 1 << int(params.get("S_WIDTH", "0")) if kind in BANKED else 1
    for port in BITWISE[kind]:
        expected = width * words if BANKED.get(kind) == port else width
        if port != WHOLE.get(kind) and len(bits[port]) != expected:
            return lines
    sliced = []
    for low in range(0, width, SLICE):
        size = min(SLICE, width - low)
        sliced.append(f"  cell {kind} {name}$slice{low}\n")
        for key, value in params.items():
            value = str(size) if key in ("WIDTH", "A_WIDTH", "B_WIDTH", "Y_WIDTH") else value
            sliced.append(f"    parameter \\{key} {value}\n")
        for port in BITWISE[kind]:
            if port == WHOLE.get(kind):
                part = bits[port]
            elif port == BANKED.get(kind):
                part = [bit for word in range(words) for bit in bits[port][word * width + low:word * width + low + size]]
            else:
                part = bits[port][low:low + size]
            sliced.append(f"    connect \\{port} {sig_text(part)}\n")
        sliced.append("  end\n")
    return sliced


def slice_design(source, target):
    out = []
    for attributes, name, body in MODULE.findall(Path(source).read_text()):
        if re.search(r"^  wire .*\b(?:offset|upto)\b", body, re.MULTILINE):
            out.append(f"{attributes}module {name}\n{body}end\n")
            continue
        widths = {match.group(2): int(match.group(1) or 1) for match in WIRE.finditer(body)}
        lines = body.splitlines(keepends=True)
        text = []
        index = 0
        while index < len(lines):
            line = lines[index]
            if line.startswith("  cell "):
                end = index
                while lines[end] != "  end\n":
                    end += 1
                text += slice_cell(lines[index:end + 1], widths)
                index = end + 1
            else:
                text.append(line)
                index += 1
        out.append(f"{attributes}module {name}\n{''.join(text)}end\n")
    Path(target).write_text("".join(out))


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
        patterns = [re.sub(r"[\[\]]", "?", name[1:]) for name in names]
        lower = [f"read_rtlil {folder}/part_{index}.il\n"] + [f"proc -noopt {p}\n" for p in patterns]
        (folder / f"lower_{index}.ys").write_text("".join(lower + [f"write_rtlil {folder}/lowered_{index}.il\n"]))
        check = [f"read_rtlil {folder}/sliced_{index}.il\n"]
        check += [f"tee -q -a {folder}/check_{index}.txt check -nolatches {p}\n" for p in patterns]
        (folder / f"check_{index}.ys").write_text("".join(check))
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
    cut = commands.add_parser("slice")
    cut.add_argument("source")
    cut.add_argument("target")
    judge = commands.add_parser("report")
    judge.add_argument("folder")
    judge.add_argument("build")
    args = parser.parse_args()
    if args.command == "files":
        print("\n".join(file_list(args.lists)))
        return 0
    if args.command == "slice":
        slice_design(args.source, args.target)
        return 0
    return plan(args) if args.command == "plan" else report(args)


if __name__ == "__main__":
    sys.exit(main())
