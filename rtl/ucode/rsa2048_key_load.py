"""KEY_LOAD of an RSA-2048 CRT key: Montgomery constants and the key checks."""

import rsa_common

PROGRAM = ("KEY_LOAD", "RSA2048")
LENGTH = 9200
FIRST_SLOT = 0


def build(asm):
    rsa_common.key_load(asm, 2048)
