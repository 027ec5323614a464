#!/usr/bin/env python3
"""Verify every signature of a run with Python cryptography.

A line is "Qx Qy e r s" for P-256, "P-384 Qx Qy e r s" or "P-521 Qx Qy e r s", or
"RSA N e h s" for an RSA signature of the PKCS #1 v1.5 encoding of the SHA-256 digest h.
All values are hex.
"""
import argparse
import sys
from pathlib import Path

from cryptography.exceptions import InvalidSignature
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives.asymmetric import ec, padding, rsa, utils

# curve, field bytes, order bits, the digest that carries e
CURVES = {
    "P-256": (ec.SECP256R1(), 32, 256, hashes.SHA256()),
    "P-384": (ec.SECP384R1(), 48, 384, hashes.SHA384()),
    "P-521": (ec.SECP521R1(), 66, 521, hashes.SHA512()),
}


def verify_ec(name, fields):
    curve, _, order_bits, digest = CURVES[name]
    if len(fields) != 5:
        return f"expected 5 fields, found {len(fields)}"
    try:
        qx, qy, e, r, s = (int(field, 16) for field in fields)
    except ValueError:
        return "a field is not hex"
    if e >= 1 << order_bits:
        return f"e is longer than {order_bits} bits"
    try:
        key = ec.EllipticCurvePublicNumbers(qx, qy, curve).public_key()
    except ValueError:
        return f"Q is not a point of {name}"
    # e is already the truncated hash as an integer, so it goes in as a prehashed
    # digest of the field length. P-521 takes a SHA-512 digest, which the library
    # uses whole, so e must fit 512 bits there.
    if e >= 1 << (8 * digest.digest_size):
        return f"e is longer than the {8 * digest.digest_size}-bit digest"
    data = e.to_bytes(digest.digest_size, "big")
    try:
        key.verify(utils.encode_dss_signature(r, s), data, ec.ECDSA(utils.Prehashed(digest)))
    except InvalidSignature:
        return "signature does not verify"
    return None


def verify_rsa(fields):
    if len(fields) != 4:
        return f"expected 4 fields after RSA, found {len(fields)}"
    try:
        n, e, h, s = (int(field, 16) for field in fields)
    except ValueError:
        return "a field is not hex"
    length = (n.bit_length() + 7) // 8
    try:
        key = rsa.RSAPublicNumbers(e, n).public_key()
        key.verify(
            s.to_bytes(length, "big"),
            h.to_bytes(32, "big"),
            padding.PKCS1v15(),
            utils.Prehashed(hashes.SHA256()),
        )
    except (InvalidSignature, ValueError, OverflowError):
        return "RSA signature does not verify"
    return None


def verify(line):
    fields = line.split()
    if fields and fields[0] == "RSA":
        return verify_rsa(fields[1:])
    if fields and fields[0] in CURVES:
        return verify_ec(fields[0], fields[1:])
    return verify_ec("P-256", fields)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("signatures", type=Path)
    parser.add_argument("--name", default="p256_sign_python_verify")
    parser.add_argument("--min-count", type=int, default=1)
    args = parser.parse_args()

    if not args.signatures.exists():
        print(f"TEST {args.name} FAIL {args.signatures} is missing")
        return 0
    lines = [line for line in args.signatures.read_text().splitlines() if line.strip()]
    failures = []
    for number, line in enumerate(lines, 1):
        reason = verify(line)
        if reason:
            failures.append(f"line {number}: {reason}")

    print(f"FIGURE signatures_verified {len(lines) - len(failures)}")
    if failures:
        print(f"TEST {args.name} FAIL {len(failures)} of {len(lines)} rejected, first: {failures[0]}")
    elif len(lines) < args.min_count:
        print(f"TEST {args.name} FAIL {len(lines)} signatures, at least {args.min_count} expected")
    else:
        print(f"TEST {args.name} PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
