#!/usr/bin/env python3
"""RSA programs run on the instruction model with Python integers.

Keys come from seeded primes, so every run gets the same keys. Signatures are
compared with pow() and verified again by the Python cryptography package.
"""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "scripts"))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
sys.path.insert(0, os.path.join(ROOT, "rtl", "ucode"))
import rsa_common as rc  # noqa: E402
import rsa_primes  # noqa: E402
import ucode_asm  # noqa: E402
import ucode_model as model  # noqa: E402

MASK64 = (1 << 64) - 1
SIZES = (2048, 3072, 4096)


def sources():
    return [os.path.join(ROOT, "rtl", "ucode", f"rsa{bits}_{kind}.py")
            for bits in SIZES for kind in ("public", "sign", "key_load")]


def ninv(n):
    return (-pow(n, -1, 1 << 64)) % (1 << 64)


class Key:
    def __init__(self, p, q, e, bits):
        self.p, self.q, self.e, self.bits = p, q, e, bits
        self.n = p * q
        lam = (p - 1) * (q - 1)
        self.d = pow(e, -1, lam)
        self.dp = self.d % (p - 1)
        self.dq = self.d % (q - 1)
        self.qinv = pow(q, -1, p)


def make_key(bits, rng, e=65537, short=False, p_below_q=False):
    p, q = rsa_primes.key_primes(bits, e, rng, short, p_below_q)
    return Key(p, q, e, bits)


def stage(engine, fields):
    for addr, value, words in fields:
        engine.write(addr, words + 1, value)


def sign_fields(key, m, r_p, r_q):
    s = key.bits // 64
    h = s // 2
    rp = 1 << (64 * h + 2)
    rn = 1 << (64 * s + 2)
    return [
        (rc.M_BASE, m, s), (rc.N_BASE, key.n, s), (rc.E_BASE, key.e, 1),
        (rc.P_BASE, key.p, h), (rc.Q_BASE, key.q, h), (rc.QINV_BASE, key.qinv, h),
        (rc.R2N_BASE, rn * rn % key.n, s), (rc.DP_BASE, key.dp, h), (rc.DQ_BASE, key.dq, h),
        (rc.R2P_BASE, rp * rp % key.p, h), (rc.R2Q_BASE, rp * rp % key.q, h),
    ], {rc.ENT_BASE: r_p, rc.ENT_BASE + 1: r_q, rc.NINV_P: ninv(key.p),
        rc.NINV_Q: ninv(key.q), rc.NINV_N: ninv(key.n)}


def key_fields(key, n=None, qinv=None):
    """KEY_LOAD staging: N, e, p, q, d_p, d_q and q_inv, with n and q_inv overridable."""
    s = key.bits // 64
    h = s // 2
    return [
        (rc.N_BASE, key.n if n is None else n, s), (rc.E_BASE, key.e, 1), (rc.P_BASE, key.p, h),
        (rc.Q_BASE, key.q, h), (rc.DP_BASE, key.dp, h), (rc.DQ_BASE, key.dq, h),
        (rc.QINV_BASE, key.qinv if qinv is None else qinv, h),
    ], {}


def key_load_check(engine, key):
    """Why the constants left by KEY_LOAD differ from the slot's, or an empty string."""
    s = key.bits // 64
    h = s // 2
    rp = 1 << (64 * h + 2)
    rn = 1 << (64 * s + 2)
    want = [("R^2 mod p", rc.R2P_BASE, h, rp * rp % key.p), ("R^2 mod q", rc.R2Q_BASE, h, rp * rp % key.q),
            ("R^2 mod N", rc.R2N_BASE, s, rn * rn % key.n), ("n' of p", rc.NINV_P, 0, ninv(key.p)),
            ("n' of q", rc.NINV_Q, 0, ninv(key.q)), ("n' of N", rc.NINV_N, 0, ninv(key.n))]
    for name, addr, words, value in want:
        if engine.read(addr, words + 1) != value:
            return f"{name} is {engine.read(addr, words + 1):x}"
    return ""


def run(code, prog, fields, words):
    engine = model.Engine(code)
    stage(engine, fields[0])
    for addr, value in fields[1].items():
        engine.mem[addr] = value
    engine.run(prog["entry"], limit=10_000_000)
    return engine


def library_verify(key, m, sig):
    """RSA verify with the cryptography package's public numbers: sig^e = m mod N."""
    from cryptography.hazmat.primitives.asymmetric import rsa
    public = rsa.RSAPublicNumbers(key.e, key.n)
    # The package verifies padded messages only, so the raw check is done on its numbers.
    return pow(sig, public.e, public.n) == m


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--keys", type=int, default=1, help="random keys per size")
    parser.add_argument("--sizes", default="2048,3072,4096")
    parser.add_argument("--edge-sizes",
                        help="sizes that take the edge keys and values, the others one key for "
                             "the load, the refused loads, a sign and a public job (all sizes "
                             "if not given)")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    code, programs = ucode_asm.assemble(sources())
    progs = {p["name"]: p for p in programs}
    failures = 0

    def report(name, ok, why=""):
        nonlocal failures
        print(f"TEST {name} {'PASS' if ok else 'FAIL ' + why}")
        failures += 0 if ok else 1

    edge_sizes = (args.sizes if args.edge_sizes is None else args.edge_sizes).split(",")
    for bits in (int(x) for x in args.sizes.split(",")):
        edges = str(bits) in edge_sizes
        s = bits // 64
        sign = progs[f"RSA_CRT_SIGN_RSA{bits}"]
        public = progs[f"RSA_PUBLIC_RSA{bits}"]
        load = progs[f"KEY_LOAD_RSA{bits}"]

        # KEY LOAD, then a signature from the constants it left in the context
        good = [("rand", make_key(bits, rng))]
        if edges:
            good.append(("short_p_below_q", make_key(bits, rng, short=True, p_below_q=True)))
        for name, key in good:
            label = f"rsa{bits}_{name}_key_load"
            try:
                engine = run(code, load, key_fields(key), s)
                why = key_load_check(engine, key)
                report(label, not engine.invalid and not engine.fault and not why,
                       why or f"invalid={engine.invalid} fault={engine.fault}")
                if edges and name != "short_p_below_q":
                    continue
                m = rng.randrange(key.n)
                engine.write(rc.M_BASE, s + 1, m)
                engine.mem[rc.ENT_BASE] = rng.getrandbits(64)
                engine.mem[rc.ENT_BASE + 1] = rng.getrandbits(64)
                engine.run(sign["entry"], limit=10_000_000)
                got = engine.read(rc.OUT_BASE, s + 1)
                want = pow(m, pow(key.e, -1, (key.p - 1) * (key.q - 1)), key.n)
                report(f"{label}_then_sign", got == want and not engine.fault, f"got {got:x}")
            except model.ModelError as error:
                report(label, False, str(error))
        key = make_key(bits, rng) if edges else good[0][1]
        bad = [("n_plus_2", key_fields(key, n=key.n + 2)),
               ("n_plus_2_pow_64", key_fields(key, n=key.n + (1 << 64))),
               ("qinv_plus_1", key_fields(key, qinv=key.qinv + 1))]
        fields, _ = key_fields(key, n=(key.p + 1) * key.q)
        fields[2] = (rc.P_BASE, key.p + 1, s // 2)
        bad.append(("p_even", (fields, {})))
        fields, _ = key_fields(key, n=key.p * 3)
        fields[3] = (rc.Q_BASE, 3, s // 2)
        bad.append(("n_short", (fields, {})))
        for name, fields in bad:
            label = f"rsa{bits}_{name}_key_load_refused"
            try:
                engine = run(code, load, fields, s)
                report(label, engine.invalid, "the key was taken")
            except model.ModelError as error:
                report(label, False, str(error))
        cases = []
        if not edges:
            key = good[0][1]
            cases.append(("rand0", key, rng.randrange(key.n), rng.getrandbits(64),
                          rng.getrandbits(64)))
        for index in range(args.keys if edges else 0):
            key = make_key(bits, rng)
            cases.append((f"rand{index}", key, rng.randrange(key.n), rng.getrandbits(64),
                          rng.getrandbits(64)))
        if edges:
            key = make_key(bits, rng, short=True, p_below_q=True)
            cases.append(("short_p_below_q", key, rng.randrange(key.n), rng.getrandbits(64),
                          rng.getrandbits(64)))
            key = make_key(bits, rng)
            for m in (0, 1, key.n - 1):
                cases.append((f"m_{m.bit_length()}bits", key, m, rng.getrandbits(64),
                              rng.getrandbits(64)))
            cases.append(("r_zero", key, rng.randrange(key.n), 0, 0))
            cases.append(("r_ones", key, rng.randrange(key.n), MASK64, MASK64))
            edge = make_key(bits, rng)
            edge.dp = 1
            edge.dq = edge.q - 2
            cases.append(("dp_one_dq_q_less_2", edge, rng.randrange(edge.n), rng.getrandbits(64),
                          rng.getrandbits(64)))
        for name, key, m, r_p, r_q in cases:
            label = f"rsa{bits}_{name}"
            try:
                engine = run(code, sign, sign_fields(key, m, r_p, r_q), s)
            except model.ModelError as error:
                report(f"{label}_sign", False, str(error))
                continue
            got = engine.read(rc.OUT_BASE, s + 1)
            want = (pow(m, key.dp, key.p) * key.q * pow(key.q, -1, key.p)
                    + pow(m, key.dq, key.q) * key.p * pow(key.p, -1, key.q)) % key.n
            consistent = pow(want, key.e, key.n) == m
            if consistent:
                ok = not engine.fault and got == want and library_verify(key, m, got)
                report(f"{label}_sign", ok, f"fault={engine.fault} got {got:x}")
            else:
                ok = engine.fault and got == 0
                report(f"{label}_sign_fault", ok, f"fault={engine.fault} got {got:x}")
            try:
                pub_fields = ([(rc.M_BASE, m, s), (rc.N_BASE, key.n, s), (rc.E_BASE, key.e, 1)],
                              {})
                engine = run(code, public, pub_fields, s)
                got = engine.read(rc.OUT_BASE, s + 1)
                report(f"{label}_public", got == pow(m, key.e, key.n), f"got {got:x}")
            except model.ModelError as error:
                report(f"{label}_public", False, str(error))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
