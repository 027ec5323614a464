"""X25519 of RFC 7748 on the Montgomery ladder.

The dispatcher stages u with bit 255 cleared at EC_IN_BASE, the clamped scalar k
at EC_KEY_BASE and one blinding word r at EC_ENT_BASE. The result u' is written
at EC_OUT_BASE. Field values are kept in Montgomery form modulo p in cache entry 0.
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import gen_curve_pkg as curve  # noqa: E402

PROGRAM = ("X25519", "X25519")
LENGTH = 115000  # cycles from start to done, the work is padded to this
FIRST_SLOT = 24

EC_IN_BASE = 0
EC_KEY_BASE = 128
EC_ENT_BASE = 144
EC_OUT_BASE = 160

W = 4  # data words of a field value
BLIND_W = 8  # words of 8 l l', the blinded scalar has one more
MOD_P = 0
LADDER_BITS = 573  # one above the 572 bits that k + r 8 l l' can fill

CONSTANT_LIST = (curve.p256_constants() + curve.p384_constants() + curve.p521_constants()
                 + curve.x25519_constants())
CONSTS = {name: index for index, (name, _, _) in enumerate(CONSTANT_LIST)}


def ladder_step(asm):
    """One ladder bit b: R_b = 2 R_b and R_(1-b) = R_0 + R_1, the pair differing by u."""
    x0, z0, x1, z1 = (asm.regs[name] for name in ("x0", "z0", "x1", "z1"))
    t = {name: asm.regs[name] for name in (
        "a0", "b0", "a1", "b1", "ab", "bb", "aa", "bq", "e", "w", "xd", "zd", "da", "cb",
        "sp", "sm", "xa", "sq", "za")}
    bit = {"imm": 1023, "index": 1, "counter": 0}  # bit counter - 1, imm wraps in 10 bits

    # sums and differences of both points
    asm.as_("ADD", dst=t["a0"], a=x0, b=z0)
    asm.as_("SUB", dst=t["b0"], a=x0, b=z0)
    asm.as_("ADD", dst=t["a1"], a=x1, b=z1)
    asm.as_("SUB", dst=t["b1"], a=x1, b=z1)

    # doubling of R_b
    asm.sc("BIT", **bit)
    asm.as_("SEL", dst=t["ab"], a=t["a0"], b=t["a1"])
    asm.sc("BIT", **bit)
    asm.as_("SEL", dst=t["bb"], a=t["b0"], b=t["b1"])
    asm.mul("AB", dst=t["aa"], a=t["ab"], b=t["ab"])
    asm.mul("AB", dst=t["bq"], a=t["bb"], b=t["bb"])
    asm.mul("AB", dst=t["xd"], a=t["aa"], b=t["bq"])
    asm.as_("SUB", dst=t["e"], a=t["aa"], b=t["bq"])
    asm.mul("ABPC", dst=t["w"], a="a24", b=t["e"], c=t["aa"])
    asm.mul("AB", dst=t["zd"], a=t["e"], b=t["w"])

    # differential addition, symmetric in the two points
    asm.mul("AB", dst=t["da"], a=t["b1"], b=t["a0"])
    asm.mul("AB", dst=t["cb"], a=t["a1"], b=t["b0"])
    asm.as_("ADD", dst=t["sp"], a=t["da"], b=t["cb"])
    asm.as_("SUB", dst=t["sm"], a=t["da"], b=t["cb"])
    asm.mul("AB", dst=t["xa"], a=t["sp"], b=t["sp"])
    asm.mul("AB", dst=t["sq"], a=t["sm"], b=t["sm"])
    asm.mul("AB", dst=t["za"], a="u", b=t["sq"])

    # new pair by the same bit
    for dst, plain, swapped in ((x0, "xd", "xa"), (z0, "zd", "za"), (x1, "xa", "xd"),
                                (z1, "za", "zd")):
        asm.sc("BIT", **bit)
        asm.as_("SEL", dst=dst, a=t[plain], b=t[swapped])


def squarings(asm, value, count, ping):
    """value^(2^count) by a counted loop; returns the register that holds it."""
    if count % 2:
        asm.mul("AB", dst=ping[0], a=value, b=value)
        value = ping[0]
        count -= 1
    if not count:
        return value
    if value != ping[0]:
        asm.mul("AB", dst=ping[1], a=value, b=value)
        asm.mul("AB", dst=ping[0], a=ping[1], b=ping[1])
        count -= 2
        if not count:
            return ping[0]
    asm.ctl("SETC", counter=1, imm=count // 2)
    label = f"square_{asm.here()}"
    asm.label(label)
    asm.mul("AB", dst=ping[1], a=ping[0], b=ping[0])
    asm.mul("AB", dst=ping[0], a=ping[1], b=ping[1])
    asm.ctl("LOOP", label, counter=1)
    return ping[0]


def invert(asm, out, z):
    """out = z^(p - 2), the chain of 254 squarings and 11 products for 2^255 - 21."""
    r = asm.reg
    ping = (r("ping_0"), r("ping_1"))
    z2, z9, z11, z5, z10, z20, z50, z100 = (
        r(name) for name in ("inv_2", "inv_9", "inv_11", "inv_5_0", "inv_10_0", "inv_20_0",
                             "inv_50_0", "inv_100_0"))
    asm.mul("AB", dst=z2, a=z, b=z)
    asm.mul("AB", dst=ping[1], a=z2, b=z2)
    asm.mul("AB", dst=ping[0], a=ping[1], b=ping[1])
    asm.mul("AB", dst=z9, a=ping[0], b=z)
    asm.mul("AB", dst=z11, a=z9, b=z2)
    asm.mul("AB", dst=ping[0], a=z11, b=z11)
    asm.mul("AB", dst=z5, a=ping[0], b=z9)
    for result, source, count, factor in ((z10, z5, 5, z5), (z20, z10, 10, z10),
                                          (ping[0], z20, 20, z20), (z50, ping[0], 10, z10),
                                          (z100, z50, 50, z50), (ping[0], z100, 100, z100),
                                          (ping[0], ping[0], 50, z50), (out, ping[0], 5, z11)):
        value = squarings(asm, source, count, ping)
        asm.mul("AB", dst=ping[1] if result == ping[0] else result, a=value, b=factor)
        if result == ping[0]:
            asm.as_("COPY", dst=ping[0], a=ping[1])


def build(asm):
    r = asm.reg
    for name in ("p", "p_ninv", "one", "zero", "r2", "a24", "two_a", "u"):
        r(name)
    blind_m = r("blind_m", 2)
    scalar = r("scalar", 2)
    for name in ("x0", "z0", "x1", "z1", "a0", "b0", "a1", "b1", "ab", "bb", "aa", "bq", "e",
                 "w", "xd", "zd", "da", "cb", "sp", "sm", "xa", "sq", "za"):
        r(name)

    # MODULUS AND CONSTANTS
    asm.as_("LDC", dst="p", imm=CONSTS["C_X25519_P"])
    asm.as_("LDC", dst="p_ninv", imm=CONSTS["C_X25519_P_NINV"], words=1)
    asm.mul("LDMOD", a="p", b="p_ninv", mod=MOD_P)
    asm.as_("LDC", dst="one", imm=CONSTS["C_ONE"])
    asm.as_("LDZ", dst="zero")
    asm.as_("LDC", dst="r2", imm=CONSTS["C_X25519_P_R2"])
    asm.as_("LDC", dst="a24", imm=CONSTS["C_X25519_A24"])
    asm.as_("LDC", dst="two_a", imm=CONSTS["C_X25519_2A"])
    asm.as_("LDC", dst=blind_m, imm=CONSTS["C_X25519_BLIND_M"], words=BLIND_W)

    # BLINDED SCALAR
    # k is copied under zeros to the blinding width, so no staged word above it is read
    asm.as_("LDZ", dst=scalar, words=BLIND_W)
    asm.as_("COPY", dst=scalar, a=EC_KEY_BASE, words=W - 1)
    asm.ctl("SYNC")
    asm.sc("BLIND", k=scalar, r=EC_ENT_BASE, m=blind_m, words=BLIND_W)

    # LADDER START, R_0 at infinity and R_1 = u
    # The product with R^2 takes u mod p, so u of p and above needs no step of its own.
    asm.mul("AB", dst="u", a=EC_IN_BASE, b="r2")
    asm.as_("LDC", dst="x0", imm=CONSTS["C_X25519_P_R"])
    asm.as_("LDZ", dst="z0")
    asm.as_("COPY", dst="x1", a="u")
    asm.as_("LDC", dst="z1", imm=CONSTS["C_X25519_P_R"])

    # LADDER, bits 572 down to 0
    asm.ctl("SETC", counter=0, imm=LADDER_BITS)
    asm.label("ladder")
    asm.begin_block()
    ladder_step(asm)
    asm.end_block()
    asm.ctl("LOOP", "ladder", counter=0)

    # The fault test corrupts the pair here, once every write of it has landed
    asm.ctl("SYNC")
    asm.label("ladder_check")

    # LADDER RELATION
    # R_1 - R_0 = u holds when x(R_1) is a root of
    #   (X0 - u Z0)^2 X^2 - 2 ((u X0 + Z0)(X0 + u Z0) + 2 A u X0 Z0) X Z + (u X0 - Z0)^2 Z^2.
    # The form is multiplied by X0 Z0, so a zero result (low-order u) is reported
    # as such and never as a fault. Every non-zero result passes the full test.
    t = asm.regs
    c = [t[name] for name in ("a0", "b0", "a1", "b1", "ab", "bb", "aa", "bq", "e", "w", "xd",
                              "zd", "da", "cb", "sp", "sm")]
    x0, z0, x1, z1 = t["x0"], t["z0"], t["x1"], t["z1"]
    asm.begin_block()
    asm.mul("AB", dst=c[0], a="u", b=z0)  # u Z0
    asm.mul("AB", dst=c[1], a="u", b=x0)  # u X0
    asm.mul("AB", dst=c[2], a=x0, b=z0)  # X0 Z0
    asm.mul("AB", dst=c[3], a=x1, b=x1)
    asm.mul("AB", dst=c[4], a=z1, b=z1)
    asm.mul("AB", dst=c[5], a=x1, b=z1)
    asm.as_("SUB", dst=c[6], a=x0, b=c[0])
    asm.as_("ADD", dst=c[7], a=x0, b=c[0])
    asm.as_("ADD", dst=c[8], a=c[1], b=z0)
    asm.as_("SUB", dst=c[9], a=c[1], b=z0)
    asm.mul("AB", dst=c[10], a="two_a", b=c[2])
    asm.mul("AB", dst=c[6], a=c[6], b=c[6])
    asm.mul("AB", dst=c[9], a=c[9], b=c[9])
    asm.mul("AB", dst=c[10], a=c[10], b="u")
    asm.mul("ABPC", dst=c[8], a=c[8], b=c[7], c=c[10])
    asm.mul("AB", dst=c[6], a=c[6], b=c[3])
    asm.mul("AB", dst=c[9], a=c[9], b=c[4])
    asm.mul("AB", dst=c[8], a=c[8], b=c[5])
    asm.as_("DBL", dst=c[8], a=c[8])
    asm.as_("ADD", dst=c[6], a=c[6], b=c[9])
    asm.as_("SUB", dst=c[6], a=c[6], b=c[8])
    asm.mul("AB", dst=c[6], a=c[6], b=c[2])
    asm.as_("CANON", dst=c[6], a=c[6], mod=MOD_P)
    asm.end_block()
    asm.as_("CMP", a="zero", b=c[6])
    asm.ctl("FAULT_IF", imm=1)

    # INVERSION AND RESULT
    asm.label("inversion")
    zinv = r("zinv")
    invert(asm, zinv, z0)
    result = c[12]
    asm.mul("AB", dst=result, a=x0, b=zinv)
    asm.mul("AB", dst=result, a=result, b="one")
    asm.as_("CANON", dst=result, a=result, mod=MOD_P)
    asm.as_("CMP", a=result, b="one")
    asm.ctl("ZERO_IF", imm=1)

    # RESULT, zeros when a check failed
    asm.ctl("SYNC")
    asm.as_("COPY", dst=EC_OUT_BASE, a=result, b="zero", guard=1)
    asm.ctl("END")
