"""Blinded fixed-base scalar multiplication on a 32-bit prime curve at 16-bit words.

The constant-time proof runs this program on two engines at WORD_BITS = 16. It
applies every unit operation that the shipped programs apply to secret data:
scalar blinding, signed Booth digits, the signed table scan and the select by a
secret bit. The scalar multiplication takes the two top windows of the blinded
scalar only. Every further window would repeat the loop body unchanged, and the
proof holds for every cycle whatever the program's length.

Public inputs are staged by the EC context map. Field 0 holds the curve
constants, field 1 to 5 the table of 1..8 times the base point, packed as the
scan reads it. The private scalar is at EC_KEY_BASE and the blinding word at
EC_ENT_BASE. Every value has W data words and a zero guard word above them.
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import p256_sign  # noqa: E402
from p256_sign import emit, point_add, point_dbl  # noqa: E402

PROGRAM = ("EC_KEYGEN", "P256")
LENGTH = 900  # cycles from start to done, the work is padded to this
FIRST_SLOT = 24

EC_IN_BASE = 0
EC_KEY_BASE = 128
EC_ENT_BASE = 144
EC_OUT_BASE = 160
EC_FIELD_STRIDE = 16

W = 2  # data words of a 32-bit value at 16-bit words
VALUE = W + 1
MOD_P = 0
MOD_N = 1
STRIDE = 8  # words between the coordinates of a working point
WINDOWS = 2  # Booth windows taken from the top of the blinded scalar
TOP_WINDOW = 12  # the blinded scalar has three words, 48 bits

# Staged public constants in field 0
P_ADDR = EC_IN_BASE
P_NINV_ADDR = EC_IN_BASE + VALUE
N_ADDR = EC_IN_BASE + VALUE + 1
N_NINV_ADDR = EC_IN_BASE + 2 * VALUE + 1
B_ADDR = EC_IN_BASE + 2 * VALUE + 2
ONE_ADDR = EC_IN_BASE + 3 * VALUE + 2  # R mod p, the Montgomery one
TABLE_ADDR = EC_IN_BASE + EC_FIELD_STRIDE


class Stream(p256_sign.Stream):
    """Point formula stream at W words."""

    def mul(self, dst, a, b, mod=MOD_P, op="AB", c=0, words=W):
        super().mul(dst, a, b, mod=mod, op=op, c=c, words=words)

    def add(self, dst, a, b, mod=MOD_P):
        self.ops.append(("as", dict(op="ADD", dst=dst, a=a, b=b, mod=mod, words=W)))

    def sub(self, dst, a, b, mod=MOD_P):
        self.ops.append(("as", dict(op="SUB", dst=dst, a=a, b=b, mod=mod, words=W)))

    def dbl(self, dst, a, mod=MOD_P):
        self.ops.append(("as", dict(op="DBL", dst=dst, a=a, mod=mod, words=W)))


def coords(base, stride=STRIDE):
    return base, base + stride, base + 2 * stride


def build(asm):
    r = asm.reg

    # MODULI
    asm.mul("LDMOD", a=P_ADDR, b=P_NINV_ADDR, mod=MOD_P, words=W)
    asm.mul("LDMOD", a=N_ADDR, b=N_NINV_ADDR, mod=MOD_N, words=W)
    asm.ctl("SYNC")

    # BLINDED SCALAR, k + r n
    asm.sc("BLIND", k=EC_KEY_BASE, r=EC_ENT_BASE, m=N_ADDR, words=W)

    # TOP WINDOW
    acc = coords(r("acc", 3))
    sel = coords(r("sel", 2), VALUE)
    pair = coords(r("pair", 3))
    temps = [r(f"t{i}") for i in range(16)]
    scan_shape = 7 | (2 << 4) | (1 << 6)
    asm.sc("DIGIT", imm=TOP_WINDOW)
    asm.as_("SCAN", dst=sel[0], a=TABLE_ADDR, b=ONE_ADDR, imm=scan_shape, words=W)
    for coord in range(3):
        asm.as_("COPY", dst=acc[coord], a=sel[coord], words=W)

    # WINDOW LOOP, window TOP_WINDOW - WINDOWS + counter
    asm.ctl("SETC", counter=0, imm=WINDOWS - 1)
    asm.label("window")
    asm.begin_block()
    main = Stream()
    for _ in range(4):
        point_dbl(main, acc, acc, temps, B_ADDR)
    side = Stream()
    side.raw("sc", op="DIGIT", imm=TOP_WINDOW - WINDOWS, index=1, counter=0, words=W)
    side.raw("as", op="SCAN", dst=sel[0], a=TABLE_ADDR, b=ONE_ADDR, imm=scan_shape, words=W)
    emit(asm, p256_sign.interleave(main, side, weights=[2, 1]))
    final = Stream()
    point_add(final, acc, acc, sel, temps, B_ADDR)
    emit(asm, final.ops)
    asm.end_block()
    asm.ctl("LOOP", "window", counter=0)

    # SELECT BY THE LOW SCALAR BIT, Y or -Y
    zero = r("zero")
    neg = pair[1]
    asm.as_("LDZ", dst=zero, words=W)
    asm.as_("SUB", dst=neg, a=zero, b=acc[1], mod=MOD_P, words=W)
    asm.sc("BIT", imm=0, words=W)
    asm.as_("SEL", dst=acc[1], a=acc[1], b=neg, mod=MOD_P, words=W)

    # RESULT
    asm.ctl("SYNC")
    for coord in range(3):
        asm.as_("CANON", dst=EC_OUT_BASE + coord * EC_FIELD_STRIDE, a=acc[coord], mod=MOD_P,
                words=W)
    asm.ctl("END")
