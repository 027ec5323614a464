#!/usr/bin/env python3
"""Instruction-level model of the engine microcode, run with Python integers.

It executes the assembled program with the unit semantics of the multiplier,
the add/subtract unit and the scalar unit, checks every operand range the
units rely on, and compares P-256 signatures with an independent computation.
"""

import argparse
import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import gen_curve_pkg as curve  # noqa: E402
import ucode_asm  # noqa: E402

MASK64 = (1 << 64) - 1
CONSTS = [value for _, value, _ in curve.p256_constants()]


class ModelError(Exception):
    pass


class Engine:
    def __init__(self, code):
        self.code = code
        self.mem = [0] * ucode_asm.CTX_WORDS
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
        return sum(self.mem[addr + i] << (64 * i) for i in range(nwords))

    def write(self, addr, nwords, value):
        if value < 0 or value >= 1 << (64 * nwords):
            raise ModelError(f"value does not fit {nwords} words at {addr}")
        for i in range(nwords):
            self.mem[addr + i] = (value >> (64 * i)) & MASK64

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
        if ((-pow(n, -1, 1 << 64)) % (1 << 64)) != ninv and n % 2:
            raise ModelError("n' does not match the modulus")
        m = (-a * b * pow(n, -1, r)) % r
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


def load_program(name):
    sources = [os.path.join(ROOT, "rtl", "ucode", "p256_sign.py")]
    code, programs = ucode_asm.assemble(sources)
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    code, prog = load_program("ECDSA_SIGN_P256")
    cases = edge_cases(rng)
    for _ in range(args.cases):
        cases.append((rng.getrandbits(256), rng.randrange(1, curve.P256_N),
                      [rng.getrandbits(64) for _ in range(6)]))
    failures = 0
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
