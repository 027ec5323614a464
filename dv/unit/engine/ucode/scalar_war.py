"""A scalar word result written to a register that a product still reads."""

from common import IN, OUT, load_p256

PROGRAM = ("RSA_CRT_SIGN", "RSA2048")
LENGTH = 320
FIRST_SLOT = 24


def build(asm):
    r = asm.reg
    load_p256(asm)
    a, b, c = IN[0], IN[1], IN[2]

    # The sum reads C only after its product, here after two forwarded products, which is
    # later than the word operation below would write without the scoreboard.
    asm.mul("AB", dst=r("t"), a=a, b=b)
    asm.mul("AB", dst=r("u"), a="t", b="t")
    asm.mul("ABPC", dst=r("v"), a="u", b="u", c=c)
    asm.sc("NINV", k=IN[3], m=c)

    # A second word operation on a register an add/subtract command reads
    asm.as_("ADD", dst=r("w"), a=IN[4], b=IN[5])
    asm.sc("LOWMUL", k=IN[6], r=IN[7], m=IN[5] + 2)

    asm.as_("COPY", dst=OUT[0], a="v")
    asm.as_("COPY", dst=OUT[1], a=c)
    asm.as_("COPY", dst=OUT[2], a="w")
    asm.as_("COPY", dst=OUT[3], a=IN[5])
    asm.ctl("END")
