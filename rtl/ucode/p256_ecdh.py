"""ECDH on P-256: the x coordinate of d P.

P is staged as Px and Py at EC_IN_BASE and EC_IN_BASE + 16, d at EC_KEY_BASE, and
d is blinded with the entropy word w0 as d + w0 n. The result x goes to EC_OUT_BASE.
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import gen_curve_pkg as curve  # noqa: E402
from ec_common import (EC_ENT_BASE, EC_FIELD_STRIDE, EC_IN_BASE, EC_KEY_BASE,  # noqa: E402
                       EC_OUT_BASE, MOD_N, MOD_P, SLOT, Stream, coords, curve_check, emit,
                       interleave, packed, point_add, point_dbl, power)
from p256_verify import CONSTS, SCAN_SHAPE, not_equal, on_curve  # noqa: E402

PROGRAM = ("ECDH", "P256")
LENGTH = 86000  # cycles from start to done, the work is padded to this
FIRST_SLOT = 24

WINDOWS = 81  # Booth windows of the 320-bit blinded scalar
PX_IN, PY_IN = EC_IN_BASE, EC_IN_BASE + EC_FIELD_STRIDE


def build(asm):
    r = asm.reg
    p = curve.P256_P

    # REGISTERS
    for name in ("one", "zero", "p", "p_ninv", "n", "n_ninv", "m_one", "b", "r2p", "px", "py",
                 "lhs", "rhs"):
        r(name)
    entry_words = 3 * 5
    table_slots = -(-8 * entry_words // SLOT)
    table = r("table", table_slots)
    temps_a = [r(f"ta{i}") for i in range(16)]
    temps_b = [r(f"tb{i}") for i in range(16)]
    acc = coords(r("acc", 3))
    sel = packed(r("sel", 2))
    bconst = asm.regs["b"]

    # CONSTANTS AND MODULI
    asm.as_("LDC", dst="p", imm=CONSTS["C_P256_P"])
    asm.as_("LDC", dst="p_ninv", imm=CONSTS["C_P256_P_NINV"], words=1)
    asm.as_("LDC", dst="n", imm=CONSTS["C_P256_N"])
    asm.as_("LDC", dst="n_ninv", imm=CONSTS["C_P256_N_NINV"], words=1)
    asm.mul("LDMOD", a="p", b="p_ninv", mod=MOD_P)
    asm.mul("LDMOD", a="n", b="n_ninv", mod=MOD_N)
    asm.ctl("SYNC")
    asm.as_("LDC", dst="one", imm=CONSTS["C_ONE"])
    asm.as_("LDZ", dst="zero")
    asm.as_("LDC", dst="m_one", imm=CONSTS["C_P256_P_R"])
    asm.as_("LDC", dst="b", imm=CONSTS["C_P256_B"])
    asm.as_("LDC", dst="r2p", imm=CONSTS["C_P256_P_R2"])

    # ON-CURVE CHECK OF P, on public values only
    asm.label("input_check")
    px, py = asm.regs["px"], asm.regs["py"]
    s = Stream()
    s.mul(px, PX_IN, "r2p")
    s.mul(py, PY_IN, "r2p")
    on_curve(s, (asm.regs["lhs"], asm.regs["rhs"]), px, py, "m_one", bconst, temps_a)
    asm.begin_block()
    emit(asm, s.ops)
    asm.end_block()
    not_equal(asm, "lhs", "rhs", "INVALID_IF", "done")
    asm.sc("BLIND", k=EC_KEY_BASE, r=EC_ENT_BASE, m="n")

    # TABLE OF 1..8 TIMES P
    asm.label("table")
    x, y, z = packed(table)
    asm.as_("COPY", dst=x, a=px)
    asm.as_("COPY", dst=y, a=py)
    asm.as_("LDC", dst=z, imm=CONSTS["C_P256_P_R"])

    def entry(multiple):
        return packed(table + (multiple - 1) * entry_words)

    # Consecutive entries use alternate temporaries, so that independent ones overlap
    s = Stream()
    steps = ((2, 1, 1), (3, 2, 1), (4, 2, 2), (5, 4, 1), (6, 3, 3), (7, 6, 1), (8, 4, 4))
    for index, (multiple, left, right) in enumerate(steps):
        temps = (temps_a, temps_b)[index % 2]
        if left == right:
            point_dbl(s, entry(multiple), entry(left), temps, bconst)
        else:
            point_add(s, entry(multiple), entry(left), entry(right), temps, bconst)
    asm.begin_block()
    emit(asm, s.ops)
    asm.end_block()

    # SCALAR MULTIPLICATION
    # acc = 16 acc + P[digit j], j from the top down, the scan running beside the doublings
    asm.label("scalar_mult")
    asm.sc("DIGIT", imm=WINDOWS - 1)
    asm.as_("SCAN", dst=sel[0], a=table, b="m_one", imm=SCAN_SHAPE)
    for coord in range(3):
        asm.as_("COPY", dst=acc[coord], a=sel[coord])
    asm.ctl("SETC", counter=0, imm=WINDOWS - 1)
    asm.label("window")
    asm.begin_block()
    side = Stream()
    # window counter - 1, as imm + counter wraps in 10 bits
    side.raw("sc", op="DIGIT", imm=1023, index=1, counter=0)
    side.raw("as", op="SCAN", dst=sel[0], a=table, b="m_one", imm=SCAN_SHAPE)
    main = Stream()
    for _ in range(4):
        point_dbl(main, acc, acc, temps_a, bconst)
    emit(asm, interleave(main, side, weights=[2, 1]))
    final = Stream()
    point_add(final, acc, acc, sel, temps_a, bconst)
    emit(asm, final.ops)
    asm.end_block()
    asm.ctl("LOOP", "window", counter=0)

    # The point at infinity ends ZERO_RESULT, any other point off the curve FAULT
    asm.ctl("SYNC")
    asm.label("curve_check")
    c = temps_b[:6]
    curve_check(asm, acc, c, bconst, "ZERO_IF")

    # AFFINE x
    asm.label("inverse")
    zinv = temps_b[8]
    powers = [table + i * SLOT for i in range(8)]
    ping = [temps_b[9], temps_b[10]]
    s = Stream()
    power(s, zinv, acc[2], p - 2, powers, ping, MOD_P)
    asm.begin_block()
    emit(asm, s.ops)
    asm.end_block()
    xa = c[3]
    asm.mul("AB", dst=xa, a=acc[0], b=zinv, mod=MOD_P)
    asm.mul("AB", dst=xa, a=xa, b="one", mod=MOD_P)
    asm.as_("CANON", dst=xa, a=xa, mod=MOD_P)
    asm.ctl("SYNC")
    asm.as_("COPY", dst=EC_OUT_BASE, a=xa, b="zero", guard=1)
    asm.label("done")
    asm.ctl("END")
