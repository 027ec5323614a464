"""ECDSA verification on P-256.

Every value is public, so the program branches on its compares. Inputs are staged
by the EC context map: e, r, s, Qx and Qy at EC_IN_BASE + 16 k. The result is the
job status only.
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import gen_curve_pkg as curve  # noqa: E402
from ec_common import (EC_FIELD_STRIDE, EC_IN_BASE, MOD_N, MOD_P, SLOT, Stream,  # noqa: E402
                       coords, emit, interleave, point_add, point_dbl, power)
from ec_common import packed as packed_words  # noqa: E402


def packed(base):
    return packed_words(base, 4)

PROGRAM = ("ECDSA_VERIFY", "P256")
LENGTH = 78000  # cycles from start to done, the work is padded to this
FIRST_SLOT = 24

WINDOWS = 65  # Booth windows of a 256-bit scalar
SCAN_SHAPE = 7 | (2 << 4) | (1 << 6)  # eight entries of three coordinates, signed digit

CONSTS = {name: index for index, (name, _, _) in enumerate(curve.p256_constants())}

E_IN, R_IN, S_IN, QX_IN, QY_IN = (EC_IN_BASE + EC_FIELD_STRIDE * k for k in range(5))


def on_curve(s, out, x, y, z, bconst, temps):
    """out[0] = Y^2 Z and out[1] = X^3 - 3 X Z^2 + b Z^3, both canonical."""
    c = temps[:6]
    s.mul(c[0], y, y)
    s.mul(c[1], x, x)
    s.mul(c[2], z, z)
    s.mul(c[0], c[0], z)
    s.mul(c[1], c[1], x)
    s.mul(c[3], c[2], x)
    s.mul(c[4], c[2], z)
    s.dbl(c[5], c[3])
    s.add(c[3], c[5], c[3])
    s.mul(c[4], bconst, c[4])
    s.sub(c[1], c[1], c[3])
    s.add(c[1], c[1], c[4])
    s.raw("as", op="CANON", dst=out[0], a=c[0], mod=MOD_P)
    s.raw("as", op="CANON", dst=out[1], a=c[1], mod=MOD_P)


def not_equal(asm, a, b, op, target=None):
    """Apply the status op when a != b; with a target, jump there as well."""
    for first, second in ((a, b), (b, a)):
        asm.as_("CMP", a=first, b=second)
        if op:
            asm.ctl(op, imm=1)
        if target:
            asm.ctl("JMP_IF", target, imm=1)


def build(asm):
    r = asm.reg
    p = curve.P256_P
    n = curve.P256_N

    # REGISTERS
    for name in ("one", "zero", "p", "p_ninv", "n", "n_ninv", "m_one", "b", "r2p", "r2n",
                 "p_minus_n", "qx", "qy", "w", "u1", "u2", "lhs", "rhs", "rn"):
        r(name)
    entry_words = 3 * 5
    table_slots = -(-8 * entry_words // SLOT)
    table_g = r("table_g", table_slots)
    table_q = r("table_q", table_slots)
    temps_a = [r(f"ta{i}") for i in range(16)]
    temps_b = [r(f"tb{i}") for i in range(16)]
    acc = coords(r("acc", 3))
    sel_g = packed(r("sel_g", 2))
    sel_q = packed(r("sel_q", 2))
    pair = coords(r("pair", 3))
    bconst = asm.regs["b"]

    # CONSTANTS AND MODULI
    asm.as_("LDC", dst=r("p"), imm=CONSTS["C_P256_P"])
    asm.as_("LDC", dst=r("p_ninv"), imm=CONSTS["C_P256_P_NINV"], words=1)
    asm.as_("LDC", dst=r("n"), imm=CONSTS["C_P256_N"])
    asm.as_("LDC", dst=r("n_ninv"), imm=CONSTS["C_P256_N_NINV"], words=1)
    asm.mul("LDMOD", a="p", b="p_ninv", mod=MOD_P)
    asm.mul("LDMOD", a="n", b="n_ninv", mod=MOD_N)
    asm.ctl("SYNC")
    asm.as_("LDC", dst=r("one"), imm=CONSTS["C_ONE"])
    asm.as_("LDZ", dst=r("zero"))
    asm.as_("LDC", dst=r("m_one"), imm=CONSTS["C_P256_P_R"])
    asm.as_("LDC", dst=r("b"), imm=CONSTS["C_P256_B"])
    asm.as_("LDC", dst=r("r2p"), imm=CONSTS["C_P256_P_R2"])
    asm.as_("LDC", dst=r("r2n"), imm=CONSTS["C_P256_N_R2"])
    asm.as_("LDC", dst=r("p_minus_n"), imm=CONSTS["C_P256_P_MINUS_N"])

    # ON-CURVE CHECK OF Q
    asm.label("input_check")
    qx, qy = asm.regs["qx"], asm.regs["qy"]
    lhs, rhs = asm.regs["lhs"], asm.regs["rhs"]
    s = Stream()
    s.mul(qx, QX_IN, "r2p")
    s.mul(qy, QY_IN, "r2p")
    s.raw("as", op="COPY", dst=temps_b[8], a="m_one")
    on_curve(s, (lhs, rhs), qx, qy, temps_b[8], bconst, temps_a)
    asm.begin_block()
    emit(asm, s.ops)
    asm.end_block()
    not_equal(asm, lhs, rhs, "INVALID_IF", "done")

    # w = s^-1 mod n, u1 = e w and u2 = r w
    # The inverse stays in Montgomery form, so a product with a plain operand is plain.
    asm.label("inverse")
    w = asm.regs["w"]
    asm.mul("AB", dst=temps_b[0], a=S_IN, b="r2n", mod=MOD_N)
    sw = Stream()
    power(sw, w, temps_b[0], n - 2, temps_a[:8], temps_a[8:10], MOD_N)
    asm.begin_block()
    emit(asm, sw.ops)
    asm.end_block()
    u1, u2 = asm.regs["u1"], asm.regs["u2"]
    asm.mul("AB", dst=u1, a=E_IN, b=w, mod=MOD_N)
    asm.mul("AB", dst=u2, a=R_IN, b=w, mod=MOD_N)
    asm.as_("CANON", dst=u1, a=u1, mod=MOD_N)
    asm.as_("CANON", dst=u2, a=u2, mod=MOD_N)
    asm.sc("BLIND", k=u1, r="zero", m="n", reg_sel=0)
    asm.sc("BLIND", k=u2, r="zero", m="n", reg_sel=1)

    # TABLES OF 1..8 TIMES G AND Q
    asm.label("tables")
    x, y, z = packed(table_g)
    asm.as_("LDC", dst=x, imm=CONSTS["C_P256_GX"])
    asm.as_("LDC", dst=y, imm=CONSTS["C_P256_GY"])
    asm.as_("LDC", dst=z, imm=CONSTS["C_P256_P_R"])
    x, y, z = packed(table_q)
    asm.as_("COPY", dst=x, a=qx)
    asm.as_("COPY", dst=y, a=qy)
    asm.as_("LDC", dst=z, imm=CONSTS["C_P256_P_R"])

    def entry(table, multiple):
        return packed(table + (multiple - 1) * entry_words)

    streams = [Stream(), Stream()]
    for multiple, left, right in ((2, 1, 1), (3, 2, 1), (4, 2, 2), (5, 4, 1), (6, 3, 3),
                                  (7, 6, 1), (8, 4, 4)):
        for stream, table, temps in zip(streams, (table_g, table_q), (temps_a, temps_b)):
            if left == right:
                point_dbl(stream, entry(table, multiple), entry(table, left), temps, bconst)
            else:
                point_add(stream, entry(table, multiple), entry(table, left),
                          entry(table, right), temps, bconst)
    asm.begin_block()
    emit(asm, interleave(*streams))
    asm.end_block()

    # DOUBLE-SCALAR MULTIPLICATION
    # acc = 16 acc + G[u1 digit j] + Q[u2 digit j], j from the top down, the table sum
    # running beside the four doublings
    def table_sum(stream, window):
        stream.raw("sc", op="DIGIT", reg_sel=0, **window)
        stream.raw("as", op="SCAN", dst=sel_g[0], a=table_g, b="m_one", imm=SCAN_SHAPE)
        stream.raw("sc", op="DIGIT", reg_sel=1, **window)
        stream.raw("as", op="SCAN", dst=sel_q[0], a=table_q, b="m_one", imm=SCAN_SHAPE)
        point_add(stream, pair, sel_g, sel_q, temps_b, bconst)

    asm.label("scalar_mult")
    asm.begin_block()
    start = Stream()
    table_sum(start, {"imm": WINDOWS - 1})
    emit(asm, start.ops)
    asm.end_block()
    for coord in range(3):
        asm.as_("COPY", dst=acc[coord], a=pair[coord])
    asm.ctl("SETC", counter=0, imm=WINDOWS - 1)
    asm.label("window")
    asm.begin_block()
    side = Stream()
    # window counter - 1, as imm + counter wraps in 10 bits
    table_sum(side, {"imm": 1023, "index": 1, "counter": 0})
    main = Stream()
    for _ in range(4):
        point_dbl(main, acc, acc, temps_a, bconst)
    emit(asm, interleave(main, side, weights=[2, 1]))
    final = Stream()
    point_add(final, acc, acc, pair, temps_a, bconst)
    emit(asm, final.ops)
    asm.end_block()
    asm.ctl("LOOP", "window", counter=0)

    # PROJECTIVE COMPARE, X = r Z or X = (r + n) Z
    # The second form is tried only when r + n < p, a compare of public values.
    asm.label("compare")
    x, y, z = acc
    xc, zc, rz, rnz = temps_b[:4]
    rn = asm.regs["rn"]
    s = Stream()
    s.raw("as", op="CANON", dst=xc, a=x, mod=MOD_P)
    s.raw("as", op="CANON", dst=zc, a=z, mod=MOD_P)
    s.mul(temps_a[0], R_IN, "r2p")
    s.mul(rz, temps_a[0], z)
    s.raw("as", op="CANON", dst=rz, a=rz, mod=MOD_P)
    s.add(rn, R_IN, "n")
    s.mul(temps_a[1], rn, "r2p")
    s.mul(rnz, temps_a[1], z)
    s.raw("as", op="CANON", dst=rnz, a=rnz, mod=MOD_P)
    asm.begin_block()
    emit(asm, s.ops)
    asm.end_block()
    asm.as_("CMP", a=zc, b="one")
    asm.ctl("REJECT_IF", imm=1)
    not_equal(asm, xc, rz, None, "second")
    asm.ctl("JMP", "done")
    asm.label("second")
    asm.as_("CMP", a=R_IN, b="p_minus_n")
    asm.ctl("REJECT_IF", imm=0)
    asm.ctl("JMP_IF", "done", imm=0)
    not_equal(asm, xc, rnz, "REJECT_IF")
    asm.label("done")
    asm.ctl("END")
