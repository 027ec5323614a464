"""RSA-2048 public operation m^e mod N."""

import rsa_common

PROGRAM = ("RSA_PUBLIC", "RSA2048")
LENGTH = 18800
FIRST_SLOT = 0


def build(asm):
    rsa_common.public_program(asm, 2048)
