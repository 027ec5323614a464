"""Pieces shared by the elliptic-curve programs: command streams, point formulas, inversion."""

EC_IN_BASE = 0
EC_KEY_BASE = 128
EC_ENT_BASE = 144
EC_OUT_BASE = 160
EC_FIELD_STRIDE = 16

MOD_P = 0
MOD_N = 1
SLOT = 8  # words of a register slot


class Stream:
    """A straight-line list of unit commands, emitted later in some interleaved order."""

    def __init__(self, words=4):
        self.ops = []
        self.words = words

    def mul(self, dst, a, b, mod=MOD_P, op="AB", c=0, words=None):
        self.ops.append(("mul", dict(op=op, dst=dst, a=a, b=b, c=c, mod=mod,
                                     words=words or self.words)))

    def add(self, dst, a, b, mod=MOD_P):
        self.ops.append(("as", dict(op="ADD", dst=dst, a=a, b=b, mod=mod, words=self.words)))

    def sub(self, dst, a, b, mod=MOD_P):
        self.ops.append(("as", dict(op="SUB", dst=dst, a=a, b=b, mod=mod, words=self.words)))

    def dbl(self, dst, a, mod=MOD_P):
        self.ops.append(("as", dict(op="DBL", dst=dst, a=a, mod=mod, words=self.words)))

    def raw(self, kind, **args):
        if kind != "sc":
            args.setdefault("words", self.words)
        self.ops.append((kind, args))


def emit(asm, ops):
    for kind, args in ops:
        if kind == "mul":
            asm.mul(**args)
        elif kind == "as":
            asm.as_(**args)
        elif kind == "sc":
            asm.sc(**args)
        else:
            raise ValueError(kind)


def interleave(*streams, weights=None):
    """Merge streams round robin, taking weights[i] commands from stream i per turn."""
    weights = weights or [1] * len(streams)
    queues = [list(s.ops) for s in streams]
    merged = []
    while any(queues):
        for queue, weight in zip(queues, weights):
            merged += queue[:weight]
            del queue[:weight]
    return merged


def coords(base, stride=SLOT):
    return base, base + stride, base + 2 * stride


def packed(base, words=4):
    """Coordinates of a table entry or scan result, words + 1 apart."""
    return coords(base, words + 1)


# POINT FORMULAS
# Complete formulas for a = -3 in homogeneous projective coordinates:
# J. Renes, C. Costello, L. Batina, "Complete addition formulas for prime order
# elliptic curves", EUROCRYPT 2016, algorithms 4 (addition) and 6 (doubling).

def point_add(s, out, p1, p2, t, bconst):
    x1, y1, z1 = p1
    x2, y2, z2 = p2
    x3, y3, z3 = out
    t0, t1, t2, sa, sb, sc, sd, se, sf, m3, m4, m5, k3, k4, k5, k6 = t[:16]
    s.mul(t0, x1, x2)
    s.mul(t1, y1, y2)
    s.mul(t2, z1, z2)
    s.add(sa, x1, y1)
    s.add(sb, x2, y2)
    s.add(sc, y1, z1)
    s.add(sd, y2, z2)
    s.add(se, x1, z1)
    s.add(sf, x2, z2)
    s.mul(m3, sa, sb)
    s.mul(m4, sc, sd)
    s.mul(m5, se, sf)
    s.add(sa, t0, t1)
    s.sub(m3, m3, sa)  # t3
    s.add(sb, t1, t2)
    s.sub(m4, m4, sb)  # t4
    s.add(sc, t0, t2)
    s.sub(m5, m5, sc)  # Y3 before the b terms
    s.mul(k3, bconst, t2)
    s.sub(k4, m5, k3)
    s.dbl(k5, k4)
    s.add(k4, k4, k5)  # X3 = 3 (Y3 - b Z1 Z2)
    s.sub(sd, t1, k4)  # Z3
    s.add(se, t1, k4)  # X3
    s.mul(k6, bconst, m5)
    s.dbl(sf, t2)
    s.add(sf, sf, t2)  # 3 t2
    s.sub(k6, k6, sf)
    s.sub(k6, k6, t0)
    s.dbl(k5, k6)
    s.add(k6, k6, k5)  # Y3
    s.dbl(k3, t0)
    s.add(k3, k3, t0)
    s.sub(k3, k3, sf)  # t0
    s.mul(sa, m4, k6)  # t1
    s.mul(sb, k3, k6)  # t2
    s.mul(sc, se, sd)
    s.mul(k5, m3, se)
    s.mul(t1, m4, sd)
    s.mul(t2, m3, k3)
    s.add(y3, sc, sb)
    s.sub(x3, k5, sa)
    s.add(z3, t1, t2)


def point_dbl(s, out, p1, t, bconst):
    x, y, z = p1
    x3, y3, z3 = out
    xx, yy, zz, xy, xz, yz, a, b, c, d, e, f, g, h = t[:14]
    s.mul(xx, x, x)
    s.mul(yy, y, y)
    s.mul(zz, z, z)
    s.mul(xy, x, y)
    s.mul(xz, x, z)
    s.mul(yz, y, z)
    s.dbl(xy, xy)
    s.dbl(xz, xz)
    s.dbl(yz, yz)
    s.mul(a, bconst, zz)
    s.sub(a, a, xz)
    s.dbl(b, a)
    s.add(a, b, a)
    s.sub(b, yy, a)  # X3 before the products
    s.add(a, yy, a)
    s.dbl(c, zz)
    s.add(c, zz, c)  # 3 Z^2
    s.mul(d, bconst, xz)
    s.sub(d, d, c)
    s.sub(d, d, xx)
    s.dbl(e, d)
    s.add(d, d, e)  # Z3 before the products
    s.dbl(f, xx)
    s.add(f, f, xx)
    s.sub(f, f, c)  # t0
    s.dbl(e, yz)  # 4 Y Z
    s.mul(g, f, d)
    s.mul(h, yz, d)
    s.mul(z3, e, yy)
    s.mul(y3, b, a)
    s.mul(x3, b, xy)
    s.add(y3, y3, g)
    s.sub(x3, x3, h)
    s.dbl(z3, z3)


# FERMAT INVERSION
def sliding_windows(exponent, width=4):
    """Left-to-right sliding windows of a public exponent: list of (squarings, odd digit)."""
    bits = bin(exponent)[2:]
    steps = []
    pos = 0
    pending = 0
    while pos < len(bits):
        if bits[pos] == "0":
            pending += 1
            pos += 1
            continue
        end = min(pos + width, len(bits))
        while bits[end - 1] == "0":
            end -= 1
        steps.append((pending + end - pos, int(bits[pos:end], 2)))
        pending = 0
        pos = end
    steps.append((pending, 0))
    return steps


def power(s, out, x, exponent, powers, ping, mod):
    """out = x^exponent in Montgomery form; powers holds 8 registers for x^1, x^3, ..., x^15."""
    s.raw("as", op="COPY", dst=powers[0], a=x, mod=mod)
    s.mul(ping[1], x, x, mod=mod)
    for index in range(1, 8):
        s.mul(powers[index], powers[index - 1], ping[1], mod=mod)
    steps = sliding_windows(exponent)
    first_squarings, first_digit = steps[0]
    assert first_squarings <= 4
    current = powers[first_digit // 2]
    flip = 0
    for squarings, digit in steps[1:]:
        for _ in range(squarings):
            s.mul(ping[flip], current, current, mod=mod)
            current = ping[flip]
            flip ^= 1
        if digit:
            s.mul(ping[flip], current, powers[digit // 2], mod=mod)
            current = ping[flip]
            flip ^= 1
    s.raw("as", op="COPY", dst=out, a=current, mod=mod)


def curve_check(asm, point, c, bconst, infinity_op, words=4):
    """Fault unless Y^2 Z = X^3 - 3 X Z^2 + b Z^3; infinity_op is applied when Z is zero.

    c names six temporaries; c[2] is left holding Z in canonical form.
    """
    x, y, z = point
    s = Stream(words)
    s.mul(c[0], y, y)
    s.mul(c[1], x, x)
    s.mul(c[2], z, z)
    s.mul(c[0], c[0], z)
    s.mul(c[1], c[1], x)
    s.mul(c[3], c[2], x)
    s.mul(c[4], c[2], z)
    s.dbl(c[5], c[3])
    s.add(c[3], c[5], c[3])
    s.mul(c[4], bconst, c[4])
    s.sub(c[1], c[1], c[3])
    s.add(c[1], c[1], c[4])
    s.raw("as", op="CANON", dst=c[0], a=c[0], mod=MOD_P)
    s.raw("as", op="CANON", dst=c[1], a=c[1], mod=MOD_P)
    s.raw("as", op="CANON", dst=c[2], a=z, mod=MOD_P)
    asm.begin_block()
    emit(asm, s.ops)
    asm.end_block()
    asm.as_("CMP", a=c[0], b=c[1], words=words)
    asm.ctl("FAULT_IF", imm=1)
    asm.as_("CMP", a=c[1], b=c[0], words=words)
    asm.ctl("FAULT_IF", imm=1)
    asm.as_("CMP", a=c[2], b="one", words=words)
    asm.ctl(infinity_op, imm=1)
