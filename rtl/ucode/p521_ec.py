"""ECDSA sign, verify, key generation and ECDH on P-521."""

import ec_generic

# Cycles from start to done, the work is padded to this
PROGRAMS = [
    ("ECDSA_SIGN", "P521", 600000, "sign"),
    ("ECDSA_VERIFY", "P521", 900000, "verify"),
    ("EC_KEYGEN", "P521", 530000, "keygen"),
    ("ECDH", "P521", 530000, "ecdh"),
]
FIRST_SLOT = 24


def build(asm):
    ec_generic.build(asm, ec_generic.P521)
