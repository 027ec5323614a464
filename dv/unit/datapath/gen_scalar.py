#!/usr/bin/env python3
"""Write scalar unit test cases: blinding k' = k + r m, every digit of k' and the word operations, from Python integers."""
import argparse
import random
from pathlib import Path

SC_BLIND, SC_DIGIT, SC_NIBBLE, SC_BIT, SC_CLEAR, SC_PAIR, SC_NINV, SC_LOWMUL = range(8)


def booth_digits(value, windows):
    bits = [(value >> i) & 1 for i in range(4 * windows + 4)]
    digits = []
    for i in range(windows):
        below = bits[4 * i - 1] if i else 0
        digits.append(-8 * bits[4 * i + 3] + 4 * bits[4 * i + 2] + 2 * bits[4 * i + 1] + bits[4 * i] + below)
    assert sum(d * 16 ** i for i, d in enumerate(digits)) == value
    assert all(-8 <= d <= 8 for d in digits)
    return digits


class Writer:
    def __init__(self):
        self.lines = []
        self.tag = 0

    def cmd(self, op, src_k=0, src_r=0, src_m=0, reg=0, words=0, imm=0):
        self.tag = (self.tag + 1) % 32
        self.lines.append(f"CMD {op} {src_k} {src_r} {src_m} {reg} {words} {imm} {self.tag}")

    def token(self, negative, magnitude, bit):
        self.lines.append(f"TOKEN {negative} {magnitude} {bit}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--word-bits", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    word = args.word_bits
    reg_nibbles = (2048 // word + 1) * word // 4
    out = Writer()
    lines = out.lines

    def blind_case(name, words, r_kind, reg, check_reg_other=None, measure=False, prime_minus_one=False):
        k = rng.getrandbits(word * words)
        m = rng.getrandbits(word * words) | (1 << (word * words - 1))
        if prime_minus_one:
            m &= ~1
        r = {"zero": 0, "ones": (1 << word) - 1, "rand": rng.getrandbits(word)}[r_kind]
        blinded = k + r * m
        assert blinded < 1 << (word * (words + 1))
        src_k, src_r, src_m = rng.randrange(8), 300 + rng.randrange(8), 500 + rng.randrange(8)
        lines.append(f"CASE {name}")
        lines.append(f"MEM {src_k} {words} {k:x}")
        lines.append(f"MEM {src_r} 1 {r:x}")
        lines.append(f"MEM {src_m} {words} {m:x}")
        if measure:
            lines.append("MEASURE blind")
        out.cmd(SC_BLIND, src_k, src_r, src_m, reg, words)
        lines.append("WAIT")
        bits = word * (words + 1)
        windows = bits // 4 + 1
        for i, d in enumerate(booth_digits(blinded, windows)):
            out.cmd(SC_DIGIT, reg=reg, imm=i)
            out.token(int(d < 0), abs(d), 0)
        for i in range(bits // 4):
            out.cmd(SC_NIBBLE, reg=reg, imm=i)
            out.token(0, (blinded >> (4 * i)) & 15, 0)
        for i in range(min(bits // 2, 1024)):
            out.cmd(SC_PAIR, reg=reg, imm=i)
            out.token(0, (blinded >> (2 * i)) & 3, 0)
        for i in sorted(rng.sample(range(min(bits, 1024)), min(bits, 40))):
            out.cmd(SC_BIT, reg=reg, imm=i)
            out.token(0, 0, (blinded >> i) & 1)
        lines.append("WAIT")
        lines.append("END")
        return blinded

    # BLINDING AND DIGITS
    for r_kind in ("zero", "ones", "rand"):
        blind_case(f"blind_{4 * word}_r_{r_kind}", 4, r_kind, 0, measure=(r_kind == "rand"))
        blind_case(f"blind_{word * (min(2048 // word, 127) + 1)}_r_{r_kind}", min(2048 // word, 127), r_kind, 1,
                   measure=(r_kind == "rand"))
    for words in (1, 6, 8, 9, 16, 17):
        blind_case(f"blind_{word * (words + 1)}_r_rand", words, "rand", rng.randrange(2))

    # CRT EXPONENTS, d + r (p - 1) with p - 1 even, at half the RSA-2048 and RSA-4096 moduli
    for words in (1024 // word, min(2048 // word, 127)):
        for r_kind in ("zero", "ones", "rand"):
            blind_case(f"blind_crt_{word * (words + 1)}_r_{r_kind}", words, r_kind, rng.randrange(2),
                       prime_minus_one=True)

    # BOTH REGISTERS KEEP THEIR OWN VALUE
    k0 = blind_case("blind_reg0_first", 16, "rand", 0)
    blind_case("blind_reg1_second", 16, "rand", 1)
    lines.append("CASE reg0_kept")
    for i in range(0, word * 17 // 4):
        out.cmd(SC_NIBBLE, reg=0, imm=i)
        out.token(0, (k0 >> (4 * i)) & 15, 0)
    lines.append("WAIT")
    lines.append("END")

    # WORD OPERATIONS, n' = -x^-1 and the low word of a product
    mask = (1 << word) - 1

    def word_case(name, x, y=None, measure=False):
        src, other, dst = rng.randrange(1000), rng.randrange(1000), rng.randrange(1000)
        while len({src, other, dst}) < 3:
            other, dst = rng.randrange(1000), rng.randrange(1000)
        lines.append(f"CASE {name}")
        lines.append(f"MEM {src} 1 {x:x}")
        lines.append(f"MEM {dst} 1 {rng.getrandbits(word):x}")
        if y is None:
            want = (-pow(x, -1, 1 << word)) & mask
            if measure:
                lines.append("MEASURE ninv")
            out.cmd(SC_NINV, src, 0, dst)
        else:
            lines.append(f"MEM {other} 1 {y:x}")
            want = (x * y) & mask
            if measure:
                lines.append("MEASURE lowmul")
            out.cmd(SC_LOWMUL, src, other, dst)
        lines.append("WAIT")
        lines.append(f"READ {dst} {want:x}")
        lines.append(f"READ {src} {x:x}")
        lines.append("END")

    for x in (1, 3, mask, mask - 2, (1 << (word - 1)) + 1, 0x5555 & mask | 1):
        word_case(f"ninv_{x:x}", x)
    for index in range(8):
        word_case(f"ninv_rand{index}", rng.getrandbits(word) | 1, measure=(index == 0))
    for x, y in ((0, 0), (1, mask), (mask, mask), (1 << (word - 1), 3)):
        word_case(f"lowmul_{x:x}_{y:x}", x, y)
    for index in range(8):
        word_case(f"lowmul_rand{index}", rng.getrandbits(word), rng.getrandbits(word),
                  measure=(index == 0))

    # A WORD OPERATION LEAVES THE SCALAR REGISTERS ALONE
    kept = blind_case("blind_before_words", 8, "rand", 1)
    word_case("ninv_between", rng.getrandbits(word) | 1)
    lines.append("CASE reg1_kept_after_words")
    for i in range(0, word * 9 // 4):
        out.cmd(SC_NIBBLE, reg=1, imm=i)
        out.token(0, (kept >> (4 * i)) & 15, 0)
    lines.append("WAIT")
    lines.append("END")

    # CLEAR ZEROES BOTH REGISTERS
    lines.append("CASE clear")
    out.cmd(SC_CLEAR)
    lines.append("WAIT")
    for reg in (0, 1):
        for i in range(0, reg_nibbles, 7):
            out.cmd(SC_NIBBLE, reg=reg, imm=i)
            out.token(0, 0, 0)
    lines.append("WAIT")
    lines.append("END")

    # ABORT DURING A BLIND ZEROES THE REGISTERS AND DROPS THE EVENTS
    blind_case("blind_before_abort", 8, "rand", 0)
    lines.append("CASE abort")
    big = min(2048 // word, 127)
    lines.append(f"MEM 0 {big} {rng.getrandbits(word * big):x}")
    lines.append(f"MEM 300 1 {rng.getrandbits(word):x}")
    lines.append(f"MEM 500 {big} {rng.getrandbits(word * big):x}")
    out.cmd(SC_BLIND, 0, 300, 500, 1, big)
    lines.append("ABORT 40")
    for reg in (0, 1):
        for i in range(0, reg_nibbles, 5):
            out.cmd(SC_NIBBLE, reg=reg, imm=i)
            out.token(0, 0, 0)
    lines.append("WAIT")
    lines.append("END")

    # RESIDUE AFTER EVERY WAY A JOB ENDS
    # A job ends with a clear, and an FLR or a tamper reaches the unit as an
    # abort: here with a digit held at the port, and in the middle of the
    # word loop of an RSA key load.
    def blind_only(name, words, reg):
        k = rng.getrandbits(word * words) | 1
        m = rng.getrandbits(word * words) | (1 << (word * words - 1))
        r = rng.getrandbits(word) | 1
        lines.append(f"CASE {name}")
        lines.append(f"MEM 0 {words} {k:x}")
        lines.append(f"MEM 300 1 {r:x}")
        lines.append(f"MEM 500 {words} {m:x}")
        out.cmd(SC_BLIND, 0, 300, 500, reg, words)
        lines.append("WAIT")
        return k + r * m

    blinded = blind_only("residue_done", 8, 0)
    for i, d in enumerate(booth_digits(blinded, word * 9 // 4 + 1)[:4]):
        out.cmd(SC_DIGIT, reg=0, imm=i)
        out.token(int(d < 0), abs(d), 0)
    lines.append("WAIT")
    out.cmd(SC_CLEAR)
    lines.append("WAIT")
    lines.append("RESIDUE")
    lines.append("END")

    blind_only("residue_abort_blind", 1, 1)
    big = min(2048 // word, 127)
    out.cmd(SC_BLIND, 0, 300, 500, 0, big)
    lines.append("ABORT 30")
    lines.append("RESIDUE")
    lines.append("END")

    blind_only("residue_flr_digit_held", 8, 1)
    lines.append("HOLD 1")
    out.cmd(SC_DIGIT, reg=1, imm=5)
    lines.append("SETTLE 4")
    lines.append("ABORT 0")
    lines.append("HOLD 0")
    lines.append("RESIDUE")
    lines.append("END")

    lines.append("CASE residue_tamper_word_loop")
    lines.append(f"MEM 40 1 {rng.getrandbits(word) | 1:x}")
    old_word = rng.getrandbits(word)
    lines.append(f"MEM 41 1 {old_word:x}")
    out.cmd(SC_NINV, 40, 0, 41)
    lines.append(f"ABORT {word // 2}")
    lines.append("RESIDUE")
    lines.append(f"READ 41 {old_word:x}")
    lines.append("END")

    # A CLEAR OR A BLIND BEHIND A DIGIT HELD AT THE PORT
    # Either waits until the digit is taken. The held digit is a nonzero one, so a clear that
    # went ahead would show in it.
    blinded = blind_only("clear_behind_held_digit", 8, 0)
    lines.append("HOLD 1")
    digits = booth_digits(blinded, word * 9 // 4 + 1)
    index = next(i for i, d in enumerate(digits) if d != 0)
    out.cmd(SC_DIGIT, reg=0, imm=index)
    out.token(int(digits[index] < 0), abs(digits[index]), 0)
    out.cmd(SC_CLEAR)
    lines.append("SETTLE 8")
    lines.append("HOLD 0")
    lines.append("WAIT")
    for i in range(0, word * 9 // 4, 3):
        out.cmd(SC_NIBBLE, reg=0, imm=i)
        out.token(0, 0, 0)
    lines.append("WAIT")
    lines.append("END")

    blinded = blind_only("blind_behind_held_digit", 8, 1)
    k = rng.getrandbits(word * 8)
    m = rng.getrandbits(word * 8) | (1 << (word * 8 - 1))
    r = rng.getrandbits(word)
    lines.append(f"MEM 100 8 {k:x}")
    lines.append(f"MEM 350 1 {r:x}")
    lines.append(f"MEM 600 8 {m:x}")
    lines.append("HOLD 1")
    digit = booth_digits(blinded, word * 9 // 4 + 1)[5]
    out.cmd(SC_DIGIT, reg=1, imm=5)
    out.token(int(digit < 0), abs(digit), 0)
    out.cmd(SC_BLIND, 100, 350, 600, 1, 8)
    lines.append("SETTLE 8")
    lines.append("HOLD 0")
    lines.append("WAIT")
    for i in range(0, word * 9 // 4):
        out.cmd(SC_NIBBLE, reg=1, imm=i)
        out.token(0, ((k + r * m) >> (4 * i)) & 15, 0)
    lines.append("WAIT")
    lines.append("END")

    # WORD OPERATIONS BEHIND A BUSY RAM PORT
    # The add/subtract port takes every bank for a while, first while the word is read and
    # then while the result is stored, so the result must land after the port frees.
    def busy_case(name, kind, cycles, settle):
        src, dst = rng.randrange(500), 500 + rng.randrange(500)
        x = rng.getrandbits(word) | 1
        lines.append(f"CASE {name}")
        lines.append(f"MEM {src} 1 {x:x}")
        lines.append(f"MEM {dst} 1 {rng.getrandbits(word):x}")
        if settle == 0:
            lines.append(f"BUSY {kind} 1016 {cycles}")
            out.cmd(SC_NINV, src, 0, dst)
        else:
            out.cmd(SC_NINV, src, 0, dst)
            lines.append(f"SETTLE {settle}")
            lines.append(f"BUSY {kind} 1016 {cycles}")
        lines.append("WAIT")
        lines.append(f"READ {dst} {(-pow(x, -1, 1 << word)) & mask:x}")
        lines.append("END")

    busy_case("ninv_read_behind_busy_port", "rd", 20, 0)
    busy_case("ninv_store_behind_busy_port", "wr", 3 * word, 4)

    Path(args.out).write_text("\n".join(lines) + "\nDONE\n")


if __name__ == "__main__":
    main()
