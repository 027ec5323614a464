#!/usr/bin/env python3
"""Write the RSA keys of the top-level tests from seeded primes, one "name hex" value a line."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import rsa_primes  # noqa: E402

# name, size code, modulus bits, short (p < q and one bit short), p below q
KEYS = [
    ("rsa2048", 4, 2048, False, False),
    ("rsa2047", 4, 2048, True, True),
    ("rsa3071", 5, 3072, True, True),
    ("rsa4095", 6, 4096, True, True),
]


def key_lines(name, size, bits, short, p_below_q, rng):
    e = 65537
    p, q = rsa_primes.key_primes(bits, e, rng, short, p_below_q)
    n = p * q
    d = pow(e, -1, (p - 1) * (q - 1))
    values = {
        "n": n,
        "e": e,
        "p": p,
        "q": q,
        "dp": d % (p - 1),
        "dq": d % (q - 1),
        "qinv": pow(q, -1, p),
    }
    lines = [f"{name}_size {size:x}"]
    lines += [f"{name}_{field} {value:x}" for field, value in values.items()]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=2048)
    parser.add_argument("output")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = [
        "# RSA keys of the top-level tests, written by dv/scripts/gen_top_rsa_keys.py.",
        "# Short keys have p < q and a modulus one bit below the size.",
    ]
    for key in KEYS:
        lines += key_lines(*key, rng)
    with open(args.output, "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
