#!/usr/bin/env python3
"""Generate rtl/pkg/msl_curve_pkg.sv, the constant table read by AS_LDC."""

import argparse

# P-256 domain parameters, typed in from NIST SP 800-186, "Recommendations for
# Discrete Logarithm-based Cryptography: Elliptic Curve Domain Parameters",
# section 3.2.1 (Weierstrass curves), curve P-256. FIPS 186-5 refers to the same values.
P256_P = 0xFFFFFFFF00000001000000000000000000000000FFFFFFFFFFFFFFFFFFFFFFFF
P256_N = 0xFFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551
P256_B = 0x5AC635D8AA3A93E7B3EBBD55769886BC651D06B0CC53B0F63BCE3C3E27D2604B
P256_GX = 0x6B17D1F2E12C4247F8BCE6E563A440F277037D812DEB33A0F4A13945D898C296
P256_GY = 0x4FE342E2FE1A7F9B8EE7EB4A7C0F9E162BCE33576B315ECECBB6406837BF51F5

# P-384 and P-521 domain parameters, from the same document, section 3.2.1.
# Both curves have a = p - 3 and cofactor 1.
P384_P = (1 << 384) - (1 << 128) - (1 << 96) + (1 << 32) - 1
P384_N = int("ffffffffffffffffffffffffffffffffffffffffffffffffc7634d81f4372ddf"
             "581a0db248b0a77aecec196accc52973", 16)
P384_B = int("b3312fa7e23ee7e4988e056be3f82d19181d9c6efe8141120314088f5013875a"
             "c656398d8a2ed19d2a85c8edd3ec2aef", 16)
P384_GX = int("aa87ca22be8b05378eb1c71ef320ad746e1d3b628ba79b9859f741e082542a38"
              "5502f25dbf55296c3a545e3872760ab7", 16)
P384_GY = int("3617de4a96262c6f5d9e98bf9292dc29f8f41dbd289a147ce9da3113b5f0b8c0"
              "0a60b1ce1d7e819d7a431d7c90ea0e5f", 16)

P521_P = (1 << 521) - 1
P521_N = int("1fffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffff"
             "a51868783bf2f966b7fcc0148f709a5d03bb5c9b8899c47aebb6fb71e91386409", 16)
P521_B = int("051953eb9618e1c9a1f929a21a0b68540eea2da725b99b315f3b8b489918ef109"
             "e156193951ec7e937b1652c0bd3bb1bf073573df883d2c34f1ef451fd46b503f00", 16)
P521_GX = int("0c6858e06b70404e9cd9e3ecb662395b4429c648139053fb521f828af606b4d3d"
              "baa14b5e77efe75928fe1dc127a2ffa8de3348b3c1856a429bf97e7e31c2e5bd66", 16)
P521_GY = int("11839296a789a3bc0045c8a5fb42c7d1bd998f54449579b446817afbd17273e66"
              "2c97ee72995ef42640c550b9013fad0761353c7086a272c24088be94769fd16650", 16)

# Curve25519, RFC 7748 section 4.1: p = 2^255 - 19, A = 486662, base point u = 9 and
# the order l of its prime subgroup (the curve's order is 8l). The twist has order
# 2(p + 1) - 8l = 4l', l' prime, so 8 l l' is a multiple of the order of every point of
# the curve and of its twist.
X25519_P = (1 << 255) - 19
X25519_A = 486662
X25519_U = 9
X25519_L = (1 << 252) + 27742317777372353535851937790883648493
X25519_LT = (2 * (X25519_P + 1) - 8 * X25519_L) // 4

WORD_BITS = 64
CONST_BITS = 640
P256_WORDS = 4
# The blinded scalar is cut into parts at these bit positions, each part taken
# against its own base 2^shift G
SPLIT_SHIFTS = (108, 216)
FOLD_WORDS = 5  # width of the exact-integer domain used to reduce the nonce seed


def mont_r(words):
    return 1 << (WORD_BITS * words + 2)


def word_ninv(modulus):
    return (-pow(modulus, -1, 1 << WORD_BITS)) % (1 << WORD_BITS)


def affine_add(p, a, pt1, pt2):
    if pt1 is None:
        return pt2
    if pt2 is None:
        return pt1
    (x1, y1), (x2, y2) = pt1, pt2
    if x1 == x2 and (y1 + y2) % p == 0:
        return None
    if pt1 == pt2:
        lam = (3 * x1 * x1 + a) * pow(2 * y1, -1, p) % p
    else:
        lam = (y2 - y1) * pow(x2 - x1, -1, p) % p
    x3 = (lam * lam - x1 - x2) % p
    return x3, (lam * (x1 - x3) - y1) % p


def affine_mul(p, a, k, pt):
    acc = None
    for bit in bin(k)[2:]:
        acc = affine_add(p, a, acc, acc)
        if bit == "1":
            acc = affine_add(p, a, acc, pt)
    return acc


def p256_constants():
    p, n = P256_P, P256_N
    r = mont_r(P256_WORDS)
    base = (P256_GX, P256_GY)
    bases = [affine_mul(p, p - 3, 1 << shift, base) for shift in SPLIT_SHIFTS]
    fold_mod = (1 << (WORD_BITS * FOLD_WORDS)) - 1
    fold_r = mont_r(FOLD_WORDS)
    delta = (1 << (WORD_BITS * P256_WORDS)) - (n - 1)
    constants = [
        ("C_ONE", 1, "one"),
        ("C_P256_P", p, "field prime p"),
        ("C_P256_P_NINV", word_ninv(p), "-p^-1 mod 2^64"),
        ("C_P256_P_R", r % p, "R mod p, Montgomery one"),
        ("C_P256_P_R2", r * r % p, "R^2 mod p"),
        ("C_P256_B", P256_B * r % p, "b, Montgomery form"),
        ("C_P256_GX", P256_GX * r % p, "G, Montgomery form"),
        ("C_P256_GY", P256_GY * r % p, ""),
    ]
    for shift, (bx, by) in zip(SPLIT_SHIFTS, bases):
        constants += [
            (f"C_P256_G{shift}X", bx * r % p, f"2^{shift} G, Montgomery form"),
            (f"C_P256_G{shift}Y", by * r % p, ""),
        ]
    constants += [
        ("C_P256_N", n, "group order n"),
        ("C_P256_N_NINV", word_ninv(n), "-n^-1 mod 2^64"),
        ("C_P256_N_R2", r * r % n, "R^2 mod n"),
        ("C_P256_N_M1", n - 1, "n - 1, modulus of the nonce reduction"),
        ("C_FOLD_M", fold_mod, "2^320 - 1, exact 320-bit products"),
        ("C_FOLD_NINV", word_ninv(fold_mod), ""),
        ("C_P256_FOLD_DR", delta * fold_r % fold_mod, "(2^256 - (n - 1)) R mod (2^320 - 1)"),
    ]
    return constants


def p384_constants():
    return [
        ("C_P384_P", P384_P, "field prime p"),
        ("C_P384_N", P384_N, "group order n"),
    ]


def p521_constants():
    return [
        ("C_P521_P", P521_P, "field prime p"),
        ("C_P521_N", P521_N, "group order n"),
    ]


def x25519_constants():
    p = X25519_P
    r = mont_r(P256_WORDS)
    a24 = (X25519_A - 2) // 4
    return [
        ("C_X25519_P", p, "field prime 2^255 - 19"),
        ("C_X25519_P_NINV", word_ninv(p), "-p^-1 mod 2^64"),
        ("C_X25519_P_R", r % p, "R mod p, Montgomery one"),
        ("C_X25519_P_R2", r * r % p, "R^2 mod p"),
        ("C_X25519_A24", a24 * r % p, "(A - 2) / 4, Montgomery form"),
        ("C_X25519_2A", 2 * X25519_A * r % p, "2A, Montgomery form"),
        ("C_X25519_BLIND_M", 8 * X25519_L * X25519_LT, "8 l l', the blinding multiple"),
    ]


def probable_prime(value):
    return all(pow(witness, value - 1, value) == 1 for witness in (2, 3, 5, 7, 11, 13, 17, 19))


def check_domains():
    """Catch a slip in the typed-in values: G on the curve, n G at infinity, primes prime."""
    for p, n, b, gx, gy in ((P256_P, P256_N, P256_B, P256_GX, P256_GY),
                            (P384_P, P384_N, P384_B, P384_GX, P384_GY),
                            (P521_P, P521_N, P521_B, P521_GX, P521_GY)):
        assert probable_prime(p) and probable_prime(n)
        assert (gy * gy - (gx * gx * gx - 3 * gx + b)) % p == 0
        assert affine_mul(p, p - 3, n, (gx, gy)) is None
    assert probable_prime(X25519_P) and probable_prime(X25519_L) and probable_prime(X25519_LT)
    assert 2 * (X25519_P + 1) - 8 * X25519_L == 4 * X25519_LT


def emit(constants):
    index_bits = max(1, (len(constants) - 1).bit_length())
    lines = [
        "// Generated by scripts/gen_curve_pkg.py, do not edit",
        "package msl_curve_pkg;",
        "",
        f"  localparam int unsigned CONST_BITS = {CONST_BITS};",
        f"  localparam int unsigned NUM_CONSTS = {len(constants)};",
        f"  localparam int unsigned CONST_INDEX_BITS = {index_bits};",
        "",
        "  // CONSTANT INDICES",
    ]
    width = max(len(name) for name, _, _ in constants)
    for index, (name, _, note) in enumerate(constants):
        tail = f"  // {note}" if note else ""
        lines.append(f"  localparam int unsigned {name.ljust(width)} = {index};{tail}")
    lines += ["", "  // CONSTANT TABLE, least significant word in bits 63:0",
              f"  localparam logic [CONST_BITS-1:0] CONST_ROM[NUM_CONSTS] = '{{"]
    for index, (name, value, _) in enumerate(constants):
        assert 0 <= value < (1 << CONST_BITS)
        sep = "," if index + 1 < len(constants) else ""
        lines.append(f"      {CONST_BITS}'h{value:0{CONST_BITS // 4}x}{sep}  // {name}")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/pkg/msl_curve_pkg.sv")
    args = parser.parse_args()
    check_domains()
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(emit(p256_constants() + p384_constants() + p521_constants() +
                          x25519_constants()))


if __name__ == "__main__":
    main()
