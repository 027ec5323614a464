"""KEY_LOAD of P-384 and P-521 keys: as at P-256 the scalar is range checked while it is staged, so both programs only end."""

PROGRAMS = [("KEY_LOAD", "P384", 16, None), ("KEY_LOAD", "P521", 16, None)]
FIRST_SLOT = 24


def build(asm):
    asm.ctl("END")
