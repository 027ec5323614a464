#!/usr/bin/env python3
"""Build the sequencer bench ROM and its cases with expected context images from the model."""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import gen_curve_pkg as curve  # noqa: E402
import ucode_asm  # noqa: E402
import ucode_model as model  # noqa: E402

SIGN = "rtl/ucode/p256_sign.py"
SOURCES = [SIGN, "rtl/ucode/p256_key_load.py"] + [
    f"dv/unit/engine/ucode/{name}.py"
    for name in ("war", "waw", "abpc", "burst", "chain", "flag", "status", "scalar_war")]

ENG_OK, ENG_FAULT, ENG_ZERO_RESULT, ENG_SIG_INVALID, ENG_INVALID_INPUT, ENG_ABORTED = range(6)
JOB_SCRUB, JOB_DRAIN = 3, 4

MASK64 = (1 << 64) - 1


def below_2p(rng):
    return rng.randrange(0, 2 * curve.P256_P)


def run_model(code, prog, staged, hook=None):
    engine = model.Engine(code)
    for addr, value in staged.items():
        engine.mem[addr] = value
    engine.run(prog["entry"], hook=hook)
    if engine.fault:
        status = ENG_FAULT
    elif engine.invalid:
        status = ENG_INVALID_INPUT
    elif engine.rejected:
        status = ENG_SIG_INVALID
    elif engine.zero:
        status = ENG_ZERO_RESULT
    else:
        status = ENG_OK
    return engine.mem, status


def sign_staging(e, d, entropy):
    staged = {}
    for i in range(4):
        staged[i] = (e >> (64 * i)) & MASK64
        staged[128 + i] = (d >> (64 * i)) & MASK64
    for i, word in enumerate(entropy):
        staged[144 + i] = word
    return staged


def operands(values):
    staged = {}
    for i, value in enumerate(values):
        for w in range(4):
            staged[16 * i + w] = (value >> (64 * w)) & MASK64
        staged[16 * i + 4] = value >> 256
    return staged


def ordered(rng, less):
    """Two values below 2p, the first below the second when less is set"""
    low, high = below_2p(rng), below_2p(rng)
    while low == high:
        high = below_2p(rng)
    low, high = min(low, high), max(low, high)
    return (low, high) if less else (high, low)


def write_case(out, name, prog, staged, image, status, abort_after=0, corrupt=0, reset_after=0,
               abort_state=0, together=0):
    out.write(f"case {name} {prog['op']} {prog['size']} {status} {abort_after} {reset_after} "
              f"{corrupt} {abort_state} {together}\n")
    for addr, value in sorted(staged.items()):
        if value:
            out.write(f"stage {addr} {value:x}\n")
    if image is not None:
        for addr, value in enumerate(image):
            out.write(f"expect {addr} {value:x}\n")
    out.write("end\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pkg", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--signs", type=int, default=3)
    args = parser.parse_args()
    os.chdir(ROOT)
    rng = random.Random(args.seed)

    code, programs = ucode_asm.assemble(SOURCES)
    with open(args.pkg, "w", encoding="ascii") as handle:
        handle.write(ucode_asm.emit(code, programs, SOURCES, labels=True))
    progs = {p["name"]: p for p in programs}
    if len(progs) != len(programs):
        raise SystemExit("two programs of the bench ROM share an opcode and size")

    with open(args.cases, "w", encoding="ascii") as out:
        # HAZARD PROGRAMS
        for name in ("RSA_PUBLIC_RSA2048", "RSA_PUBLIC_RSA3072", "RSA_PUBLIC_RSA4096",
                     "ECDH_P384"):
            prog = progs[name]
            staged = {}
            for i in range(8):
                value = below_2p(rng)
                for w in range(4):
                    staged[16 * i + w] = (value >> (64 * w)) & MASK64
                staged[16 * i + 4] = value >> 256
            image, status = run_model(code, prog, staged)
            write_case(out, name.lower(), prog, staged, image, status)

        # A PROGRAM THAT ONLY ENDS, AND AN OPCODE WITHOUT A PROGRAM
        prog = progs["KEY_LOAD_P256"]
        image, status = run_model(code, prog, {})
        write_case(out, "key_load_p256", prog, {}, image, status)
        write_case(out, "no_program", {"op": 0x02, "size": 0x00}, {}, [0] * ucode_asm.CTX_WORDS,
                   ENG_FAULT)

        # ABORT WITH PRODUCTS IN FLIGHT, THEN A CLEAN RUN OF THE SAME PROGRAM
        prog = progs["ECDH_P521"]
        staged = {w: rng.getrandbits(64) for w in range(4)}
        staged.update({16 + w: rng.getrandbits(64) for w in range(4)})
        staged.update({32 + w: rng.getrandbits(64) for w in range(4)})
        for abort_after in (300, 601):
            write_case(out, f"abort_{abort_after}", prog, staged, None, ENG_ABORTED,
                       abort_after=abort_after)
        image, status = run_model(code, prog, staged)
        write_case(out, "chain_after_abort", prog, staged, image, status)

        # RESET IN MID-JOB, THEN A CLEAN RUN
        write_case(out, "reset_mid_job", prog, staged, None, ENG_ABORTED, reset_after=450)
        write_case(out, "chain_after_reset", prog, staged, image, status)

        # P-256 SIGNATURES
        prog = progs["ECDSA_SIGN_P256"]
        n = curve.P256_N
        signs = []
        for _ in range(args.signs):
            signs.append((rng.getrandbits(256), rng.randrange(1, n),
                          [rng.getrandbits(64) for _ in range(6)]))
        signs.append((rng.getrandbits(256), n - 1, [MASK64] * 5 + [0]))
        signs.append(((1 << 256) - 1, 1, [0] * 5 + [MASK64]))
        for index, (e, d, entropy) in enumerate(signs):
            staged = sign_staging(e, d, entropy)
            image, status = run_model(code, prog, staged)
            r = sum(image[160 + i] << (64 * i) for i in range(4))
            s = sum(image[176 + i] << (64 * i) for i in range(4))
            if (r, s) != model.reference_sign(e, d, entropy) or status != ENG_OK:
                raise SystemExit(f"model signature {index} differs from the reference")
            write_case(out, f"sign_{index}", prog, staged, image, status)

        # s = 0: e = -r d mod n
        e, d, entropy = signs[0]
        r, _ = model.reference_sign(0, d, entropy)
        e = (-r * d) % n
        staged = sign_staging(e, d, entropy)
        image, status = run_model(code, prog, staged)
        if status != ENG_ZERO_RESULT:
            raise SystemExit("zero-result case did not end ZERO_RESULT in the model")
        write_case(out, "sign_zero_s", prog, staged, image, status)

        # FAULT: bit 0 of X flipped once the scalar multiplication has landed
        label = prog["entry"] + prog["asm"].labels["curve_check"]
        acc_x = prog["asm"].regs["acc"]

        def corrupt(pc, engine):
            if pc == label:
                engine.mem[acc_x] ^= 1

        e, d, entropy = signs[1]
        staged = sign_staging(e, d, entropy)
        image, status = run_model(code, prog, staged, hook=corrupt)
        if status != ENG_FAULT:
            raise SystemExit("fault case did not end FAULT in the model")
        write_case(out, "sign_fault", prog, staged, image, status, corrupt=1)

        # SCALAR WORD RESULTS OVER REGISTERS STILL READ
        prog = progs["RSA_CRT_SIGN_RSA2048"]
        staged = operands([below_2p(rng) for _ in range(8)])
        image, status = run_model(code, prog, staged)
        write_case(out, "scalar_war", prog, staged, image, status)

        # BACK-TO-BACK COMPARES
        # The flags of each pair differ, so a jump on the first flag takes the other path.
        prog = progs["ECDH_P256"]
        for name, first, second in (("flag_pending_10", 1, 0), ("flag_pending_01", 0, 1)):
            values = [*ordered(rng, first), *ordered(rng, second)]
            staged = operands(values + [below_2p(rng) for _ in range(4)])
            image, status = run_model(code, prog, staged)
            write_case(out, name, prog, staged, image, status)

        # REFUSALS IN ORDER OF STATUS PRIORITY
        prog = progs["EC_KEYGEN_P384"]
        for name, flags, want in (("status_invalid", (1, 1, 1), ENG_INVALID_INPUT),
                                  ("status_rejected", (0, 1, 1), ENG_SIG_INVALID),
                                  ("status_zero", (0, 0, 1), ENG_ZERO_RESULT),
                                  ("status_ok", (0, 0, 0), ENG_OK)):
            values = [value for flag in flags for value in ordered(rng, flag)]
            staged = operands(values + [below_2p(rng)])
            image, status = run_model(code, prog, staged)
            if status != want:
                raise SystemExit(f"{name} ended {status} in the model, expected {want}")
            write_case(out, name, prog, staged, image, status)

        # ABORT WHILE THE UNITS ARE CLEARED AND IN THE PADDING
        prog = progs["ECDH_P256"]
        staged = operands([below_2p(rng) for _ in range(8)])
        write_case(out, "abort_in_scrub", prog, staged, None, ENG_ABORTED, abort_state=JOB_SCRUB)
        write_case(out, "abort_in_drain", prog, staged, None, ENG_ABORTED, abort_state=JOB_DRAIN)

        # BOTH CONTEXTS READY IN ONE CYCLE
        for name, prog_name in (("pair_first", "EC_KEYGEN_P384"), ("pair_second", "ECDH_P256")):
            prog = progs[prog_name]
            staged = operands([below_2p(rng) for _ in range(8)])
            image, status = run_model(code, prog, staged)
            write_case(out, name, prog, staged, image, status, together=int(name == "pair_first"))


if __name__ == "__main__":
    main()
