#!/usr/bin/env python3
"""Add the relational invariant of the constant-time proof to the elaborated harness.

Every flip-flop of engine a is asserted equal to its twin in engine b in every cycle,
except the data registers named in formal/ct_data_regs.txt. The compared registers are
assumed equal in the reset cycle, because both copies power up alike. The data
registers are cut. Every line of the list must match a flip-flop, and a flip-flop whose
twin wire is missing stops the script, so a renamed register cannot drop out of the
invariant unseen.
"""

import argparse
import re
import sys

FLOP = re.compile(r"^\$(a?l?dff|sdff|dffe|sdffe|sdffce|adffe|aldffe|dffsr|dffsre|ff)$")
SIDE_A = "u_engine_a."
SIDE_B = "u_engine_b."


def read_patterns(path):
    """Name patterns, each with the set of its free bits, or None for the whole register."""
    patterns = []
    for number, line in enumerate(open(path), start=1):
        text = line.split("#", 1)[0].split()
        if not text:
            continue
        bits = None
        if len(text) == 3 and text[1] == "bits":
            high, low = (int(value) for value in text[2].split(":"))
            bits = set(range(low, high + 1))
        elif len(text) != 1:
            sys.exit(f"{path}:{number}: expected a name, optionally followed by bits HIGH:LOW")
        # Only * is special, so brackets of generate blocks and arrays match as written
        regex = re.compile("^" + ".*".join(re.escape(part) for part in text[0].split("*")) + "$")
        patterns.append((regex, bits, number))
    if not patterns:
        sys.exit(f"{path}: no data registers listed")
    return patterns


def flops(lines, top):
    """Type, width, Q and reset flag of every flip-flop in module top."""
    found = []
    inside = False
    cell = None
    for line in lines:
        stripped = line.strip()
        if stripped.startswith("module "):
            inside = stripped.split()[1] == "\\" + top
            continue
        if not inside:
            continue
        if stripped == "end" and cell is not None:
            if FLOP.match(cell["type"]):
                found.append(cell)
            cell = None
        elif stripped.startswith("cell "):
            parts = stripped.split()
            cell = {"type": parts[1], "name": parts[2], "width": None, "q": None}
        elif cell is not None and stripped.startswith("parameter \\WIDTH "):
            cell["width"] = int(stripped.split()[2])
        elif cell is not None and stripped.startswith("connect \\Q "):
            cell["q"] = stripped[len("connect \\Q "):]
        elif stripped == "endmodule":
            inside = False
    return found


def expand(q, widths):
    """Bits of a sigspec, least significant first, as (wire, index) pairs."""
    parts = re.findall(r"(\\\S+)(?:\s+\[(\d+)(?::(\d+))?\])?", q)
    rest = re.sub(r"\\\S+(\s+\[[0-9:]+\])?|[{}\s]", "", q)
    if rest or not parts:
        return None
    bits = []
    for wire, high, low in reversed(parts):
        if not high:
            high, low = widths[wire] - 1, 0
        elif not low:
            low = high
        bits += [(wire, index) for index in range(int(low), int(high) + 1)]
    return bits


def sigspec(bits):
    return "{ " + " ".join(f"{wire} [{index}]" for wire, index in reversed(bits)) + " }"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model", help="elaborated harness, RTLIL")
    parser.add_argument("data", help="list of data registers left free")
    parser.add_argument("--bounds", help="upper bounds of engine a registers, NAME < VALUE a line")
    parser.add_argument("--top", default="msl_ct_miter")
    parser.add_argument("--out", required=True)
    parser.add_argument("--list", help="file that receives the compared registers")
    args = parser.parse_args()

    lines = open(args.model).read().splitlines()
    patterns = read_patterns(args.data)
    used = {number: 0 for _, _, number in patterns}
    cells = flops(lines, args.top)
    widths = {}
    for line in lines:
        words = line.split()
        if words[:1] == ["wire"]:
            if "offset" in words or "upto" in words:
                sys.exit(f"wire {words[-1]} has an offset or ascending range, not handled")
            widths[words[-1]] = int(words[2]) if words[1] == "width" else 1

    # Each register bit of engine a is compared with its twin unless listed as data. A flop
    # whose bits are all data is cut in both engines: its output becomes a free value in every
    # cycle, which can only add behaviours, so a proof of the cut model holds for the design.
    compared = []
    free_bits = 0
    cut = {}
    for cell in cells:
        bits = expand(cell["q"] or "", widths)
        if not bits or len({wire for wire, _ in bits}) != 1:
            sys.exit(f"flop {cell['name']} drives {cell['q']}, not one named register")
        name = bits[0][0][1:]
        side = next((prefix for prefix in (SIDE_A, SIDE_B) if name.startswith(prefix)), None)
        if side is None:
            continue
        local = name[len(side):]
        twin = "\\" + SIDE_B + local
        if side == SIDE_A and widths.get(twin) != widths["\\" + name]:
            sys.exit(f"flop {cell['q']} has no twin {twin}")
        kept = []
        for wire, index in bits:
            free = False
            for regex, free_set, number in patterns:
                if regex.match(local) and (free_set is None or index in free_set):
                    if side == SIDE_A:
                        used[number] += 1
                    free = True
            if not free:
                kept.append((wire, index))
            elif side == SIDE_A:
                free_bits += 1
        if not kept:
            cut[cell["name"]] = cell
        elif side == SIDE_A:
            compared.append((kept, [(twin, index) for _, index in kept], local))

    unused = [number for number, count in used.items() if count == 0]
    if unused:
        sys.exit(f"{args.data}: lines {unused} match no flip-flop")

    # Cells appended at the end of the module: per register one $eq, an $assert in every
    # cycle and an $assume in the reset cycle, because both copies power up alike. The
    # assertion is not gated by rst_n. In the reset cycle it follows from the assumption, so
    # the property is the same, but the induction step then assumes plain equalities, which
    # the solver substitutes. Gated, it took bitwuzla ten times as long.
    extra = [
        "  wire $ct_in_reset",
        "  cell $not $ct_reset_not",
        "    parameter \\A_SIGNED 0",
        "    parameter \\A_WIDTH 1",
        "    parameter \\Y_WIDTH 1",
        "    connect \\A \\rst_n",
        "    connect \\Y $ct_in_reset",
        "  end",
    ]
    labels = set()
    for index, (kept, twin_bits, local) in enumerate(compared):
        equal = f"$ct_equal_{index}"
        label = f"{local}[{kept[0][1]}]" if len(kept) == 1 else f"{local}[{kept[-1][1]}:{kept[0][1]}]"
        if label in labels:
            label += f"#{index}"
        labels.add(label)
        extra += [
            f"  wire {equal}",
            f"  cell $eq $ct_compare_{index}",
            "    parameter \\A_SIGNED 0",
            "    parameter \\B_SIGNED 0",
            f"    parameter \\A_WIDTH {len(kept)}",
            f"    parameter \\B_WIDTH {len(kept)}",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {sigspec(kept)}",
            f"    connect \\B {sigspec(twin_bits)}",
            f"    connect \\Y {equal}",
            "  end",
            f"  cell $assert \\equal:{label}",
            f"    connect \\A {equal}",
            "    connect \\EN 1'1",
            "  end",
            f"  cell $assume \\power_up:{label}",
            f"    connect \\A {equal}",
            "    connect \\EN $ct_in_reset",
            "  end",
        ]

    # Reachable ranges of engine a pointers and counters, which the induction needs
    # where an index past the end would read an undefined word
    if args.bounds:
        for number, line in enumerate(open(args.bounds), start=1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 3 or words[1] not in ("<", "<="):
                sys.exit(f"{args.bounds}:{number}: expected NAME < VALUE or NAME <= VALUE")
            wire = "\\" + SIDE_A + words[0]
            if wire not in widths:
                sys.exit(f"{args.bounds}:{number}: no register {words[0]}")
            width = widths[wire]
            limit = int(words[2])
            kind = "$lt" if words[1] == "<" else "$le"
            index = f"bound_{number}"
            extra += [
                f"  wire $ct_{index}",
                f"  cell {kind} $ct_compare_{index}",
                "    parameter \\A_SIGNED 0",
                "    parameter \\B_SIGNED 0",
                f"    parameter \\A_WIDTH {width}",
                "    parameter \\B_WIDTH 32",
                "    parameter \\Y_WIDTH 1",
                f"    connect \\A {wire}",
                f"    connect \\B 32'{limit:032b}",
                f"    connect \\Y $ct_{index}",
                "  end",
                f"  cell $assert \\bound:{words[0]}",
                f"    connect \\A $ct_{index}",
                "    connect \\EN \\rst_n",
                "  end",
            ]

    for index, cell in enumerate(cut.values()):
        extra += [
            f"  cell $anyseq $ct_free_{index}",
            f"    parameter \\WIDTH {cell['width']}",
            f"    connect \\Y {cell['q']}",
            "  end",
        ]

    output = []
    inside = False
    skipping = False
    for line in lines:
        if line.startswith("module "):
            inside = line.split()[1] == "\\" + args.top
        if inside and line.startswith("  cell ") and line.split()[2] in cut:
            skipping = True
        if skipping:
            skipping = line != "  end"
            continue
        if inside and line == "end":
            output += extra
            inside = False
        output.append(line)
    open(args.out, "w").write("\n".join(output) + "\n")

    if args.list:
        with open(args.list, "w") as handle:
            for kept, _, local in compared:
                handle.write(f"{local} {len(kept)} bits\n")
    bits = sum(len(kept) for kept, _, _ in compared)
    print(f"relational invariant: {bits} register bits of {len(compared)} flops equal, "
          f"{free_bits} data bits free, {len(cut)} data flops of the two engines cut")


if __name__ == "__main__":
    main()
