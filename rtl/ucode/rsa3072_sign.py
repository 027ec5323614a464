"""RSA-3072 CRT signature with blinded exponents and the check s^e = m mod N."""

import rsa_common

PROGRAM = ("RSA_CRT_SIGN", "RSA3072")
LENGTH = 816500
FIRST_SLOT = 0


def build(asm):
    rsa_common.crt_sign(asm, 3072, interleaved=False)
