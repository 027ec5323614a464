"""ECDSA sign, verify, key generation and ECDH on P-384."""

import ec_generic

# Cycles from start to done, the work is padded to this
PROGRAMS = [
    ("ECDSA_SIGN", "P384", 260000, "sign"),
    ("ECDSA_VERIFY", "P384", 200000, "verify"),
    ("EC_KEYGEN", "P384", 190000, "keygen"),
    ("ECDH", "P384", 190000, "ecdh"),
]
FIRST_SLOT = 24


def build(asm):
    ec_generic.build(asm, ec_generic.P384)
