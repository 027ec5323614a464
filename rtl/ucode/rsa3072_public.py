"""RSA-3072 public operation m^e mod N."""

import rsa_common

PROGRAM = ("RSA_PUBLIC", "RSA3072")
LENGTH = 38800
FIRST_SLOT = 0


def build(asm):
    rsa_common.public_program(asm, 3072)
