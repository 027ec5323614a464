#!/usr/bin/env python3
"""Cycle estimate of a microcode program under in-order issue and the register scoreboard.

The unit latencies are those seen in sequencer bench traces. The estimate steers
program changes; the bench measures the real figure.
"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import ucode_asm  # noqa: E402
from ucode_asm import Timing  # noqa: E402

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("sources", nargs="*", default=["rtl/ucode/p256_sign.py"])
    args = parser.parse_args()
    os.chdir(ROOT)
    code, programs = ucode_asm.assemble(args.sources)
    for prog in programs:
        timing = Timing(code)
        marks = {prog["base"] + pc: name for name, pc in prog["asm"].labels.items()}
        print(f"{prog['name']}: about {timing.run(prog['entry'], marks)} cycles")


if __name__ == "__main__":
    main()
