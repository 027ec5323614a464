"""Fixed-base scalar multiplication on P-256 over split tables of G, shared by sign and key generation."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import gen_curve_pkg as curve  # noqa: E402
from ec_common import Stream, coords, curve_check, emit, interleave, point_add, point_dbl  # noqa: E402,E501

W = 4  # data words of a P-256 value
STRIDE = 8  # words between the coordinates of a working point
PACKED = W + 1  # words between the coordinates of a table entry or scan result
WINDOWS = 81  # Booth windows of the 320-bit blinded scalar
PARTS = len(curve.SPLIT_SHIFTS) + 1
SPAN = curve.SPLIT_SHIFTS[0] // 4  # windows per part, the top part may have one more

CONSTS = {name: index for index, (name, _, _) in enumerate(curve.p256_constants())}


def packed(base):
    return coords(base, PACKED)


def comb_registers(asm):
    """Registers of comb_mult, allocated ahead of its code; returns acc, pair, sels and c."""
    r = asm.reg
    for i in range(16):
        r(f"ta{i}")
    temps_b = [r(f"tb{i}") for i in range(16)]
    acc = coords(r("acc", 3))
    sels = [packed(r(f"sel_{i}", 2)) for i in range(PARTS)]
    pair = coords(r("pair", 3))
    return acc, pair, sels, temps_b[:6]


def comb_mult(asm, tables, entry_words, infinity_op="FAULT_IF"):
    """acc = the blinded scalar in the scalar unit times G, then its on-curve check.

    The check sets the status of infinity_op when Z is zero. Returns the accumulator,
    the table-sum point, the scan results and the check temporaries.
    """
    r = asm.reg
    # TABLES OF 1..8 TIMES EACH BASE
    # Entries are packed as the table scan reads them, 3 (s + 1) words apart.
    asm.label("tables")
    base_names = [("C_P256_GX", "C_P256_GY")] + [
        (f"C_P256_G{shift}X", f"C_P256_G{shift}Y") for shift in curve.SPLIT_SHIFTS]
    for table, (gx, gy) in zip(tables, base_names):
        x, y, z = packed(table)
        asm.as_("LDC", dst=x, imm=CONSTS[gx])
        asm.as_("LDC", dst=y, imm=CONSTS[gy])
        asm.as_("LDC", dst=z, imm=CONSTS["C_P256_P_R"])
    temps_a = [r(f"ta{i}") for i in range(16)]
    temps_b = [r(f"tb{i}") for i in range(16)]
    bconst = asm.regs["b"]

    def entry(table, multiple):
        return packed(table + (multiple - 1) * entry_words)

    # Two tables are built at a time, each with its own temporaries
    pools = (temps_a, temps_b)
    for first in range(0, PARTS, len(pools)):
        group = tables[first:first + len(pools)]
        streams = [Stream() for _ in group]
        for multiple, left, right in ((2, 1, 1), (3, 2, 1), (4, 2, 2), (5, 4, 1), (6, 3, 3),
                                      (7, 6, 1), (8, 4, 4)):
            for stream, table, temps in zip(streams, group, pools):
                if left == right:
                    point_dbl(stream, entry(table, multiple), entry(table, left), temps, bconst)
                else:
                    point_add(stream, entry(table, multiple), entry(table, left),
                              entry(table, right), temps, bconst)
        asm.begin_block()
        emit(asm, interleave(*streams))
        asm.end_block()

    # SCALAR MULTIPLICATION
    # acc = 16 acc + sum over parts i of T_i[d_{i SPAN + j}], j from the top down, the
    # table sum running beside the four doublings
    acc = coords(r("acc", 3))
    sels = [packed(r(f"sel_{i}", 2)) for i in range(PARTS)]
    pair = coords(r("pair", 3))
    scan_shape = 7 | (2 << 4) | (1 << 6)
    top_extra = WINDOWS - PARTS * SPAN  # windows the top part has beyond SPAN

    def table_sum(stream, window_of):
        """pair = sum of the table entries named by the digits at window_of(i)."""
        for index, table in enumerate(tables):
            window = window_of(index)
            stream.raw("sc", op="DIGIT", **window)
            stream.raw("as", op="SCAN", dst=sels[index][0], a=table, b="m_one", imm=scan_shape)
        point_add(stream, pair, sels[0], sels[1], temps_b, bconst)
        for index in range(2, PARTS):
            point_add(stream, pair, pair, sels[index], temps_b, bconst)

    asm.label("scalar_mult")
    if top_extra:
        asm.sc("DIGIT", imm=WINDOWS - 1)
        asm.as_("SCAN", dst=sels[-1][0], a=tables[-1], b="m_one", imm=scan_shape)
        for coord in range(3):
            asm.as_("COPY", dst=acc[coord], a=sels[-1][coord])
        loops = SPAN
    else:
        asm.begin_block()
        start = Stream()
        table_sum(start, lambda index: {"imm": index * SPAN + SPAN - 1})
        emit(asm, start.ops)
        asm.end_block()
        for coord in range(3):
            asm.as_("COPY", dst=acc[coord], a=pair[coord])
        loops = SPAN - 1
    asm.ctl("SETC", counter=0, imm=loops)
    asm.label("window")
    asm.begin_block()
    side = Stream()
    # window i SPAN + j with j = counter - 1, as imm + counter wraps in 10 bits
    table_sum(side, lambda index: {"imm": (index * SPAN - 1) % 1024, "index": 1,
                                   "counter": 0})
    main = Stream()
    for _ in range(4):
        point_dbl(main, acc, acc, temps_a, bconst)
    emit(asm, interleave(main, side, weights=[2, 1]))
    final = Stream()
    point_add(final, acc, acc, pair, temps_a, bconst)
    emit(asm, final.ops)
    asm.end_block()
    asm.ctl("LOOP", "window", counter=0)

    # The fault test corrupts the point here, once every write of it has landed
    asm.ctl("SYNC")
    asm.label("curve_check")

    c = temps_b[:6]
    curve_check(asm, acc, c, bconst, infinity_op)
    return acc, pair, sels, c
