#!/usr/bin/env python3
"""Write add/subtract unit test cases with their expected results, computed with Python integers."""
import argparse
import random
import re
from pathlib import Path

AS_OPS = {"ADD": 0, "SUB": 1, "DBL": 2, "COPY": 3, "LDZ": 4, "LDC": 5, "SEL": 6,
          "SCAN": 7, "CANON": 8, "CMP": 9, "CLEAR": 10}
MUL_ABPC, MUL_ABMC = 1, 2
CTX_WORDS = 1024


def const_rom(path):
    text = Path(path).read_text()
    return [int(h, 16) for h in re.findall(r"\d+'h([0-9a-fA-F]+)\s*,?\s*//", text)]


class Writer:
    def __init__(self, word_bits):
        self.word_bits = word_bits
        self.lines = []
        self.tag = 0

    def next_tag(self):
        self.tag = (self.tag + 1) % 32
        return self.tag

    def case(self, name):
        self.lines.append(f"CASE {name}")

    def mod(self, sel, words, n):
        self.lines.append(f"MOD {sel} {words} {n:x}")

    def mem(self, addr, words, value):
        assert 0 <= value < 1 << (words * self.word_bits)
        self.lines.append(f"MEM {addr} {words} {value:x}")

    def digit(self, negative, magnitude, bit):
        self.lines.append(f"DIGIT {negative} {magnitude} {bit}")

    def cmd(self, op, dst, src_a, src_b, mod_sel, words, imm=0):
        tag = self.next_tag()
        self.lines.append(f"CMD {AS_OPS[op]} {dst} {src_a} {src_b} {mod_sel} {words} {imm} {tag}")
        return tag

    def fwd(self, op, dst, src_c, mod_sel, words, product):
        tag = self.next_tag()
        self.lines.append(f"FWD {op} {dst} {src_c} {mod_sel} {words} {tag} {product:x}")
        return tag

    def after(self, tag):
        self.lines.append(f"AFTER {tag}")

    def abort(self, delay):
        self.lines.append(f"ABORT {delay}")

    def wait(self):
        self.lines.append("WAIT")

    def expect(self, addr, words, value):
        assert 0 <= value < 1 << (words * self.word_bits)
        self.lines.append(f"EXPECT {addr} {words} {value:x}")

    def flag(self, value):
        self.lines.append(f"FLAG {int(value)}")

    def measure(self, name, count):
        self.lines.append(f"MEASURE {name} {count}")

    def residue(self):
        self.lines.append("RESIDUE")

    def end(self):
        self.lines.append("END")


def add_rule(a, b, n):
    t = a + b
    r = t - 2 * n if t - 2 * n >= 0 else t
    assert 0 <= r < 2 * n and (r - a - b) % n == 0
    return r


def sub_rule(a, b, n):
    t = a - b
    r = t if t >= 0 else t + 2 * n
    assert 0 <= r < 2 * n and (r - a + b) % n == 0
    return r


def canon(a, n):
    r = a - n if a >= n else a
    assert 0 <= r < n and (r - a) % n == 0
    return r


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--word-bits", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--curve-pkg", default="rtl/pkg/msl_curve_pkg.sv")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    w = args.word_bits
    out = Writer(w)
    rom = const_rom(args.curve_pkg)

    sizes = [256, 384, 521, 1024, 2048] if w == 64 else [256, 384, 521, 1024]
    base_a, base_b, base_dst, base_c = 0, 140, 280, 420

    def modulus(bits):
        return rng.getrandbits(bits) | (1 << (bits - 1)) | 1

    def value_words(bits):
        return -(-bits // w)

    def operand(n, kind):
        if kind == "zero":
            return 0
        if kind == "top":
            return 2 * n - 1
        if kind == "n":
            return n
        if kind == "small":
            return rng.randrange(1, 1 << 16)
        return rng.randrange(0, 2 * n)

    def offsets():
        return rng.randrange(0, 8), rng.randrange(0, 8), rng.randrange(0, 8)

    # TWO-OPERAND AND ONE-OPERAND ARITHMETIC
    edges = [("rand", "rand"), ("rand", "same"), ("zero", "rand"), ("rand", "top"),
             ("zero", "top"), ("top", "top"), ("top", "zero"), ("n", "n"), ("small", "top"),
             ("rand", "zero")]
    for bits in sizes:
        s = value_words(bits)
        n = modulus(bits)
        for index, (ka, kb) in enumerate(edges):
            a = operand(n, ka)
            b = a if kb == "same" else operand(n, kb)
            oa, ob, od = offsets()
            addr_a, addr_b, addr_d = base_a + oa, base_b + ob, base_dst + od
            sentinel = rng.getrandbits(w)
            for op in ["ADD", "SUB", "DBL", "CANON", "COPY", "CMP"]:
                sel = rng.randrange(2)
                out.case(f"{op.lower()}_{bits}_{ka}_{kb}_{index}")
                out.mod(sel, s, n)
                out.mem(addr_a, s + 1, a)
                out.mem(addr_b, s + 1, b)
                out.mem(addr_d, s + 2, sentinel << ((s + 1) * w))
                out.cmd(op, addr_d, addr_a, addr_b, sel, s)
                out.wait()
                if op == "CMP":
                    out.flag(a < b)
                    out.expect(addr_d, s + 2, sentinel << ((s + 1) * w))
                else:
                    result = {"ADD": lambda: add_rule(a, b, n), "SUB": lambda: sub_rule(a, b, n),
                              "DBL": lambda: add_rule(a, a, n), "CANON": lambda: canon(a, n),
                              "COPY": lambda: a}[op]()
                    out.expect(addr_d, s + 2, (sentinel << ((s + 1) * w)) | result)
                out.end()

    # ZERO, CONSTANTS AND SELECT
    for bits in sizes:
        s = value_words(bits)
        n = modulus(bits)
        oa, ob, od = offsets()
        addr_a, addr_b, addr_d = base_a + oa, base_b + ob, base_dst + od
        sentinel = rng.getrandbits(w)
        out.case(f"ldz_{bits}")
        out.mem(addr_d, s + 2, rng.getrandbits((s + 1) * w) | (sentinel << ((s + 1) * w)))
        out.cmd("LDZ", addr_d, 0, 0, 0, s)
        out.wait()
        out.expect(addr_d, s + 2, sentinel << ((s + 1) * w))
        out.end()
        for imm in range(len(rom)):
            if bits > 640 and imm % 4:
                continue
            out.case(f"ldc_{bits}_{imm}")
            out.mem(addr_d, s + 2, sentinel << ((s + 1) * w))
            out.cmd("LDC", addr_d, 0, 0, 0, s, imm)
            out.wait()
            value = rom[imm] & ((1 << ((s + 1) * w)) - 1)
            out.expect(addr_d, s + 2, (sentinel << ((s + 1) * w)) | value)
            out.end()
        for bit in (0, 1):
            a = rng.randrange(0, 2 * n)
            b = rng.randrange(0, 2 * n)
            out.case(f"sel_{bits}_{bit}")
            out.mem(addr_a, s + 1, a)
            out.mem(addr_b, s + 1, b)
            out.mem(addr_d, s + 2, sentinel << ((s + 1) * w))
            out.digit(0, 0, bit)
            out.cmd("SEL", addr_d, addr_a, addr_b, 0, s)
            out.wait()
            out.expect(addr_d, s + 2, (sentinel << ((s + 1) * w)) | (b if bit else a))
            out.end()

    # SIGNED TABLE SCAN: EIGHT POINTS OF THREE COORDINATES
    for bits in sizes[:3]:
        s = value_words(bits)
        n = modulus(bits)
        stride = 3 * (s + 1)
        table = [[rng.randrange(0, 2 * n) for _ in range(3)] for _ in range(8)]
        table[rng.randrange(8)][1] = 0
        one = rng.randrange(1, 2 * n)
        addr_one = rng.randrange(8)
        addr_d = addr_one + s + 1 + rng.randrange(8)
        addr_t = addr_d + 3 * (s + 1) + 1 + rng.randrange(8)
        for digit in range(-8, 9):
            sel = rng.randrange(2)
            out.case(f"scan_signed_{bits}_{digit}")
            out.mod(sel, s, n)
            if digit == -3:
                out.measure("info", 1)
            for e, point in enumerate(table):
                for c, coord in enumerate(point):
                    out.mem(addr_t + e * stride + c * (s + 1), s + 1, coord)
            out.mem(addr_one, s + 1, one)
            out.mem(addr_d, 3 * (s + 1) + 1, 0)
            out.digit(int(digit < 0), abs(digit), 0)
            out.cmd("SCAN", addr_d, addr_t, addr_one, sel, s, (1 << 6) | (2 << 4) | 7)
            out.wait()
            if digit == 0:
                x, y, z = 0, one, 0
            else:
                x, y, z = table[abs(digit) - 1]
                if digit < 0 and y != 0:
                    y = 2 * n - y
            result = x | (y << ((s + 1) * w)) | (z << (2 * (s + 1) * w))
            out.expect(addr_d, 3 * (s + 1) + 1, result)
            out.end()

    # UNSIGNED TABLE SCAN: SIXTEEN VALUES
    for bits in ([1024] if w == 64 else [256]):
        s = value_words(bits)
        table = [rng.getrandbits((s + 1) * w - 2) for _ in range(16)]
        addr_t = 300 + rng.randrange(8)
        for nibble in range(16):
            out.case(f"scan_unsigned_{bits}_{nibble}")
            for e, value in enumerate(table):
                out.mem(addr_t + e * (s + 1), s + 1, value)
            out.mem(base_dst, s + 2, 0)
            out.digit(0, nibble, 0)
            out.cmd("SCAN", base_dst, addr_t, 0, 0, s, 15)
            out.wait()
            out.expect(base_dst, s + 2, table[nibble])
            out.end()

    # TABLE SCANS OF OTHER SHAPES
    for index in range(24):
        bits = rng.choice(sizes[:4])
        s = value_words(bits)
        entries = rng.randrange(1, 17)
        coords = rng.randrange(1, 5)
        signed = rng.randrange(2) if coords >= 2 and entries <= 8 else 0
        while entries * coords * (s + 1) + (coords + 2) * (s + 1) + 32 > CTX_WORDS:
            entries = max(1, entries // 2)
        n = modulus(bits)
        table = [[rng.randrange(0, 2 * n) for _ in range(coords)] for _ in range(entries)]
        one = rng.randrange(1, 2 * n)
        addr_one = rng.randrange(8)
        addr_d = addr_one + s + 1 + rng.randrange(8)
        addr_t = addr_d + coords * (s + 1) + 1 + rng.randrange(8)
        if signed:
            digit = rng.randrange(-entries, entries + 1)
            negative, magnitude = int(digit < 0), abs(digit)
        else:
            magnitude = rng.randrange(entries)
            negative = 0
        out.case(f"scan_shape_{index}_{bits}_{entries}x{coords}_{'s' if signed else 'u'}")
        out.mod(0, s, n)
        for e, point in enumerate(table):
            for c, coord in enumerate(point):
                out.mem(addr_t + (e * coords + c) * (s + 1), s + 1, coord)
        out.mem(addr_one, s + 1, one)
        out.mem(addr_d, coords * (s + 1) + 1, 0)
        out.digit(negative, magnitude, 0)
        out.cmd("SCAN", addr_d, addr_t, addr_one, 0, s,
                (signed << 6) | ((coords - 1) << 4) | (entries - 1))
        out.wait()
        if signed and magnitude == 0:
            point = [0] * coords
            point[1] = one
        else:
            point = list(table[magnitude - 1 if signed else magnitude])
            if signed and negative and point[1] != 0:
                point[1] = 2 * n - point[1]
        result = 0
        for c, coord in enumerate(point):
            result |= coord << (c * (s + 1) * w)
        out.expect(addr_d, coords * (s + 1) + 1, result)
        out.end()

    # PRODUCT PLUS OR MINUS C
    for bits in sizes:
        s = value_words(bits)
        n = modulus(bits)
        for kind in ("rand", "zero", "top"):
            for op, name in ((MUL_ABPC, "abpc"), (MUL_ABMC, "abmc")):
                product = operand(n, "rand" if kind == "rand" else ("top" if kind == "zero" else "zero"))
                c = operand(n, kind)
                oc, od = rng.randrange(8), rng.randrange(8)
                sel = rng.randrange(2)
                out.case(f"{name}_{bits}_{kind}")
                out.mod(sel, s, n)
                if kind == "rand":
                    out.measure("info", 1)
                out.mem(base_c + oc, s + 1, c)
                out.mem(base_dst + od, s + 2, 0)
                out.fwd(op, base_dst + od, base_c + oc, sel, s, product)
                out.wait()
                expected = add_rule(product, c, n) if op == MUL_ABPC else sub_rule(product, c, n)
                out.expect(base_dst + od, s + 2, expected)
                out.end()

    # BACK-TO-BACK STREAM WITH A DEPENDENCY CHAIN AND A CLEAR
    for bits in sizes[:3]:
        s = value_words(bits)
        n = modulus(bits)
        a = rng.randrange(0, 2 * n)
        b = rng.randrange(0, 2 * n)
        out.case(f"chain_{bits}")
        out.mod(0, s, n)
        out.mem(0, s + 1, a)
        out.mem(100, s + 1, b)
        value = a
        tag = out.cmd("ADD", 200, 0, 100, 0, s)
        value = add_rule(value, b, n)
        out.after(tag)
        tag = out.cmd("SUB", 300, 200, 0, 0, s)
        value = sub_rule(value, a, n)
        out.after(tag)
        tag = out.cmd("DBL", 400, 300, 0, 0, s)
        value = add_rule(value, value, n)
        out.cmd("CLEAR", 0, 0, 0, 0, s)
        out.after(tag)
        out.cmd("CANON", 500, 400, 0, 0, s)
        value = canon(value, n)
        out.wait()
        out.expect(500, s + 1, value)
        out.end()

    # RANDOM STREAMS OF INDEPENDENT COMMANDS AND PRODUCTS ON TWO MODULI
    for stream in range(6):
        sizes_words = (4, 9)
        moduli = [modulus(sw * w) for sw in sizes_words]
        pool = {0: [], 1: []}
        addr = 0
        out.case(f"stream_{stream}")
        for sel, sw in enumerate(sizes_words):
            out.mod(sel, sw, moduli[sel])
            for _ in range(3):
                value = rng.randrange(0, 2 * moduli[sel])
                addr += rng.randrange(4)
                out.mem(addr, sw + 1, value)
                pool[sel].append((addr, value))
                addr += sw + 1
        s0 = sizes_words[0]
        n0 = moduli[0]
        table = [[rng.randrange(0, 2 * n0) for _ in range(3)] for _ in range(2)]
        addr_table = addr + rng.randrange(4)
        for e, point in enumerate(table):
            for c, coord in enumerate(point):
                out.mem(addr_table + (e * 3 + c) * (s0 + 1), s0 + 1, coord)
        addr_one = addr_table + 6 * (s0 + 1) + rng.randrange(4)
        one = rng.randrange(1, 2 * n0)
        out.mem(addr_one, s0 + 1, one)
        dst_base = 400
        slot_words = 16
        for i in range(24):
            out.mem(dst_base + i * slot_words, slot_words, 0)
        expects = []
        for i in range(24):
            dst = dst_base + i * slot_words + rng.randrange(0, 1)
            op = rng.choice(["ADD", "SUB", "DBL", "COPY", "CANON", "LDZ", "LDC", "SEL", "SCAN",
                             "ABPC", "ABMC"])
            sel = 0 if op == "SCAN" else rng.randrange(2)
            sw = sizes_words[sel]
            n = moduli[sel]
            (addr_a, a), (addr_b, b) = rng.choice(pool[sel]), rng.choice(pool[sel])
            if op in ("ABPC", "ABMC"):
                product = rng.randrange(0, 2 * n)
                out.fwd(MUL_ABPC if op == "ABPC" else MUL_ABMC, dst, addr_b, sel, sw, product)
                result = add_rule(product, b, n) if op == "ABPC" else sub_rule(product, b, n)
                expects.append((dst, sw + 1, result))
                continue
            if op == "SCAN":
                digit = rng.randrange(-2, 3)
                out.digit(int(digit < 0), abs(digit), 0)
                out.cmd("SCAN", dst, addr_table, addr_one, sel, sw, (1 << 6) | (2 << 4) | 1)
                if digit == 0:
                    x, y, z = 0, one, 0
                else:
                    x, y, z = table[abs(digit) - 1]
                    if digit < 0 and y != 0:
                        y = 2 * n - y
                expects.append((dst, 3 * (sw + 1), x | (y << ((sw + 1) * w)) | (z << (2 * (sw + 1) * w))))
                continue
            if op == "SEL":
                bit = rng.randrange(2)
                out.digit(0, 0, bit)
                out.cmd("SEL", dst, addr_a, addr_b, sel, sw)
                expects.append((dst, sw + 1, b if bit else a))
                continue
            imm = rng.randrange(len(rom)) if op == "LDC" else 0
            out.cmd(op, dst, addr_a, addr_b, sel, sw, imm)
            result = {"ADD": lambda: add_rule(a, b, n), "SUB": lambda: sub_rule(a, b, n),
                      "DBL": lambda: add_rule(a, a, n), "COPY": lambda: a,
                      "CANON": lambda: canon(a, n), "LDZ": lambda: 0,
                      "LDC": lambda: rom[imm] & ((1 << ((sw + 1) * w)) - 1)}[op]()
            expects.append((dst, sw + 1, result))
        out.wait()
        for dst, words, value in expects:
            out.expect(dst, words + 1, value)
        out.end()

    # ABORT BEFORE ANY WRITE, THEN NORMAL WORK
    for bits in sizes[-2:]:
        s = value_words(bits)
        n = modulus(bits)
        a = rng.randrange(0, 2 * n)
        b = rng.randrange(0, 2 * n)
        old = rng.getrandbits((s + 2) * w)
        out.case(f"abort_add_{bits}")
        out.mod(0, s, n)
        out.mem(0, s + 1, a)
        out.mem(140, s + 1, b)
        out.mem(280, s + 2, old)
        out.cmd("ADD", 280, 0, 140, 0, s)
        out.abort(3)
        out.cmd("SUB", 420, 0, 140, 0, s)
        out.wait()
        out.expect(280, s + 2, old)
        out.expect(420, s + 1, sub_rule(a, b, n))
        out.end()
    s = value_words(256)
    n = modulus(256)
    a = rng.randrange(0, 2 * n)
    b = rng.randrange(0, 2 * n)
    out.case("abort_sel_waiting_for_digit")
    out.mem(0, s + 1, a)
    out.mem(140, s + 1, b)
    out.mem(280, s + 1, 0)
    out.cmd("SEL", 280, 0, 140, 0, s)
    out.abort(5)
    out.digit(0, 0, 1)
    out.cmd("SEL", 300, 0, 140, 0, s)
    out.wait()
    out.expect(280, s + 1, 0)
    out.expect(300, s + 1, b)
    out.end()

    # DEPENDENT COMMANDS WITHOUT WAITING
    # A command whose source is exactly the destination of an earlier add/subtract
    # command goes out at once, as the scoreboard lets it, and reads the result bypass.
    for bits in sizes:
        s = value_words(bits)
        n = modulus(bits)
        a = rng.randrange(0, 2 * n)
        b = rng.randrange(0, 2 * n)
        bit = rng.randrange(2)
        addr_a, addr_b = rng.randrange(0, 8), 140 + rng.randrange(0, 8)
        dsts = [280 + 80 * i + rng.randrange(0, 8) for i in range(8)]
        out.case(f"bypass_chain_{bits}")
        out.mod(0, s, n)
        out.mem(addr_a, s + 1, a)
        out.mem(addr_b, s + 1, b)
        v1 = add_rule(a, b, n)
        out.cmd("ADD", dsts[0], addr_a, addr_b, 0, s)
        v2 = sub_rule(v1, a, n)
        out.cmd("SUB", dsts[1], dsts[0], addr_a, 0, s)
        v3 = add_rule(b, v2, n)
        out.cmd("ADD", dsts[2], addr_b, dsts[1], 0, s)
        v4 = add_rule(v3, v3, n)
        out.cmd("DBL", dsts[3], dsts[2], 0, 0, s)
        v5 = canon(v4, n)
        out.cmd("CANON", dsts[4], dsts[3], 0, 0, s)
        out.cmd("COPY", dsts[5], dsts[4], 0, 0, s)
        out.digit(0, 0, bit)
        v7 = v3 if bit else v5
        out.cmd("SEL", dsts[6], dsts[5], dsts[2], 0, s)
        v8 = sub_rule(b, v7, n)
        out.cmd("SUB", dsts[7], addr_b, dsts[6], 0, s)
        out.cmd("CMP", 0, dsts[7], dsts[6], 0, s)
        out.flag(v8 < v7)
        out.wait()
        for dst, value in zip(dsts, (v1, v2, v3, v4, v5, v5, v7, v8)):
            out.expect(dst, s + 1, value)
        out.end()

    # A table entry written just before the scan that reads it
    s = value_words(256)
    n = modulus(256)
    table = [[rng.randrange(0, 2 * n) for _ in range(3)] for _ in range(2)]
    value = rng.randrange(0, 2 * n)
    addr_table = 100 + rng.randrange(8)
    out.case("bypass_scan_256")
    out.mod(0, s, n)
    for e, point in enumerate(table):
        for c, coord in enumerate(point):
            out.mem(addr_table + (e * 3 + c) * (s + 1), s + 1, coord)
    out.mem(0, s + 1, value)
    out.mem(50, s + 1, 1)
    out.cmd("COPY", addr_table, 0, 0, 0, s)
    out.digit(0, 1, 0)
    out.cmd("SCAN", 300, addr_table, 50, 0, s, (1 << 6) | (2 << 4) | 1)
    out.wait()
    out.expect(addr_table, s + 1, value)
    out.expect(300, 3 * (s + 1), value | (table[0][1] << ((s + 1) * w)) |
               (table[0][2] << (2 * (s + 1) * w)))
    out.end()

    # LATENCY AND THROUGHPUT
    # The figures are taken at one slice (four words) and at two (eight words), from
    # the first command's issue to the first step of a command reading its result.
    for s, bits in ((4, 4 * w), (8, 8 * w))[: 2 if w == 64 else 1]:
        n = modulus(bits)
        a = rng.randrange(0, 2 * n)
        b = rng.randrange(0, 2 * n)
        out.case(f"latency_add_{bits}")
        out.mod(0, s, n)
        out.mem(0, s + 1, a)
        out.mem(100, s + 1, b)
        out.measure("latency", 2)
        out.cmd("ADD", 200, 0, 100, 0, s)
        out.cmd("ADD", 300, 200, 100, 0, s)
        out.wait()
        out.expect(200, s + 1, add_rule(a, b, n))
        out.expect(300, s + 1, add_rule(add_rule(a, b, n), b, n))
        out.end()
    for op in ("ADD", "COPY"):
        s = 4
        n = modulus(4 * w)
        a = rng.randrange(0, 2 * n)
        b = rng.randrange(0, 2 * n)
        out.case(f"throughput_{op.lower()}_{4 * w}")
        out.mod(0, s, n)
        out.mem(0, s + 1, a)
        out.mem(100, s + 1, b)
        out.measure("throughput", 32)
        for i in range(32):
            out.cmd(op, 200 + 16 * i, 0, 100, 0, s)
        out.wait()
        out.expect(200 + 16 * 31, s + 1, add_rule(a, b, n) if op == "ADD" else a)
        out.end()

    # RESIDUE AFTER EVERY WAY A JOB ENDS
    # A job ends with a clear, and an FLR or a tamper reaches the unit as an
    # abort. Each case leaves secret operands, a digit and pending results in
    # the unit at the moment of the event.
    s = value_words(2048 if w == 64 else 1024)
    n = modulus(s * w)
    small = value_words(256)
    n_small = modulus(small * w)
    a = rng.randrange(0, 2 * n)
    b = rng.randrange(0, 2 * n)
    table = [[rng.randrange(0, 2 * n_small) for _ in range(3)] for _ in range(2)]
    one = rng.randrange(1, 2 * n_small)

    def residue_setup(name):
        out.case(name)
        out.mod(0, s, n)
        out.mod(1, small, n_small)
        out.mem(0, s + 1, a)
        out.mem(140, s + 1, b)
        for e, point in enumerate(table):
            for c, coord in enumerate(point):
                out.mem(300 + (e * 3 + c) * (small + 1), small + 1, coord)
        out.mem(360, small + 1, one)

    residue_setup("residue_done")
    out.digit(0, 0, 1)
    out.cmd("SEL", 420, 0, 140, 0, s)
    out.digit(1, 2, 0)
    out.cmd("SCAN", 600, 300, 360, 1, small, (1 << 6) | (2 << 4) | 1)
    out.cmd("SUB", 700, 0, 140, 0, s)
    out.cmd("CLEAR", 0, 0, 0, 0, s)
    out.wait()
    out.residue()
    out.expect(420, s + 1, b)
    out.expect(700, s + 1, sub_rule(a, b, n))
    out.end()

    residue_setup("residue_abort_add")
    out.cmd("ADD", 420, 0, 140, 0, s)
    out.abort(4)
    out.residue()
    out.end()

    residue_setup("residue_flr_scan")
    out.digit(1, 1, 0)
    out.cmd("SCAN", 600, 300, 360, 1, small, (1 << 6) | (2 << 4) | 1)
    out.abort(2)
    out.residue()
    out.end()

    residue_setup("residue_tamper_sel")
    out.digit(0, 0, 1)
    out.cmd("SEL", 420, 0, 140, 0, s)
    out.abort(6)
    out.residue()
    out.end()

    Path(args.out).write_text("\n".join(out.lines) + "\nDONE\n")


if __name__ == "__main__":
    main()
