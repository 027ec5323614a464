"""Compares issued while an earlier compare's flag is pending, each pair followed by a jump on its last flag."""

from common import IN, OUT

PROGRAM = ("ECDH", "P256")
LENGTH = 64
FIRST_SLOT = 24


def build(asm):
    # FIRST PAIR
    asm.as_("CMP", a=IN[0], b=IN[1])
    asm.as_("CMP", a=IN[2], b=IN[3])
    asm.ctl("JMP_IF", "first_taken", imm=1)
    asm.as_("COPY", dst=OUT[0], a=IN[4])
    asm.ctl("JMP", "second_pair")
    asm.label("first_taken")
    asm.as_("COPY", dst=OUT[0], a=IN[5])

    # SECOND PAIR, THE SAME SOURCES IN THE OTHER ORDER
    asm.label("second_pair")
    asm.as_("CMP", a=IN[1], b=IN[0])
    asm.as_("CMP", a=IN[3], b=IN[2])
    asm.ctl("JMP_IF", "second_taken", imm=0)
    asm.as_("COPY", dst=OUT[1], a=IN[6])
    asm.ctl("END")
    asm.label("second_taken")
    asm.as_("COPY", dst=OUT[1], a=IN[7])
    asm.ctl("END")
