"""RSA-4096 CRT signature with blinded exponents and the check s^e = m mod N."""

import rsa_common

PROGRAM = ("RSA_CRT_SIGN", "RSA4096")
LENGTH = 1577500
FIRST_SLOT = 0


def build(asm):
    rsa_common.crt_sign(asm, 4096, interleaved=False)
