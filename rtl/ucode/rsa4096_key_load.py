"""KEY_LOAD of an RSA-4096 CRT key: Montgomery constants and the key checks."""

import rsa_common

PROGRAM = ("KEY_LOAD", "RSA4096")
LENGTH = 24500
FIRST_SLOT = 0


def build(asm):
    rsa_common.key_load(asm, 4096)
