"""KEY_LOAD of an RSA-3072 CRT key: Montgomery constants and the key checks."""

import rsa_common

PROGRAM = ("KEY_LOAD", "RSA3072")
LENGTH = 15000
FIRST_SLOT = 0


def build(asm):
    rsa_common.key_load(asm, 3072)
