#!/usr/bin/env python3
"""Copy the RTL tree and plant a timing leak in the copy for the constant-time proof.

The leak makes a control decision on a secret bit: the operand RAM skips the staging
write of a word whose low bit is clear, so the bank write enables of the two engines
differ as soon as their staged keys differ in that bit. The proof must fail on the copy
with a counterexample. The product tree is never changed.
"""

import argparse
import pathlib
import shutil
import sys

LEAKS = {
    "staging": (
        "rtl/engine/msl_opram.sv",
        "bank_wr_en[c][b]   = staging_writes && st_wr_set[b];",
        "bank_wr_en[c][b]   = staging_writes && st_wr_set[b] && st_wr_banks[b][0];",
    ),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--leak", choices=sorted(LEAKS), default="staging")
    parser.add_argument("--out", required=True, help="folder that receives the copy")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    if out.exists():
        shutil.rmtree(out)
    shutil.copytree("rtl", out / "rtl")

    path, anchor, planted = LEAKS[args.leak]
    target = out / path
    text = target.read_text()
    if text.count(anchor) != 1:
        sys.exit(f"leak {args.leak}: the line to change is not found exactly once in {path}")
    target.write_text(text.replace(anchor, planted))
    print(f"leak {args.leak} planted in {target}")


if __name__ == "__main__":
    main()
