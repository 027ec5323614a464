"""ECDSA signature and key generation on P-256, which share the fixed-base multiplication.

Inputs are staged by the EC context map: e at EC_IN_BASE, d at EC_KEY_BASE and
the entropy words w0..w5 at EC_ENT_BASE. Field values are kept in Montgomery
form modulo p in cache entry 0, scalars modulo n in entry 1.
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import gen_curve_pkg as curve  # noqa: E402
from ec_common import (EC_ENT_BASE, EC_FIELD_STRIDE, EC_IN_BASE, EC_KEY_BASE,  # noqa: E402
                       EC_OUT_BASE, MOD_N, MOD_P, Stream, emit, interleave, power)
from p256_comb import (CONSTS, PACKED, PARTS, STRIDE, comb_mult,  # noqa: E402
                       comb_registers)
# The proof program of the constant-time check takes its point formulas from here
from ec_common import point_add, point_dbl  # noqa: E402,F401

# Cycles from start to done, the work is padded to this
PROGRAMS = [("ECDSA_SIGN", "P256", 50000, None), ("EC_KEYGEN", "P256", 44000, "keygen")]
FIRST_SLOT = 24

FOLD_W = 5


def build(asm):
    r = asm.reg
    p = curve.P256_P
    n = curve.P256_N
    ent = EC_ENT_BASE

    # REGISTERS
    # The nonce arithmetic is done in the first table's space before the tables exist.
    for name in ("one", "zero", "p", "p_ninv", "n", "n_ninv", "m_one", "b", "r2n", "k"):
        r(name)
    r("blind_pad", 2)
    entry_words = 3 * PACKED
    table_slots = -(-8 * entry_words // STRIDE)
    tables = [r(f"table_{i}", table_slots) for i in range(PARTS)]
    scratch = iter(range(tables[0], tables[0] + table_slots * STRIDE, STRIDE))
    for name in ("fold_m", "fold_ninv", "fold_dr", "n_m1", "seed_lo", "seed_hi_pad", "seed_hi",
                 "fold", "t1_lo", "t1_hi_pad", "t1_hi"):
        asm.at(name, next(scratch))

    # CONSTANTS AND NONCE MODULI
    asm.as_("LDC", dst=r("fold_m"), imm=CONSTS["C_FOLD_M"], words=FOLD_W)
    asm.as_("LDC", dst=r("fold_ninv"), imm=CONSTS["C_FOLD_NINV"], words=1)
    asm.as_("LDC", dst=r("fold_dr"), imm=CONSTS["C_P256_FOLD_DR"], words=FOLD_W)
    asm.as_("LDC", dst=r("n_m1"), imm=CONSTS["C_P256_N_M1"])
    asm.as_("LDC", dst=r("one"), imm=CONSTS["C_ONE"])
    asm.as_("LDZ", dst=r("zero"))
    asm.mul("LDMOD", a="fold_m", b="fold_ninv", mod=MOD_P, words=FOLD_W)
    asm.mul("LDMOD", a="n_m1", b="fold_ninv", mod=MOD_N)
    asm.ctl("SYNC")

    # NONCE SEED SPLIT
    # The seed words are copied out with an all-zero word above them because the
    # staged words run on into the next entropy word.
    wlo = r("seed_lo")
    whi = r("seed_hi")
    asm.as_("LDZ", dst=wlo, words=FOLD_W)
    asm.as_("LDZ", dst=whi, words=FOLD_W)
    asm.as_("COPY", dst=wlo, a=ent, words=3)
    asm.as_("COPY", dst=whi - 1, a=ent + 3, words=1)
    blind = r("blind_pad") + STRIDE
    asm.as_("LDZ", dst=blind)
    asm.as_("COPY", dst=blind - 1, a=ent + 4, words=1)

    # k - 1 = seed mod (n - 1). The seed is folded twice with 2^256 = 2^256 - (n - 1)
    # modulo n - 1, using exact products below 2^320, and two conditional subtractions
    # of n - 1 finish it. n - 1 is even, so it only serves as the subtrahend of CANON.
    fold = r("fold")
    t1 = r("t1_lo")
    t1hi = r("t1_hi")
    asm.mul("AB", dst=fold, a=whi, b="fold_dr", mod=MOD_P, words=FOLD_W)
    asm.as_("CANON", dst=fold, a=fold, mod=MOD_P, words=FOLD_W)
    asm.as_("ADD", dst=fold, a=wlo, b=fold, mod=MOD_P, words=FOLD_W)
    asm.as_("LDZ", dst=t1, words=FOLD_W)
    asm.as_("LDZ", dst=t1hi, words=FOLD_W)
    asm.as_("COPY", dst=t1, a=fold, words=3)
    asm.as_("COPY", dst=t1hi - 1, a=fold + 3, words=1)
    asm.mul("AB", dst=fold, a=t1hi, b="fold_dr", mod=MOD_P, words=FOLD_W)
    asm.as_("CANON", dst=fold, a=fold, mod=MOD_P, words=FOLD_W)
    asm.as_("ADD", dst=fold, a=t1, b=fold, mod=MOD_P, words=FOLD_W)
    asm.as_("CANON", dst=fold, a=fold, mod=MOD_N)
    asm.as_("CANON", dst=fold, a=fold, mod=MOD_N)

    # CURVE MODULI
    asm.ctl("SYNC")
    asm.as_("LDC", dst=r("p"), imm=CONSTS["C_P256_P"])
    asm.as_("LDC", dst=r("p_ninv"), imm=CONSTS["C_P256_P_NINV"], words=1)
    asm.as_("LDC", dst=r("n"), imm=CONSTS["C_P256_N"])
    asm.as_("LDC", dst=r("n_ninv"), imm=CONSTS["C_P256_N_NINV"], words=1)
    asm.mul("LDMOD", a="p", b="p_ninv", mod=MOD_P)
    asm.mul("LDMOD", a="n", b="n_ninv", mod=MOD_N)
    asm.ctl("SYNC")
    asm.as_("LDC", dst=r("m_one"), imm=CONSTS["C_P256_P_R"])
    asm.as_("LDC", dst=r("b"), imm=CONSTS["C_P256_B"])
    asm.as_("LDC", dst=r("r2n"), imm=CONSTS["C_P256_N_R2"])

    # NONCE AND BLINDED SCALAR
    k = r("k")
    asm.as_("ADD", dst=k, a=fold, b="one", mod=MOD_N)
    asm.as_("ADD", dst=blind, a=blind, b="one", mod=MOD_N)
    asm.sc("BLIND", k=k, r=ent + 5, m="n")

    acc, pair, sels, c = comb_registers(asm)
    asm.ctl("CALL", "comb")
    x, y, z = acc
    bconst = asm.regs["b"]

    # INVERSES BY FERMAT, Z^(p-2) mod p beside (k b)^(n-2) mod n
    asm.label("inverses")
    zinv, kinv, kmont = pair
    bmont = sels[0][0]
    asm.mul("AB", dst=kmont, a=k, b="r2n", mod=MOD_N)
    asm.mul("AB", dst=bmont, a=blind, b="r2n", mod=MOD_N)
    asm.mul("AB", dst=kmont, a=kmont, b=bmont, mod=MOD_N)
    powers_z = [tables[0] + i * STRIDE for i in range(8)]
    powers_k = [tables[0] + (8 + i) * STRIDE for i in range(7)] + [tables[1] + 4 * STRIDE]
    ping_z = [tables[1] + 0 * STRIDE, tables[1] + 1 * STRIDE]
    ping_k = [tables[1] + 2 * STRIDE, tables[1] + 3 * STRIDE]
    sz = Stream()
    power(sz, zinv, z, p - 2, powers_z, ping_z, MOD_P)
    sk = Stream()
    power(sk, kinv, kmont, n - 2, powers_k, ping_k, MOD_N)
    asm.begin_block()
    emit(asm, interleave(sz, sk))
    asm.end_block()
    asm.mul("AB", dst=kinv, a=kinv, b=bmont, mod=MOD_N)

    # SIGNATURE
    asm.label("signature")
    xa = c[3]
    rr = c[4]
    ss = c[5]
    asm.mul("AB", dst=xa, a=x, b=zinv, mod=MOD_P)
    asm.mul("AB", dst=xa, a=xa, b="one", mod=MOD_P)
    asm.as_("CANON", dst=xa, a=xa, mod=MOD_P)
    asm.as_("CANON", dst=rr, a=xa, mod=MOD_N)
    asm.as_("CMP", a=rr, b="one")
    asm.ctl("ZERO_IF", imm=1)
    dmont = c[0]
    asm.mul("AB", dst=dmont, a=EC_KEY_BASE, b="r2n", mod=MOD_N)
    asm.mul("ABPC", dst=ss, a=rr, b=dmont, c=EC_IN_BASE, mod=MOD_N)
    asm.mul("AB", dst=ss, a=kinv, b=ss, mod=MOD_N)
    asm.as_("CANON", dst=ss, a=ss, mod=MOD_N)
    asm.as_("CMP", a=ss, b="one")
    asm.ctl("ZERO_IF", imm=1)

    # RESULTS, zeros when a check failed
    asm.ctl("SYNC")
    asm.as_("COPY", dst=EC_OUT_BASE, a=rr, b="zero", guard=1)
    asm.as_("COPY", dst=EC_OUT_BASE + EC_FIELD_STRIDE, a=ss, b="zero", guard=1)
    asm.ctl("END")

    # KEY GENERATION, Q = d G
    # d is blinded with the entropy word w0 as d + w0 n.
    asm.label("keygen")
    load_moduli(asm)
    asm.sc("BLIND", k=EC_KEY_BASE, r=EC_ENT_BASE, m="n")
    asm.ctl("CALL", "comb")
    zinv = pair[0]
    powers = [tables[0] + i * STRIDE for i in range(8)]
    ping = [tables[1], tables[1] + STRIDE]
    s = Stream()
    power(s, zinv, z, p - 2, powers, ping, MOD_P)
    asm.begin_block()
    emit(asm, s.ops)
    asm.end_block()
    xa, ya = c[3], c[4]
    asm.mul("AB", dst=xa, a=x, b=zinv, mod=MOD_P)
    asm.mul("AB", dst=ya, a=y, b=zinv, mod=MOD_P)
    asm.mul("AB", dst=xa, a=xa, b="one", mod=MOD_P)
    asm.mul("AB", dst=ya, a=ya, b="one", mod=MOD_P)
    asm.as_("CANON", dst=xa, a=xa, mod=MOD_P)
    asm.as_("CANON", dst=ya, a=ya, mod=MOD_P)
    asm.ctl("SYNC")
    asm.as_("COPY", dst=EC_OUT_BASE, a=xa, b="zero", guard=1)
    asm.as_("COPY", dst=EC_OUT_BASE + EC_FIELD_STRIDE, a=ya, b="zero", guard=1)
    asm.ctl("END")

    # FIXED-BASE MULTIPLICATION, a subroutine of both programs
    asm.label("comb")
    comb_mult(asm, tables, entry_words)
    asm.ctl("RET")


def load_moduli(asm):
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
