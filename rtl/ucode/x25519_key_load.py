"""KEY_LOAD of an X25519 key: the slot keeps k as loaded, so the program only ends."""

PROGRAM = ("KEY_LOAD", "X25519")
LENGTH = 16
FIRST_SLOT = 24


def build(asm):
    asm.ctl("END")
