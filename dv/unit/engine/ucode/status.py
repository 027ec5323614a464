"""Refusals from compares, in the order of their status priority, and a guarded copy that writes zeros once any is set."""

from common import IN, OUT

PROGRAM = ("EC_KEYGEN", "P384")
LENGTH = 64
FIRST_SLOT = 24


def build(asm):
    r = asm.reg
    asm.as_("LDZ", dst=r("zero"))
    asm.as_("CMP", a=IN[0], b=IN[1])
    asm.ctl("INVALID_IF", imm=1)
    asm.as_("CMP", a=IN[2], b=IN[3])
    asm.ctl("REJECT_IF", imm=1)
    asm.as_("CMP", a=IN[4], b=IN[5])
    asm.ctl("ZERO_IF", imm=1)
    asm.as_("COPY", dst=OUT[0], a=IN[6], b="zero", guard=1)
    asm.ctl("END")
