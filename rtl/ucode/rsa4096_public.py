"""RSA-4096 public operation m^e mod N."""

import rsa_common

PROGRAM = ("RSA_PUBLIC", "RSA4096")
LENGTH = 67600
FIRST_SLOT = 0


def build(asm):
    rsa_common.public_program(asm, 4096)
