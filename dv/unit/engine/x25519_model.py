#!/usr/bin/env python3
"""The X25519 program run on Python integers, against the function of RFC 7748 section 5."""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import gen_curve_pkg as curve  # noqa: E402
import ucode_asm  # noqa: E402
import ucode_model as model  # noqa: E402

SOURCES = [os.path.join(ROOT, "rtl", "ucode", name) for name in ("x25519.py",
                                                                 "x25519_key_load.py")]
FIXTURE = os.path.join(ROOT, "dv", "tests", "fixtures", "x25519_rfc7748.txt")
P = curve.X25519_P
MASK64 = (1 << 64) - 1
U_MASK = (1 << 255) - 1

# The LDC index runs over the constants of every curve
model.CONSTS = [value for _, value, _ in curve.p256_constants() + curve.p384_constants()
                + curve.p521_constants() + curve.x25519_constants()]


class Engine(model.Engine):
    """The shared model with the single-bit scalar command that the ladder selects by."""

    def run_unit(self, ins):
        if ins.kind == "SC" and ins.op == "BIT":
            imm = ins.f["imm"]
            if ins.f["index"]:
                imm = (imm + self.counters[ins.f["counter"]]) & 0x3FF
            if self.digit is not None:
                raise model.ModelError("bit offered twice")
            self.counts["SC"] = self.counts.get("SC", 0) + 1
            self.digit = (0, (self.scalar[ins.f["mod_sel"]] >> imm) & 1)
            return
        super().run_unit(ins)


# RFC 7748 SECTION 5, AS WRITTEN THERE
def decode_little_endian(data):
    return sum(data[i] << (8 * i) for i in range(len(data)))


def decode_u_coordinate(data):
    data = bytearray(data)
    data[-1] &= 0x7F
    return decode_little_endian(data)


def decode_scalar(data):
    data = bytearray(data)
    data[0] &= 248
    data[31] &= 127
    data[31] |= 64
    return decode_little_endian(data)


def cswap(swap, x_2, x_3):
    dummy = (0 - swap) & (x_2 ^ x_3)
    return x_2 ^ dummy, x_3 ^ dummy


def rfc_x25519(k_bytes, u_bytes):
    k = decode_scalar(k_bytes)
    u = decode_u_coordinate(u_bytes)
    a24 = 121665
    x_1 = u
    x_2, z_2, x_3, z_3 = 1, 0, u, 1
    swap = 0
    for t in reversed(range(255)):
        k_t = (k >> t) & 1
        swap ^= k_t
        x_2, x_3 = cswap(swap, x_2, x_3)
        z_2, z_3 = cswap(swap, z_2, z_3)
        swap = k_t
        a = x_2 + z_2
        aa = a * a
        b = x_2 - z_2
        bb = b * b
        e = aa - bb
        c = x_3 + z_3
        d = x_3 - z_3
        da = d * a
        cb = c * b
        x_3 = (da + cb) ** 2 % P
        z_3 = x_1 * (da - cb) ** 2 % P
        x_2 = aa * bb % P
        z_2 = e * (aa + a24 * e) % P
    x_2, x_3 = cswap(swap, x_2, x_3)
    z_2, z_3 = cswap(swap, z_2, z_3)
    return (x_2 * pow(z_2, P - 2, P) % P).to_bytes(32, "little")


def library_x25519(k_bytes, u_bytes):
    """The cryptography package's X25519, None where it refuses an all-zero output."""
    from cryptography.hazmat.primitives.asymmetric.x25519 import (X25519PrivateKey,
                                                                  X25519PublicKey)
    private = X25519PrivateKey.from_private_bytes(bytes(k_bytes))
    try:
        return private.exchange(X25519PublicKey.from_public_bytes(bytes(u_bytes)))
    except ValueError:
        return None


# CASES
def clamp(k):
    return (k & ~7 & U_MASK) | (1 << 254)


def on_curve(u):
    """True when u^3 + A u^2 + u is a square, so u is the x of a point of the curve."""
    value = (u * u * u + curve.X25519_A * u * u + u) % P
    return value == 0 or pow(value, (P - 1) // 2, P) == 1


def small_order_u():
    """u of every point whose order divides 8, on the curve and on its twist."""
    found = {0}
    rng = random.Random(7748)
    for _ in range(32):
        u = rng.randrange(2, P)
        cofactor = curve.X25519_L if on_curve(u) else curve.X25519_LT
        for scale in (1, 2, 4):
            value = ladder_x(scale * cofactor, u)
            if value is not None:
                found.add(value)
    # 0 (order 2), 1 (order 4), -1 (order 4 on the twist) and two of order 8
    assert len(found) == 5 and {1, P - 1} < found, found
    return sorted(found)


def ladder_x(k, u):
    """x(k P) by the plain ladder, None at infinity."""
    x_2, z_2, x_3, z_3 = 1, 0, u, 1
    for t in reversed(range(k.bit_length())):
        if (k >> t) & 1:
            x_2, z_2, x_3, z_3 = x_3, z_3, x_2, z_2
        a, b, c, d = x_2 + z_2, x_2 - z_2, x_3 + z_3, x_3 - z_3
        da, cb = d * a, c * b
        x_3, z_3 = (da + cb) ** 2 % P, u * (da - cb) ** 2 % P
        aa, bb = a * a, b * b
        x_2, z_2 = aa * bb % P, (aa - bb) * (aa + 121665 * (aa - bb)) % P
        if (k >> t) & 1:
            x_2, z_2, x_3, z_3 = x_3, z_3, x_2, z_2
    return None if z_2 == 0 else x_2 * pow(z_2, P - 2, P) % P


def read_fixture():
    fields = {"k": [], "u": [], "out": []}
    with open(FIXTURE, encoding="ascii") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            key, value = line.split()
            fields[key].append(bytes.fromhex(value))
    return list(zip(fields["k"], fields["u"], fields["out"]))


def build_cases(rng, count):
    """(name, k bytes, u bytes, r): k and u as the host writes them."""
    cases = []
    for index, (k, u, _) in enumerate(read_fixture()):
        cases.append((f"rfc7748_{index}", k, u, rng.getrandbits(64)))

    def add(name, k, u, r):
        cases.append((name, k.to_bytes(32, "little"), u.to_bytes(32, "little"), r))

    for index in range(count):
        add(f"random_{index}", rng.getrandbits(256), rng.getrandbits(256), rng.getrandbits(64))

    # non-canonical u: p and above, and bit 255 set
    for index, u in enumerate((P, P + 1, P + 9, P + 18, U_MASK, P + rng.randrange(19))):
        add(f"noncanonical_{index}", rng.getrandbits(256), u, rng.getrandbits(64))
    add("bit255_set", rng.getrandbits(256), (1 << 255) | 9, rng.getrandbits(64))

    # points of order dividing 8, reduced and plus p where that still fits
    for index, u in enumerate(small_order_u()):
        add(f"low_order_{index}", rng.getrandbits(256), u, rng.getrandbits(64))
        if u + P <= U_MASK:
            add(f"low_order_{index}_plus_p", rng.getrandbits(256), u + P, MASK64)

    # twist points, the blinding word zero and all-ones
    twist = [2] + [u for u in (rng.randrange(2, P) for _ in range(40)) if not on_curve(u)][:2]
    assert not on_curve(2)
    for index, u in enumerate(twist):
        for r in (0, MASK64, rng.getrandbits(64)):
            add(f"twist_{index}_r{r:x}", rng.getrandbits(256), u, r)

    # clamp edges: the least and greatest clamped scalars and extreme weights
    for name, k in (("k_min", 0), ("k_max", (1 << 256) - 1), ("k_min_plus_8", 8),
                    ("k_alternating", int("55" * 32, 16)), ("k_sparse", 1 << 200)):
        for r in (0, MASK64):
            add(f"{name}_r{r:x}", k, 9, r)

    # k' P = -P, so the ladder ends with R_1 at infinity, and k' P = P on the twist
    k_minus_one = (1 << 254) + 8 * (((-1 - (1 << 254)) * pow(8, -1, curve.X25519_L))
                                    % curve.X25519_L)
    k_plus_one = (1 << 254) + 8 * (((1 - (1 << 254)) * pow(8, -1, curve.X25519_LT))
                                   % curve.X25519_LT)
    assert k_minus_one == clamp(k_minus_one) and k_plus_one == clamp(k_plus_one)
    twist_prime_order = ladder_x(4, twist[1])
    for r in (rng.getrandbits(64), MASK64):
        add(f"k_minus_one_mod_l_r{r:x}", k_minus_one, curve.X25519_U, r)
        add(f"k_one_mod_twist_r{r:x}", k_plus_one, twist_prime_order, r)
    return cases


# The engine bench's short run in make test takes one case of each kind, the sweep every case
CI_CASES = ("rfc7748_0", "noncanonical_2", "bit255_set", "low_order_0", "low_order_1_plus_p",
            "twist_0_r0", "twist_0_rffffffffffffffff", "k_min_r0", "k_max_rffffffffffffffff",
            "k_minus_one_mod_l_rffffffffffffffff", "k_one_mod_twist_rffffffffffffffff")


def run_case(code, prog, k_bytes, u_bytes, r, hook=None):
    """Stage as the dispatcher does and run; returns the engine and u' as an integer."""
    engine = Engine(code)
    engine.write(0, 4, decode_u_coordinate(u_bytes))
    engine.write(128, 4, decode_scalar(k_bytes))
    engine.mem[144] = r
    engine.run(prog["entry"], hook=hook)
    return engine, engine.read(160, 4)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=int, default=4, help="random cases")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--write-cases", metavar="PATH",
                        help="write the directed cases for the engine bench and stop")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.write_cases:
        with open(args.write_cases, "w", encoding="ascii") as out:
            out.write("# X25519 engine cases, written by dv/unit/engine/x25519_model.py "
                      "--write-cases\n")
            out.write("# name, k and u as the host writes them (little-endian bytes), "
                      "blinding word r, and the run that takes the case (ci or sweep)\n")
            for name, k, u, r in build_cases(rng, 0):
                run = "ci" if name in CI_CASES else "sweep"
                out.write(f"{name} {k.hex()} {u.hex()} {r:016x} {run}\n")
        return 0
    code, programs = ucode_asm.assemble(SOURCES)
    prog = [p for p in programs if p["name"] == "X25519_X25519"][0]
    failures = 0

    def verdict(name, error):
        nonlocal failures
        if error:
            failures += 1
            print(f"TEST x25519_model_{name} FAIL {error}")
        else:
            print(f"TEST x25519_model_{name} PASS")

    # The fixture checks the reference function before it checks anything else
    for index, (k, u, out) in enumerate(read_fixture()):
        got = rfc_x25519(k, u)
        verdict(f"reference_{index}", "" if got == out else f"got {got.hex()}")

    steps = set()
    for name, k, u, r in build_cases(rng, args.cases):
        want = rfc_x25519(k, u)
        library = library_x25519(k, u)
        try:
            engine, result = run_case(code, prog, k, u, r)
        except model.ModelError as error:
            verdict(name, str(error))
            continue
        steps.add(engine.steps)
        zero = want == bytes(32)
        if library != (None if zero else want):
            verdict(name, "the reference and the cryptography package disagree")
        elif engine.fault:
            verdict(name, "ladder relation flagged a fault")
        elif engine.zero != zero:
            verdict(name, f"zero-result status {engine.zero}, want {zero}")
        elif result != decode_little_endian(want):
            verdict(name, f"got {result:064x} want {decode_little_endian(want):064x}")
        else:
            verdict(name, "")
    verdict("steps", "" if len(steps) == 1 else f"instruction counts differ: {sorted(steps)}")

    # A flipped bit in either point of the final pair must end FAULT with no result
    label = prog.get("base", prog["entry"]) + prog["asm"].labels["ladder_check"]
    for register in ("x0", "z0", "x1", "z1"):
        addr = prog["asm"].regs[register]

        def corrupt(pc, engine, addr=addr):
            if pc == label:
                engine.mem[addr] ^= 1 << 17

        k, u, r = rng.getrandbits(256), rng.getrandbits(255), rng.getrandbits(64)
        engine, result = run_case(code, prog, k.to_bytes(32, "little"),
                                  u.to_bytes(32, "little"), r, hook=corrupt)
        verdict(f"fault_{register}", "" if engine.fault and result == 0
                else "corrupted pair not caught")

    print(f"model: {len(prog['asm'].code)} instructions, {max(steps)} steps", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
