"""ECDSA sign and verify, key generation and ECDH on a NIST curve, one source per curve.

The point formulas, the table build, the on-curve check and the inversions are
subroutines over fixed registers, which keeps a curve's programs short in the ROM
at some cost in cycles. Inputs follow the EC context map as on P-256.
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import gen_curve_pkg as curve  # noqa: E402
from ec_common import (EC_ENT_BASE, EC_FIELD_STRIDE, EC_IN_BASE, EC_KEY_BASE,  # noqa: E402
                       EC_OUT_BASE, MOD_N, MOD_P, SLOT, Stream, coords, emit, point_add,
                       point_dbl)

ALL_CONSTANTS = (curve.p256_constants() + curve.p384_constants() + curve.p521_constants() +
                 curve.x25519_constants())
CONSTS = {name: index for index, (name, _, _) in enumerate(ALL_CONSTANTS)}

ENTRIES = 8  # table entries, one per magnitude of a signed 4-bit digit
POWERS = 16  # table entries of an inversion, one per 4-bit digit
NIBBLE_SCAN = POWERS - 1  # one coordinate, unsigned digit


class Curve:
    def __init__(self, name, words, p, n, joint):
        self.name = name
        self.words = words
        self.joint = joint  # verify keeps tables of G and Q and takes one pass
        self.p = p
        self.n = n
        self.value = words + 1  # words of a value with its guard word
        self.slots = -(-self.value // SLOT)  # register slots of a value
        self.scan = (ENTRIES - 1) | (2 << 4) | (1 << 6)  # eight points, signed digit
        # Booth windows of a public scalar below n and of a scalar blinded by 64 bits
        self.windows = (n.bit_length() + 4) // 4
        self.blinded_windows = (n.bit_length() + 64 + 4) // 4
        self.nibbles = -(-p.bit_length() // 4)

    def const(self, suffix):
        return CONSTS[f"C_{self.name}_{suffix}"]


P384 = Curve("P384", 6, curve.P384_P, curve.P384_N, joint=True)
P521 = Curve("P521", 9, curve.P521_P, curve.P521_N, joint=False)


def field(index):
    return EC_IN_BASE + EC_FIELD_STRIDE * index


def packed(c, base):
    return coords(base, c.value)


class Programs:
    """The four programs of one curve, sharing their registers and subroutines."""

    def __init__(self, asm, c):
        self.asm = asm
        self.c = c
        r = lambda name, count=1: asm.reg(name, count * c.slots)  # noqa: E731
        for name in ("one", "zero", "p", "n", "m_one", "b", "r2p", "r2n", "p_minus_n", "x_in",
                     "y_in", "inv_out"):
            r(name)
        asm.reg("p_ninv")
        asm.reg("n_ninv")
        table_slots = -(-ENTRIES * 3 * c.value // SLOT)
        self.table = asm.reg("table", table_slots)
        if c.joint:
            self.table_g = asm.reg("table_g", table_slots)
        # the second pass of verify at P-521, the nonce and its blinding word in sign
        self.saved = coords(r("saved", 3), c.slots * SLOT)
        self.temps = [r(f"t{i}") for i in range(16)]
        self.acc = coords(r("acc", 3), c.slots * SLOT)
        self.sel = packed(c, asm.reg("sel", -(-3 * c.value // SLOT)))

        # Values that live only outside the subroutines that use the temporaries, or
        # beside them, share their registers, so that P-521 fits the context
        for name, index in (("inv_in", 7), ("square", 8), ("exponent", 9), ("lhs", 10),
                            ("rhs", 11), ("w", 12), ("u1", 13), ("u2", 14), ("rn", 15)):
            asm.at(name, self.temps[index])
        asm.at("digit_power", self.sel[0])

    def stream(self):
        return Stream(self.c.words)

    def block(self, s):
        self.asm.begin_block()
        emit(self.asm, s.ops)
        self.asm.end_block()

    def as_(self, op, **args):
        args.setdefault("words", self.c.words)
        self.asm.as_(op, **args)

    def mul(self, op, **args):
        args.setdefault("words", self.c.words)
        self.asm.mul(op, **args)

    # SETUP
    def setup(self):
        c = self.c
        self.as_("LDC", dst="p", imm=c.const("P"))
        self.as_("LDC", dst="p_ninv", imm=c.const("P_NINV"), words=1)
        self.as_("LDC", dst="n", imm=c.const("N"))
        self.as_("LDC", dst="n_ninv", imm=c.const("N_NINV"), words=1)
        self.mul("LDMOD", a="p", b="p_ninv", mod=MOD_P)
        self.mul("LDMOD", a="n", b="n_ninv", mod=MOD_N)
        self.asm.ctl("SYNC")
        self.as_("LDC", dst="one", imm=CONSTS["C_ONE"])
        self.as_("LDZ", dst="zero")
        self.as_("LDC", dst="m_one", imm=c.const("P_R"))
        self.as_("LDC", dst="b", imm=c.const("B"))
        self.as_("LDC", dst="r2p", imm=c.const("P_R2"))
        self.as_("LDC", dst="r2n", imm=c.const("N_R2"))
        self.as_("LDC", dst="p_minus_n", imm=c.const("P_MINUS_N"))

    def input_point(self, x, y, done):
        """Montgomery form of a staged affine point, INVALID_INPUT and a jump unless on the curve."""
        asm = self.asm
        t = self.temps
        s = self.stream()
        s.mul("x_in", x, "r2p")
        s.mul("y_in", y, "r2p")
        s.mul(t[0], "y_in", "y_in")
        s.mul(t[1], "x_in", "x_in")
        s.mul(t[1], t[1], "x_in")
        s.dbl(t[2], "x_in")
        s.add(t[2], t[2], "x_in")
        s.sub(t[1], t[1], t[2])
        s.add(t[1], t[1], "b")
        s.raw("as", op="CANON", dst="lhs", a=t[0], mod=MOD_P)
        s.raw("as", op="CANON", dst="rhs", a=t[1], mod=MOD_P)
        self.block(s)
        for first, second in (("lhs", "rhs"), ("rhs", "lhs")):
            self.as_("CMP", a=first, b=second)
            asm.ctl("INVALID_IF", imm=1)
            asm.ctl("JMP_IF", done, imm=1)

    def first_entry(self, table, x, y, load=False):
        ex, ey, ez = packed(self.c, table)
        if load:
            self.as_("LDC", dst=ex, imm=x)
            self.as_("LDC", dst=ey, imm=y)
        else:
            self.as_("COPY", dst=ex, a=x)
            self.as_("COPY", dst=ey, a=y)
        self.as_("COPY", dst=ez, a="m_one")

    def multiply(self, tables, windows, reg_sel=0):
        """acc = sum over tables i of (scalar register reg_sel + i) times the table's point."""
        asm = self.asm
        x, y, z = self.acc
        self.as_("LDZ", dst=x)
        self.as_("COPY", dst=y, a="m_one")
        self.as_("LDZ", dst=z)
        asm.ctl("SETC", counter=0, imm=windows)
        label = f"window_{asm.here()}"
        asm.label(label)
        for _ in range(4):
            asm.ctl("CALL", "dbl")
        for index, table in enumerate(tables):
            # window counter - 1, as imm + counter wraps in 10 bits
            asm.sc("DIGIT", imm=1023, index=1, counter=0, reg_sel=reg_sel + index)
            self.as_("SCAN", dst=self.sel[0], a=table, b="m_one", imm=self.c.scan)
            asm.ctl("CALL", "add")
        asm.ctl("LOOP", label, counter=0)

    def curve_check(self, infinity_op):
        asm = self.asm
        asm.ctl("SYNC")
        asm.ctl("CALL", "check")
        t = self.temps
        self.as_("CMP", a=t[0], b=t[1])
        asm.ctl("FAULT_IF", imm=1)
        self.as_("CMP", a=t[1], b=t[0])
        asm.ctl("FAULT_IF", imm=1)
        self.as_("CMP", a=t[2], b="one")
        asm.ctl(infinity_op, imm=1)

    def inverse(self, value, exponent, mod):
        """inv_out = value^exponent in Montgomery form, through scalar register 0."""
        self.as_("COPY", dst="inv_in", a=value)
        self.as_("LDC", dst="exponent", imm=exponent)
        self.asm.sc("BLIND", k="exponent", r="zero", m="n", words=self.c.words)
        self.asm.ctl("CALL", "inverse_p" if mod == MOD_P else "inverse_n")

    def affine(self, coordinate, out):
        """Plain coordinate / Z to a result field, zeros once a check failed."""
        self.mul("AB", dst="square", a=coordinate, b="inv_out", mod=MOD_P)
        self.mul("AB", dst="square", a="square", b="one", mod=MOD_P)
        self.as_("CANON", dst="square", a="square", mod=MOD_P)
        self.asm.ctl("SYNC")
        self.as_("COPY", dst=out, a="square", b="zero", guard=1)

    # PROGRAMS
    def verify(self):
        asm = self.asm
        c = self.c
        asm.label("verify")
        self.setup()
        self.input_point(field(3), field(4), "verify_done")

        # w = s^-1 mod n, u1 = e w and u2 = r w, both plain
        self.mul("AB", dst="w", a=field(2), b="r2n", mod=MOD_N)
        self.inverse("w", c.const("N_M2"), MOD_N)
        self.mul("AB", dst="u1", a=field(0), b="inv_out", mod=MOD_N)
        self.mul("AB", dst="u2", a=field(1), b="inv_out", mod=MOD_N)
        self.as_("CANON", dst="u1", a="u1", mod=MOD_N)
        self.as_("CANON", dst="u2", a="u2", mod=MOD_N)
        asm.sc("BLIND", k="u1", r="zero", m="n", reg_sel=0, words=c.words)
        asm.sc("BLIND", k="u2", r="zero", m="n", reg_sel=1, words=c.words)

        # TABLES OF G AND Q, and u1 G + u2 Q in one pass or in two
        self.first_entry(self.table, c.const("GX"), c.const("GY"), load=True)
        asm.ctl("CALL", "table")
        if c.joint:
            for index in range(ENTRIES * 3):
                offset = index * c.value
                self.as_("COPY", dst=self.table_g + offset, a=self.table + offset)
        else:
            self.multiply([self.table], c.windows)
            for coord in range(3):
                self.as_("COPY", dst=self.saved[coord], a=self.acc[coord])
        self.first_entry(self.table, "x_in", "y_in")
        asm.ctl("CALL", "table")
        if c.joint:
            self.multiply([self.table_g, self.table], c.windows)
        else:
            self.multiply([self.table], c.windows, reg_sel=1)
            for coord in range(3):
                self.as_("COPY", dst=self.sel[coord], a=self.saved[coord])
            asm.ctl("CALL", "add")

        # PROJECTIVE COMPARE, X = r Z, or X = (r + n) Z when r < p - n
        x, _, z = self.acc
        t = self.temps
        self.as_("CANON", dst=t[0], a=x, mod=MOD_P)
        self.as_("CANON", dst=t[1], a=z, mod=MOD_P)
        self.mul("AB", dst=t[2], a=field(1), b="r2p", mod=MOD_P)
        self.mul("AB", dst=t[2], a=t[2], b=z, mod=MOD_P)
        self.as_("CANON", dst=t[2], a=t[2], mod=MOD_P)
        self.as_("ADD", dst="rn", a=field(1), b="n", mod=MOD_P)
        self.mul("AB", dst=t[3], a="rn", b="r2p", mod=MOD_P)
        self.mul("AB", dst=t[3], a=t[3], b=z, mod=MOD_P)
        self.as_("CANON", dst=t[3], a=t[3], mod=MOD_P)
        self.as_("CMP", a=t[1], b="one")
        asm.ctl("REJECT_IF", imm=1)
        for first, second in ((t[0], t[2]), (t[2], t[0])):
            self.as_("CMP", a=first, b=second)
            asm.ctl("JMP_IF", "verify_second", imm=1)
        asm.ctl("JMP", "verify_done")
        asm.label("verify_second")
        self.as_("CMP", a=field(1), b="p_minus_n")
        asm.ctl("REJECT_IF", imm=0)
        asm.ctl("JMP_IF", "verify_done", imm=0)
        for first, second in ((t[0], t[3]), (t[3], t[0])):
            self.as_("CMP", a=first, b=second)
            asm.ctl("REJECT_IF", imm=1)
        asm.label("verify_done")
        asm.ctl("END")

    def keygen(self):
        asm = self.asm
        c = self.c
        asm.label("keygen")
        self.setup()
        asm.sc("BLIND", k=EC_KEY_BASE, r=EC_ENT_BASE, m="n", words=c.words)
        self.first_entry(self.table, c.const("GX"), c.const("GY"), load=True)
        asm.ctl("CALL", "table")
        self.multiply([self.table], c.blinded_windows)
        self.curve_check("FAULT_IF")
        self.inverse(self.acc[2], c.const("P_M2"), MOD_P)
        self.affine(self.acc[0], EC_OUT_BASE)
        self.affine(self.acc[1], EC_OUT_BASE + EC_FIELD_STRIDE)
        asm.ctl("END")

    def ecdh(self):
        asm = self.asm
        c = self.c
        asm.label("ecdh")
        self.setup()
        self.input_point(field(0), field(1), "ecdh_done")
        asm.sc("BLIND", k=EC_KEY_BASE, r=EC_ENT_BASE, m="n", words=c.words)
        self.first_entry(self.table, "x_in", "y_in")
        asm.ctl("CALL", "table")
        self.multiply([self.table], c.blinded_windows)
        self.curve_check("ZERO_IF")
        self.inverse(self.acc[2], c.const("P_M2"), MOD_P)
        self.affine(self.acc[0], EC_OUT_BASE)
        asm.label("ecdh_done")
        asm.ctl("END")

    def sign(self):
        asm = self.asm
        c = self.c
        w = c.words
        fold_words = w + 1
        ent = EC_ENT_BASE
        asm.label("sign")

        # NONCE, k - 1 = seed mod (n - 1)
        # The fold-domain values live in the table's space, which is free until the table
        # of G is built. The seed words run on into the blinding word, so each copy lands
        # on zeroed words with a spare word below it.
        scratch = [self.table + SLOT + 2 * SLOT * index for index in range(7)]
        fold_m, low, high, total, part, part_high, self.fold_scratch = scratch
        self.as_("LDC", dst=fold_m, imm=CONSTS[f"C_FOLD{fold_words}_M"], words=fold_words)
        self.as_("LDC", dst=fold_m + fold_words + 1, imm=CONSTS[f"C_FOLD{fold_words}_NINV"],
                 words=1)
        self.as_("LDC", dst="exponent", imm=c.const("N_M1"))
        self.mul("LDMOD", a=fold_m, b=fold_m + fold_words + 1, mod=MOD_P, words=fold_words)
        self.mul("LDMOD", a="exponent", b=fold_m + fold_words + 1, mod=MOD_N)
        asm.ctl("SYNC")
        self.as_("LDZ", dst=low, words=fold_words)
        self.as_("LDZ", dst=high, words=fold_words)
        self.as_("COPY", dst=low, a=ent, words=w - 1)
        self.as_("COPY", dst=high - 1, a=ent + w - 1, words=1)
        self.fold(total, low, high, "FOLD_DR")
        if c.n.bit_length() < 64 * w:
            # total below 2^(64 w + 1): shift it up so that the top bit of n meets a word
            # boundary, split it there, and shift the low part back down
            self.mul("AB", dst=total, a=total, b=self.fold_const("FOLD_UP"), mod=MOD_P,
                     words=fold_words)
            self.as_("CANON", dst=total, a=total, mod=MOD_P, words=fold_words)
        self.as_("LDZ", dst=part, words=fold_words)
        self.as_("LDZ", dst=part_high, words=fold_words)
        self.as_("COPY", dst=part, a=total, words=w - 1)
        self.as_("COPY", dst=part_high - 1, a=total + w - 1, words=1)
        if c.n.bit_length() < 64 * w:
            self.mul("AB", dst=part, a=part, b=self.fold_const("FOLD_DOWN"), mod=MOD_P,
                     words=fold_words)
            self.as_("CANON", dst=part, a=part, mod=MOD_P, words=fold_words)
            self.fold(total, part, part_high, "FOLD_DT")
        else:
            self.fold(total, part, part_high, "FOLD_DR")
        self.as_("CANON", dst=total, a=total, mod=MOD_N)
        self.as_("CANON", dst=total, a=total, mod=MOD_N)

        # k and the blinding word b = w(h+1) + 1, which also blinds the inverse of k
        k, spare, blind = self.saved
        asm.ctl("SYNC")
        self.setup()
        self.as_("ADD", dst=k, a=total, b="one", mod=MOD_N)
        self.as_("LDZ", dst=blind)
        self.as_("COPY", dst=blind - 1, a=ent + w, words=1)
        self.as_("ADD", dst=blind, a=blind, b="one", mod=MOD_N)
        asm.sc("BLIND", k=k, r=ent + w + 1, m="n", words=w)

        # R = k G
        self.first_entry(self.table, c.const("GX"), c.const("GY"), load=True)
        asm.ctl("CALL", "table")
        self.multiply([self.table], c.blinded_windows)
        self.curve_check("FAULT_IF")

        # r = x mod n
        x, _, z = self.acc
        r = "x_in"
        self.inverse(z, c.const("P_M2"), MOD_P)
        self.mul("AB", dst=r, a=x, b="inv_out", mod=MOD_P)
        self.mul("AB", dst=r, a=r, b="one", mod=MOD_P)
        self.as_("CANON", dst=r, a=r, mod=MOD_P)
        self.as_("CANON", dst=r, a=r, mod=MOD_N)
        self.as_("CMP", a=r, b="one")
        asm.ctl("ZERO_IF", imm=1)

        # s = k^-1 (e + r d) mod n, with k^-1 = (k b)^-1 b
        t = self.temps
        self.mul("AB", dst=t[0], a=k, b="r2n", mod=MOD_N)
        self.mul("AB", dst=spare, a=blind, b="r2n", mod=MOD_N)
        self.mul("AB", dst=t[0], a=t[0], b=spare, mod=MOD_N)
        self.inverse(t[0], c.const("N_M2"), MOD_N)
        self.mul("AB", dst=t[1], a="inv_out", b=spare, mod=MOD_N)
        self.mul("AB", dst=t[2], a=EC_KEY_BASE, b="r2n", mod=MOD_N)
        self.mul("ABPC", dst=t[3], a=r, b=t[2], c=field(0), mod=MOD_N)
        self.mul("AB", dst=t[3], a=t[1], b=t[3], mod=MOD_N)
        self.as_("CANON", dst=t[3], a=t[3], mod=MOD_N)
        self.as_("CMP", a=t[3], b="one")
        asm.ctl("ZERO_IF", imm=1)

        # RESULTS, zeros when a check failed
        asm.ctl("SYNC")
        self.as_("COPY", dst=EC_OUT_BASE, a=r, b="zero", guard=1)
        self.as_("COPY", dst=EC_OUT_BASE + EC_FIELD_STRIDE, a=t[3], b="zero", guard=1)
        asm.ctl("END")

    def fold_const(self, suffix):
        self.as_("LDC", dst=self.fold_scratch, imm=self.c.const(suffix), words=self.c.words + 1)
        return self.fold_scratch

    def fold(self, out, low, high, suffix):
        """out = low + high * constant, exact in the fold domain."""
        fold_words = self.c.words + 1
        self.mul("AB", dst=out, a=high, b=self.fold_const(suffix), mod=MOD_P, words=fold_words)
        self.as_("CANON", dst=out, a=out, mod=MOD_P, words=fold_words)
        self.as_("ADD", dst=out, a=low, b=out, mod=MOD_P, words=fold_words)

    # SUBROUTINES
    def subroutines(self):
        asm = self.asm
        bconst = asm.regs["b"]
        temps = self.temps

        asm.label("dbl")
        s = self.stream()
        point_dbl(s, self.acc, self.acc, temps, bconst)
        self.block(s)
        asm.ctl("RET")

        asm.label("add")
        s = self.stream()
        point_add(s, self.acc, self.acc, self.sel, temps, bconst)
        self.block(s)
        asm.ctl("RET")

        # entries 2..8 of the table from entry 1
        asm.label("table")
        s = self.stream()

        def entry(multiple):
            return packed(self.c, self.table + (multiple - 1) * 3 * self.c.value)

        for multiple, left, right in ((2, 1, 1), (3, 2, 1), (4, 2, 2), (5, 4, 1), (6, 3, 3),
                                      (7, 6, 1), (8, 4, 4)):
            if left == right:
                point_dbl(s, entry(multiple), entry(left), temps, bconst)
            else:
                point_add(s, entry(multiple), entry(left), entry(right), temps, bconst)
        self.block(s)
        asm.ctl("RET")

        # temps 0..2 = canonical Y^2 Z, X^3 - 3 X Z^2 + b Z^3 and Z of acc
        asm.label("check")
        x, y, z = self.acc
        t = temps
        s = self.stream()
        s.mul(t[0], y, y)
        s.mul(t[1], x, x)
        s.mul(t[2], z, z)
        s.mul(t[0], t[0], z)
        s.mul(t[1], t[1], x)
        s.mul(t[3], t[2], x)
        s.mul(t[4], t[2], z)
        s.dbl(t[5], t[3])
        s.add(t[3], t[5], t[3])
        s.mul(t[4], bconst, t[4])
        s.sub(t[1], t[1], t[3])
        s.add(t[1], t[1], t[4])
        s.raw("as", op="CANON", dst=t[0], a=t[0], mod=MOD_P)
        s.raw("as", op="CANON", dst=t[1], a=t[1], mod=MOD_P)
        s.raw("as", op="CANON", dst=t[2], a=z, mod=MOD_P)
        self.block(s)
        asm.ctl("RET")

        for name, mod in (("inverse_p", MOD_P), ("inverse_n", MOD_N)):
            self.power(name, mod)

    def power(self, name, mod):
        """inv_out = inv_in^e for the exponent e in scalar register 0, in fixed 4-bit windows.

        The powers inv_in^0..15 take the table's space, which is free whenever an
        inverse is taken.
        """
        asm = self.asm
        c = self.c
        value = c.value
        table = self.table
        asm.label(name)
        s = self.stream()
        if mod == MOD_P:
            s.raw("as", op="COPY", dst=table, a="m_one")
        else:
            s.mul(table, "one", "r2n", mod=mod)
        s.raw("as", op="COPY", dst=table + value, a="inv_in")
        for index in range(2, POWERS):
            s.mul(table + index * value, table + (index - 1) * value, "inv_in", mod=mod)
        self.block(s)
        asm.sc("NIBBLE", imm=c.nibbles - 1)
        self.as_("SCAN", dst="inv_out", a=table, b="one", imm=NIBBLE_SCAN)
        asm.ctl("SETC", counter=1, imm=c.nibbles - 1)
        label = f"{name}_loop"
        asm.label(label)
        for _ in range(4):
            self.mul("AB", dst="inv_out", a="inv_out", b="inv_out", mod=mod)
        asm.sc("NIBBLE", imm=1023, index=1, counter=1)
        self.as_("SCAN", dst="digit_power", a=table, b="one", imm=NIBBLE_SCAN)
        self.mul("AB", dst="inv_out", a="inv_out", b="digit_power", mod=mod)
        asm.ctl("LOOP", label, counter=1)
        asm.ctl("RET")


def build(asm, c):
    programs = Programs(asm, c)
    programs.sign()
    programs.verify()
    programs.keygen()
    programs.ecdh()
    programs.subroutines()
