#!/usr/bin/env python3
"""Instruction-level model of the engine microcode, run with Python integers.

It executes the assembled program with the unit semantics of the multiplier,
the add/subtract unit and the scalar unit, checks every operand range the
units rely on, and compares the P-256 programs' results with an independent
affine computation.
"""

import argparse
import functools
import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import gen_curve_pkg as curve  # noqa: E402
import ucode_asm  # noqa: E402

MASK64 = (1 << 64) - 1
CONSTS = [value for _, value, _ in curve.p256_constants() + curve.p384_constants() +
          curve.p521_constants() + curve.x25519_constants()]


class ModelError(Exception):
    pass


# A program loads a few moduli and multiplies thousands of times under each, and one
# inverse modulo R costs about ten products at 4,096 bits, so the inverses are kept.
@functools.lru_cache(maxsize=256)
def negated_inverse(n, bits):
    return -pow(n, -1, 1 << bits) % (1 << bits)


class WordMemory:
    """Context words in one byte array, so that an operand is read or written in one slice"""

    def __init__(self, words):
        self.words = words
        self.data = bytearray(8 * words)

    def check(self, addr, nwords):
        if addr < 0 or nwords < 0 or addr + nwords > self.words:
            raise IndexError(f"words {addr} to {addr + nwords - 1} outside the context")

    def __len__(self):
        return self.words

    def __getitem__(self, addr):
        self.check(addr, 1)
        return int.from_bytes(self.data[8 * addr:8 * addr + 8], "little")

    def __setitem__(self, addr, value):
        self.check(addr, 1)
        self.data[8 * addr:8 * addr + 8] = value.to_bytes(8, "little")

    def __iter__(self):
        for addr in range(self.words):
            yield int.from_bytes(self.data[8 * addr:8 * addr + 8], "little")

    def read(self, addr, nwords):
        self.check(addr, nwords)
        return int.from_bytes(self.data[8 * addr:8 * (addr + nwords)], "little")

    def write(self, addr, nwords, value):
        self.check(addr, nwords)
        self.data[8 * addr:8 * (addr + nwords)] = value.to_bytes(8 * nwords, "little")


class Engine:
    def __init__(self, code):
        self.code = code
        self.mem = WordMemory(ucode_asm.CTX_WORDS)
        self.cache = [None, None]
        self.scalar = [0, 0]
        self.digit = None
        self.flag = 0
        self.fault = False
        self.zero = False
        self.invalid = False
        self.rejected = False
        self.counters = [0] * 4
        self.stack = []
        self.steps = 0
        self.counts = {}
        self.trace = None  # list of (pc, dst, value) when set

    # MEMORY
    def read(self, addr, nwords):
        return self.mem.read(addr, nwords)

    def write(self, addr, nwords, value):
        if value < 0 or value >= 1 << (64 * nwords):
            raise ModelError(f"value does not fit {nwords} words at {addr}")
        self.mem.write(addr, nwords, value)

    def modulus(self, sel, words):
        entry = self.cache[sel]
        if entry is None:
            raise ModelError(f"modulus cache entry {sel} empty")
        if entry[2] != words:
            raise ModelError(f"cache entry {sel} holds {entry[2]} words, command has {words}")
        return entry

    # UNITS
    def mont(self, a, b, sel, words):
        n, ninv, _ = self.modulus(sel, words)
        if a >> (64 * words) >= 4 or b >> (64 * words) >= 4:
            raise ModelError("multiplier operand guard word above 3")
        if b >= 2 * n:
            raise ModelError("multiplier operand B not below 2N")
        rbits = 64 * words + 2
        r = 1 << rbits
        if negated_inverse(n, 64) != ninv and n % 2:
            raise ModelError("n' does not match the modulus")
        m = (a * b * negated_inverse(n, rbits)) % r
        out = (a * b + m * n) >> rbits
        if out >= 2 * n:
            raise ModelError("Montgomery product not below 2N")
        return out

    def addsub(self, op, a, b, n):
        if op == "ADD":
            total = a + b
            return total - 2 * n if total - 2 * n >= 0 else total
        if op == "SUB":
            diff = a - b
            return diff if diff >= 0 else diff + 2 * n
        raise ValueError(op)

    def booth(self, value, window):
        def bit(i):
            return (value >> i) & 1 if i >= 0 else 0
        return (-8 * bit(4 * window + 3) + 4 * bit(4 * window + 2) + 2 * bit(4 * window + 1)
                + bit(4 * window) + bit(4 * window - 1))

    def run_unit(self, ins):
        f = ins.f
        words = f["words"]
        vw = words + 1
        kind, op = ins.kind, ins.op
        self.counts[kind] = self.counts.get(kind, 0) + 1
        imm = f["imm"]
        if f["index"]:
            imm = (imm + self.counters[f["counter"]]) & 0x3FF
        if kind == "MUL":
            if op == "LDMOD":
                self.cache[f["mod_sel"]] = (self.read(f["src_a"], vw), self.mem[f["src_b"]], words)
                return
            if op == "CLEAR":
                self.cache = [None, None]
                return
            a = self.read(f["src_a"], vw)
            b = self.read(f["src_b"], vw)
            product = self.mont(a, b, f["mod_sel"], words)
            if op != "AB":
                n = self.modulus(f["mod_sel"], words)[0]
                c = self.read(f["src_c"], vw)
                if c >= 2 * n:
                    raise ModelError("AB +/- C operand C not below 2N")
                product = self.addsub("ADD" if op == "ABPC" else "SUB", product, c, n)
            self.write(f["dst"], vw, product)
            return
        if kind == "AS":
            src_a = f["src_a"]
            if f["guard"] and (self.fault or self.zero or self.invalid or self.rejected):
                src_a = f["src_b"]
            if op in ("ADD", "SUB", "DBL"):
                n = self.modulus(f["mod_sel"], words)[0]
                a = self.read(src_a, vw)
                b = a if op == "DBL" else self.read(f["src_b"], vw)
                if a >= 2 * n or b >= 2 * n:
                    raise ModelError(f"{op} operand not below 2N")
                self.write(f["dst"], vw, self.addsub("ADD" if op == "DBL" else op, a, b, n))
            elif op == "COPY":
                self.write(f["dst"], vw, self.read(src_a, vw))
            elif op == "LDZ":
                self.write(f["dst"], vw, 0)
            elif op == "LDC":
                self.write(f["dst"], vw, CONSTS[imm] & ((1 << (64 * vw)) - 1))
            elif op == "CANON":
                n = self.modulus(f["mod_sel"], words)[0]
                a = self.read(src_a, vw)
                self.write(f["dst"], vw, a - n if a >= n else a)
            elif op == "CMP":
                self.flag = int(self.read(src_a, vw) < self.read(f["src_b"], vw))
            elif op == "SCAN":
                self.scan(f, imm, vw, words)
            elif op == "SEL":
                if self.digit is None:
                    raise ModelError("select without a bit")
                bit = self.digit[1]
                self.digit = None
                self.write(f["dst"], vw, self.read(f["src_b"] if bit else src_a, vw))
            elif op == "CLEAR":
                pass
            else:
                raise ValueError(op)
            return
        if kind == "SC":
            if op == "BLIND":
                k = self.read(f["src_a"], vw)
                m = self.read(f["src_c"], vw)
                self.scalar[f["mod_sel"]] = k + self.mem[f["src_b"]] * m
            elif op == "DIGIT":
                if self.digit is not None:
                    raise ModelError("digit offered twice")
                self.digit = (self.booth(self.scalar[f["mod_sel"]], imm), 0)
            elif op in ("NIBBLE", "PAIR"):
                if self.digit is not None:
                    raise ModelError("digit offered twice")
                width = 4 if op == "NIBBLE" else 2
                self.digit = ((self.scalar[f["mod_sel"]] >> (width * imm)) & ((1 << width) - 1), 0)
            elif op == "CLEAR":
                self.scalar = [0, 0]
            elif op == "NINV":
                # An even word (a refused key) gives the unit's bit-serial result
                x = self.mem[f["src_a"]]
                acc, bits = 1, 0
                for step in range(64):
                    odd = acc & 1
                    acc = (acc + (x if odd else 0)) >> 1
                    bits |= odd << step
                self.mem[f["src_c"]] = bits
            elif op == "LOWMUL":
                self.mem[f["src_c"]] = self.mem[f["src_a"]] * self.mem[f["src_b"]] & MASK64
            else:
                raise ValueError(op)
            return
        raise ValueError(kind)

    def scan(self, f, imm, vw, words):
        entries = (imm & 0xF) + 1
        ncoords = ((imm >> 4) & 0x3) + 1
        signed = (imm >> 6) & 1
        if self.digit is None:
            raise ModelError("scan without a digit")
        digit = self.digit[0]
        self.digit = None
        magnitude = abs(digit) if signed else digit
        if magnitude > (entries if signed else entries - 1):
            raise ModelError("digit beyond the table")
        n = self.modulus(f["mod_sel"], words)[0]
        stride = vw
        if not signed:
            base = f["src_a"] + magnitude * ncoords * stride
            values = [self.read(base + c * stride, vw) for c in range(ncoords)]
        elif magnitude == 0:
            values = [0] * ncoords
            values[1 % ncoords] = self.read(f["src_b"], vw)
        else:
            base = f["src_a"] + (magnitude - 1) * ncoords * stride
            values = [self.read(base + c * stride, vw) for c in range(ncoords)]
            if signed and digit < 0:
                values[1] = self.addsub("SUB", 0, values[1], n)
        for c, value in enumerate(values):
            self.write(f["dst"] + c * stride, vw, value)

    # CONTROL
    def run(self, entry, limit=2_000_000, hook=None):
        pc = entry
        while True:
            if hook:
                hook(pc, self)
            self.steps += 1
            if self.steps > limit:
                raise ModelError("program does not end")
            ins = self.code[pc]
            pc += 1
            if ins.kind != "CTL":
                self.run_unit(ins)
                if self.trace is not None and ins.f["span_dst"]:
                    vw = ins.f["words"] + 1
                    self.trace.append((pc - 1, ins.f["dst"], self.read(ins.f["dst"], vw)))
                continue
            f = ins.f
            op = ins.op
            if op == "END":
                return
            if op in ("NOP", "SYNC"):
                continue
            if op == "JMP":
                pc = f["target"]
            elif op == "CALL":
                self.stack.append(pc)
                pc = f["target"]
            elif op == "RET":
                pc = self.stack.pop()
            elif op == "SETC":
                self.counters[f["counter"]] = f["imm"]
            elif op == "LOOP":
                self.counters[f["counter"]] -= 1
                if self.counters[f["counter"]] != 0:
                    pc = f["target"]
            elif op == "FAULT_IF":
                if self.flag == (f["imm"] & 1):
                    self.fault = True
            elif op == "ZERO_IF":
                if self.flag == (f["imm"] & 1):
                    self.zero = True
            elif op == "INVALID_IF":
                if self.flag == (f["imm"] & 1):
                    self.invalid = True
            elif op == "REJECT_IF":
                if self.flag == (f["imm"] & 1):
                    self.rejected = True
            elif op == "JMP_IF":
                if self.flag == (f["imm"] & 1):
                    pc = f["target"]
            else:
                raise ValueError(op)


# REFERENCE SIGNATURE
def nonce(entropy):
    seed = sum(entropy[i] << (64 * i) for i in range(5))
    return seed % (curve.P256_N - 1) + 1


def reference_sign(e, d, entropy):
    n = curve.P256_N
    k = nonce(entropy)
    point = curve.affine_mul(curve.P256_P, curve.P256_P - 3, k, (curve.P256_GX, curve.P256_GY))
    r = point[0] % n
    s = pow(k, -1, n) * (e + r * d) % n
    return r, s


def library_verify(e, d, r, s):
    """Check a signature with the Python cryptography package."""
    from cryptography.exceptions import InvalidSignature
    from cryptography.hazmat.primitives import hashes
    from cryptography.hazmat.primitives.asymmetric import ec, utils

    public = ec.derive_private_key(d, ec.SECP256R1()).public_key()
    try:
        public.verify(utils.encode_dss_signature(r, s), e.to_bytes(32, "big"),
                      ec.ECDSA(utils.Prehashed(hashes.SHA256())))
    except InvalidSignature:
        return False
    return True


def stage(engine, e, d, entropy):
    engine.write(0, 4, e)
    engine.write(128, 4, d)
    for i, word in enumerate(entropy):
        engine.mem[144 + i] = word


EC_SOURCES = ["p256_sign.py", "p256_verify.py", "p256_ecdh.py", "p384_ec.py", "p521_ec.py"]


# One assembly per run, because the scheduler takes longer than most programs' cases
@functools.lru_cache(maxsize=None)
def assembled():
    sources = [os.path.join(ROOT, "rtl", "ucode", source) for source in EC_SOURCES]
    return ucode_asm.assemble(sources)


def load_program(name):
    code, programs = assembled()
    prog = [p for p in programs if p["name"] == name][0]
    return code, prog


def sign_case(code, prog, e, d, entropy):
    engine = Engine(code)
    stage(engine, e, d, entropy)
    engine.run(prog["entry"])
    r = engine.read(160, 4)
    s = engine.read(176, 4)
    return engine, r, s


def edge_cases(rng):
    n = curve.P256_N
    cases = []
    for d in (1, n - 1, n - 2, (1 << 255) - 1, rng.randrange(1, n)):
        cases.append((rng.getrandbits(256), d, [rng.getrandbits(64) for _ in range(6)]))
    # seeds giving k = 1, n - 1, n - 2 and blinding words 0 and all-ones
    for k in (1, n - 1, n - 2, 2):
        seed = k - 1 + (n - 1) * rng.randrange(0, 1 << 60)
        words = [(seed >> (64 * i)) & MASK64 for i in range(5)]
        for blind in (0, MASK64):
            cases.append((rng.getrandbits(256), rng.randrange(1, n), words + [blind]))
    cases.append(((1 << 256) - 1, 1, [MASK64] * 6))
    cases.append((0, 1, [0] * 6))
    return cases


# VERIFY
class Domain:
    """A NIST curve for the reference computations: y^2 = x^3 - 3x + b over p, G of order n."""

    def __init__(self, name, words, p, n, b, gx, gy):
        self.name = name
        self.words = words
        self.p = p
        self.n = n
        self.b = b
        self.g = (gx, gy)
        self.bits = 64 * words

    def mul(self, k, point=None):
        return curve.affine_mul(self.p, self.p - 3, k % self.n, point or self.g)

    def add(self, first, second):
        return curve.affine_add(self.p, self.p - 3, first, second)

    def on_curve(self, point):
        x, y = point
        return (y * y - (x ** 3 - 3 * x + self.b)) % self.p == 0


P256 = Domain("P256", 4, curve.P256_P, curve.P256_N, curve.P256_B, curve.P256_GX, curve.P256_GY)
P384 = Domain("P384", 6, curve.P384_P, curve.P384_N, curve.P384_B, curve.P384_GX, curve.P384_GY)
P521 = Domain("P521", 9, curve.P521_P, curve.P521_N, curve.P521_B, curve.P521_GX, curve.P521_GY)
P256_G = P256.g


def p256_mul(k, point=None):
    return P256.mul(k, point)


def reference_verify(e, r, s, q, dom=P256):
    """Status of a verification with affine arithmetic: OK, SIG_INVALID or INVALID_INPUT."""
    n = dom.n
    if not dom.on_curve(q):
        return "INVALID_INPUT"
    w = pow(s, -1, n)
    point = dom.add(dom.mul(e * w), dom.mul(r * w, q))
    if point is None or point[0] % n != r:
        return "SIG_INVALID"
    return "OK"


def status_of(engine):
    if engine.fault:
        return "FAULT"
    if engine.invalid:
        return "INVALID_INPUT"
    if engine.rejected:
        return "SIG_INVALID"
    return "ZERO_RESULT" if engine.zero else "OK"


def verify_case(code, prog, e, r, s, q, dom=P256):
    engine = Engine(code)
    for k, value in enumerate((e, r, s, q[0], q[1])):
        engine.write(16 * k, dom.words, value)
    engine.run(prog["entry"])
    return engine, status_of(engine)


def signature(rng, e, d, k=None, dom=P256):
    n = dom.n
    k = k or rng.randrange(1, n)
    r = dom.mul(k)[0] % n
    return r, pow(k, -1, n) * (e + r * d) % n


def verify_cases(rng, count, dom=P256):
    """(name, e, r, s, Q) with the range checks of staging already met."""
    p, n = dom.p, dom.n
    bits = n.bit_length()  # e is truncated to the length of n
    cases = []
    for index in range(count):
        d = rng.randrange(1, n)
        e = rng.getrandbits(bits)
        r, s = signature(rng, e, d, dom=dom)
        cases.append((f"valid_{index}", e, r, s, dom.mul(d)))
        cases.append((f"bad_e_{index}", e ^ 1, r, s, dom.mul(d)))
    for name, d in (("d_1", 1), ("q_minus_g", n - 1), ("d_n_minus_2", n - 2),
                    ("d_low_weight", 1 << (bits - 56)), ("d_high_weight", (1 << (bits - 1)) - 1)):
        e = rng.getrandbits(bits)
        r, s = signature(rng, e, d, dom=dom)
        cases.append((name, e, r, s, dom.mul(d)))
    # u1 G + u2 Q at infinity: e = -r d mod n
    d = rng.randrange(1, n)
    r, s = rng.randrange(1, n), rng.randrange(1, n)
    cases.append(("sum_at_infinity", (-r * d) % n, r, s, dom.mul(d)))
    # signature scalars 1 and n - 1
    for name, s in (("s_1", 1), ("s_n_minus_1", n - 1)):
        d = rng.randrange(1, n)
        k = rng.randrange(1, n)
        r = dom.mul(k)[0] % n
        e = (k * s - r * d) % n
        cases.append((name, e, r, s, dom.mul(d)))
    # x(R) in [n, p): accepted only through the second compare. Q is solved for from R.
    x = n + 1
    while True:
        rhs = (x ** 3 - 3 * x + dom.b) % p
        y = pow(rhs, (p + 1) // 4, p)
        if y * y % p == rhs:
            break
        x += 1
    point = (x, y)
    r = x - n
    e = rng.getrandbits(bits)
    s = rng.randrange(1, n)
    w = pow(s, -1, n)
    u1, u2 = e * w % n, r * w % n
    q = dom.mul(pow(u2, -1, n), dom.add(point, dom.mul(n - u1)))
    cases.append(("x_above_n", e, r, s, q))
    # r >= p - n: only an unconditional (r + n) compare would accept it
    d = rng.randrange(1, n)
    while True:
        k = rng.randrange(1, n)
        x = dom.mul(k)[0]
        r = x + p - n
        if r < n:
            break
    e = rng.getrandbits(bits)
    s = pow(k, -1, n) * (e + r * d) % n
    cases.append(("r_plus_n_crafted", e, r, s, dom.mul(d)))
    # points off the curve
    q = dom.mul(rng.randrange(1, n))
    cases.append(("q_off_curve", e, r, s, (q[0], (q[1] + 1) % p)))
    cases.append(("q_zero", e, r, s, (0, 0)))
    return cases


def report(name, got, want, failures):
    if got != want:
        print(f"TEST {name} FAIL got {got} want {want}")
        return failures + 1
    print(f"TEST {name} PASS")
    return failures


def run_verify(rng, count, dom=P256):
    code, prog = load_program("ECDSA_VERIFY_" + dom.name)
    failures = 0
    prefix = "model_verify_" if dom is P256 else f"model_{dom.name.lower()}_verify_"
    for name, e, r, s, q in verify_cases(rng, count, dom):
        try:
            _, got = verify_case(code, prog, e, r, s, q, dom)
        except ModelError as error:
            got = str(error)
        failures = report(prefix + name, got, reference_verify(e, r, s, q, dom), failures)
    return failures


# KEY GENERATION AND ECDH
def key_cases(rng, count, dom=P256):
    """(name, d, blinding word): edge scalars, extreme weights and blinding words."""
    n, bits = dom.n, dom.bits
    cases = [("d_1", 1, rng.getrandbits(64)), ("d_n_minus_1", n - 1, MASK64),
             ("d_n_minus_2", n - 2, 0), ("d_2", 2, MASK64),
             ("d_low_weight", 1 << (n.bit_length() - 1), rng.getrandbits(64)),
             ("d_high_weight", (1 << (n.bit_length() - 1)) - 1, rng.getrandbits(64)),
             ("d_alternating", int("55" * (bits // 8), 16) % n, 0),
             ("blind_zero", rng.randrange(1, n), 0), ("blind_ones", rng.randrange(1, n), MASK64)]
    for index in range(count):
        cases.append((f"random_{index}", rng.randrange(1, n), rng.getrandbits(64)))
    return cases


def run_keygen(rng, count, dom=P256):
    code, prog = load_program("EC_KEYGEN_" + dom.name)
    failures = 0
    prefix = "model_keygen_" if dom is P256 else f"model_{dom.name.lower()}_keygen_"
    for name, d, blind in key_cases(rng, count, dom):
        engine = Engine(code)
        engine.write(128, dom.words, d)
        engine.mem[144] = blind
        try:
            engine.run(prog["entry"])
            got = (status_of(engine), engine.read(160, dom.words), engine.read(176, dom.words))
        except ModelError as error:
            got = str(error)
        failures = report(prefix + name, got, ("OK",) + dom.mul(d), failures)
    return failures


def sign_cases(rng, count, dom):
    """(name, e, d, entropy) with the edge nonces, keys and blinding words."""
    n, w = dom.n, dom.words
    bits = n.bit_length()
    seed_words = w + 1

    def seed_for(k):
        seed = k - 1 + (n - 1) * rng.randrange(0, 1 << 60)
        return [(seed >> (64 * i)) & MASK64 for i in range(seed_words)]

    cases = []
    for name, d, blind in key_cases(rng, count, dom):
        cases.append((name, rng.getrandbits(bits), d,
                      [rng.getrandbits(64) for _ in range(seed_words)] + [blind]))
    for name, k in (("k_1", 1), ("k_n_minus_1", n - 1), ("k_n_minus_2", n - 2)):
        for blind in (0, MASK64):
            cases.append((f"{name}_blind_{blind & 1}", rng.getrandbits(bits),
                          rng.randrange(1, n), seed_for(k) + [blind]))
    cases.append(("seed_ones", (1 << bits) - 1, 1, [MASK64] * (seed_words + 1)))
    cases.append(("seed_zero", 0, 1, [0] * (seed_words + 1)))
    # e = -r d mod n makes s zero
    entropy = [rng.getrandbits(64) for _ in range(seed_words + 1)]
    d = rng.randrange(1, n)
    r = reference_sign_generic(0, d, entropy, dom)[1]
    cases.append(("zero_s", (-r * d) % n, d, entropy))
    return cases


def reference_sign_generic(e, d, entropy, dom):
    """(status, r, s) of the specification's sign with the nonce from the seed words."""
    n = dom.n
    seed = sum(entropy[i] << (64 * i) for i in range(dom.words + 1))
    k = seed % (n - 1) + 1
    r = dom.mul(k)[0] % n
    s = pow(k, -1, n) * (e + r * d) % n
    return ("ZERO_RESULT" if r == 0 or s == 0 else "OK"), r, s


def run_sign(rng, count, dom):
    code, prog = load_program("ECDSA_SIGN_" + dom.name)
    failures = 0
    prefix = f"model_{dom.name.lower()}_sign_"
    for name, e, d, entropy in sign_cases(rng, count, dom):
        engine = Engine(code)
        engine.write(0, dom.words, e)
        engine.write(128, dom.words, d)
        for index, word in enumerate(entropy):
            engine.mem[144 + index] = word
        want = reference_sign_generic(e, d, entropy, dom)
        if want[0] != "OK":
            want = (want[0], 0, 0)
        try:
            engine.run(prog["entry"])
            got = (status_of(engine), engine.read(160, dom.words), engine.read(176, dom.words))
        except ModelError as error:
            got = str(error)
        failures = report(prefix + name, got, want, failures)
    return failures


def ecdh_cases(rng, count, dom=P256):
    """(name, d, blinding word, P); d = 0 and d = n pass no staging check, they reach infinity."""
    n, p = dom.n, dom.p
    cases = [(name, d, blind, dom.mul(rng.randrange(1, n)))
             for name, d, blind in key_cases(rng, count, dom)]
    cases.append(("p_is_g", rng.randrange(1, n), rng.getrandbits(64), dom.g))
    cases.append(("p_is_minus_g", rng.randrange(1, n), MASK64, (dom.g[0], p - dom.g[1])))
    cases.append(("infinity_d_0", 0, rng.getrandbits(64), dom.mul(rng.randrange(1, n))))
    cases.append(("infinity_d_n", n, MASK64, dom.mul(rng.randrange(1, n))))
    q = dom.mul(rng.randrange(1, n))
    cases.append(("p_off_curve", rng.randrange(1, n), 0, (q[0], q[1] ^ 1)))
    cases.append(("p_zero", rng.randrange(1, n), 0, (0, 0)))
    return cases


def reference_ecdh(d, point, dom=P256):
    if not dom.on_curve(point):
        return "INVALID_INPUT", 0
    shared = curve.affine_mul(dom.p, dom.p - 3, d, point)
    if shared is None:
        return "ZERO_RESULT", 0
    return "OK", shared[0]


def run_ecdh(rng, count, dom=P256):
    code, prog = load_program("ECDH_" + dom.name)
    failures = 0
    prefix = "model_ecdh_" if dom is P256 else f"model_{dom.name.lower()}_ecdh_"
    for name, d, blind, point in ecdh_cases(rng, count, dom):
        engine = Engine(code)
        engine.write(0, dom.words, point[0])
        engine.write(16, dom.words, point[1])
        engine.write(128, dom.words, d)
        engine.mem[144] = blind
        try:
            engine.run(prog["entry"])
            got = (status_of(engine), engine.read(160, dom.words))
        except ModelError as error:
            got = str(error)
        failures = report(prefix + name, got, reference_ecdh(d, point, dom), failures)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--key-cases", type=int, default=2,
                        help="random keys for verify, key generation and ECDH")
    parser.add_argument("--only",
                        choices=("sign", "verify", "keygen", "ecdh", "p256", "p384", "p521",
                                 "nist"),
                        help="one program or curve, or nist for P-384 and P-521")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    failures = 0
    p256 = args.only in (None, "p256")
    if p256 or args.only == "verify":
        failures += run_verify(random.Random(args.seed), args.key_cases)
    if p256 or args.only == "keygen":
        failures += run_keygen(random.Random(args.seed), args.key_cases)
    if p256 or args.only == "ecdh":
        failures += run_ecdh(random.Random(args.seed), args.key_cases)
    for name, dom in (("p384", P384), ("p521", P521)):
        if args.only in (None, name, "nist"):
            failures += run_sign(random.Random(args.seed), args.key_cases, dom)
            failures += run_verify(random.Random(args.seed), args.key_cases, dom)
            failures += run_keygen(random.Random(args.seed), args.key_cases, dom)
            failures += run_ecdh(random.Random(args.seed), args.key_cases, dom)
    if not (p256 or args.only == "sign"):
        return 1 if failures else 0
    code, prog = load_program("ECDSA_SIGN_P256")
    cases = edge_cases(rng)
    for _ in range(args.cases):
        cases.append((rng.getrandbits(256), rng.randrange(1, curve.P256_N),
                      [rng.getrandbits(64) for _ in range(6)]))
    for index, (e, d, entropy) in enumerate(cases):
        name = f"model_sign_{index}"
        try:
            engine, r, s = sign_case(code, prog, e, d, entropy)
        except ModelError as error:
            print(f"TEST {name} FAIL {error}")
            failures += 1
            continue
        want = reference_sign(e, d, entropy)
        if engine.fault:
            print(f"TEST {name} FAIL on-curve check flagged a fault")
            failures += 1
        elif (r, s) != want:
            print(f"TEST {name} FAIL got r={r:x} s={s:x} want r={want[0]:x} s={want[1]:x}")
            failures += 1
        elif not library_verify(e, d, r, s):
            print(f"TEST {name} FAIL signature rejected by the cryptography package")
            failures += 1
        else:
            print(f"TEST {name} PASS")
    print(f"model: {len(code)} instructions, {engine.steps} steps, units {engine.counts}",
          file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
