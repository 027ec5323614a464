#!/usr/bin/env python3
"""Write RSA engine bench jobs: keys from seeded primes, the key constants the
key store would hold, and messages that are PKCS #1 v1.5 encodings where the check allows.

Also checks a signature file written by the bench with the cryptography package.
"""

import argparse
import hashlib
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import rsa_primes  # noqa: E402

MASK64 = (1 << 64) - 1


def ninv(n):
    return (-pow(n, -1, 1 << 64)) % (1 << 64)


def make_key(bits, rng, short=False, p_below_q=False):
    p, q = rsa_primes.key_primes(bits, 65537, rng, short, p_below_q)
    return {"p": p, "q": q, "e": 65537}


def pkcs1(message, nbytes):
    prefix = bytes.fromhex("3031300d060960864801650304020105000420")
    digest = prefix + hashlib.sha256(message).digest()
    block = b"\x00\x01" + b"\xff" * (nbytes - len(digest) - 3) + b"\x00" + digest
    return int.from_bytes(block, "big")


FIELDS = ["m", "n", "e", "p", "q", "dp", "dq", "qinv", "d", "r2p", "r2q", "r2n", "ninv_p", "ninv_q",
          "ninv_n", "r_p", "r_q"]


def job_line(name, bits, kind, key, m, r_p, r_q, message=b"", status="ok", dp=None, staged=None):
    """One bench job; staged replaces fields of the key material as the bench stages them."""
    p, q, e = key["p"], key["q"], key["e"]
    n = p * q
    d = pow(e, -1, (p - 1) * (q - 1))
    dp = d % (p - 1) if dp is None else dp
    dq = d % (q - 1)
    s = bits // 64
    h = s // 2
    rp = 1 << (64 * h + 2)
    rn = 1 << (64 * s + 2)
    fields = [m, n, e, p, q, dp, dq, pow(q, -1, p), d, rp * rp % p, rp * rp % q, rn * rn % n,
              ninv(p), ninv(q), ninv(n), r_p, r_q]
    for field, value in (staged or {}).items():
        fields[FIELDS.index(field)] = value
    text = " ".join(f"{v:x}" for v in fields)
    return f"{name} {bits} {kind} {status} {message.hex() or '-'} {text}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--keys", type=int, default=3, help="random keys per size")
    parser.add_argument("--sizes", default="2048,3072")
    parser.add_argument("--light-sizes", default="4096",
                        help="sizes with a key load, public jobs and refused keys, no edge values")
    parser.add_argument("--light-sign", action="store_true",
                        help="add one sign job at each light size")
    parser.add_argument("--edge-sizes",
                        help="sizes that take the edge values, the others a second sign and "
                             "public job and the refused keys on the first key (all sizes if "
                             "not given)")
    parser.add_argument("--flip-sizes", default="2048",
                        help="sizes with a sign whose s_q gets one bit flipped by the bench")
    parser.add_argument("--merged-edges", action="store_true",
                        help="fewer sign jobs: the blinding edges share a job with the message "
                             "edges, the short modulus signs from a loaded key only, and the "
                             "sizes outside the edge sizes take one sign")
    parser.add_argument("--out")
    parser.add_argument("--check", help="signature file to verify")
    parser.add_argument("--min-count", type=int, default=1)
    args = parser.parse_args()
    if args.check:
        return check(args.check, args.min_count)
    rng = random.Random(args.seed)
    lines = []
    for bits in (int(x) for x in args.light_sizes.split(",") if x):
        key = make_key(bits, rng)
        message = rng.getrandbits(128).to_bytes(16, "big")
        m = pkcs1(message, bits // 8)
        r_p, r_q = rng.getrandbits(64), rng.getrandbits(64)
        if args.light_sign:
            lines.append(job_line(f"rsa{bits}_key0", bits, "loaded_sign", key, m, r_p, r_q, message))
        n = key["p"] * key["q"]
        for name, value in (("m_zero", 0), ("m_one", 1), ("m_n_less_1", n - 1)):
            lines.append(job_line(f"rsa{bits}_{name}", bits, "public", key, value, 0, 0))
        lines += refused_loads(bits, key)
    edge_sizes = args.sizes if args.edge_sizes is None else args.edge_sizes
    for bits in (int(x) for x in args.sizes.split(",") if x):
        nbytes = bits // 8
        first = None
        for index in range(args.keys):
            key = make_key(bits, rng)
            message = rng.getrandbits(128).to_bytes(16, "big")
            m = pkcs1(message, nbytes)
            r_p, r_q = rng.getrandbits(64), rng.getrandbits(64)
            lines.append(job_line(f"rsa{bits}_key{index}", bits, "sign", key, m, r_p, r_q, message))
            if index == 0:
                first = (key, m, r_p, r_q, message)
            if index == 0 and str(bits) in args.flip_sizes.split(","):
                lines.append(job_line(f"rsa{bits}_key{index}", bits, "flipped_sign", key, m, r_p,
                                      r_q, status="fault"))
            lines.append(job_line(f"rsa{bits}_key{index}", bits, "key_load", key, 0, 0, 0))
            lines.append(job_line(f"rsa{bits}_key{index}", bits, "public", key,
                                  rng.randrange(key["p"] * key["q"]), 0, 0))
        if args.keys < 8 and str(bits) not in edge_sizes.split(",") and first:
            # SHORT SET, so that each program of the size takes two jobs
            key, m, r_p, r_q, message = first
            n = key["p"] * key["q"]
            if not args.merged_edges:
                lines.append(job_line(f"rsa{bits}_key0", bits, "loaded_sign", key, m, r_p, r_q,
                                      message))
            lines.append(job_line(f"rsa{bits}_m_n_less_1", bits, "public", key, n - 1, 0, 0))
            lines += refused_loads(bits, key)
        elif args.keys < 8:
            # EDGE VALUES
            key = make_key(bits, rng)
            n = key["p"] * key["q"]
            message = b"edge"
            m = pkcs1(message, nbytes)
            if args.merged_edges:
                # The zero message takes zero blinding words and the message one all-ones words
                blinds = {"m_zero": (0, 0), "m_one": (MASK64, MASK64)}
            else:
                blinds = {}
                lines.append(job_line(f"rsa{bits}_r_zero", bits, "sign", key, m, 0, 0, message))
                lines.append(job_line(f"rsa{bits}_r_ones", bits, "sign", key, m, MASK64, MASK64,
                                      message))
            for name, value in (("m_zero", 0), ("m_one", 1), ("m_n_less_1", n - 1)):
                r_p, r_q = rng.getrandbits(64), rng.getrandbits(64)
                r_p, r_q = blinds.get(name, (r_p, r_q))
                lines.append(job_line(f"rsa{bits}_{name}", bits, "sign", key, value, r_p, r_q))
                lines.append(job_line(f"rsa{bits}_{name}", bits, "public", key, value, 0, 0))
            lines.append(job_line(f"rsa{bits}_dp_one", bits, "sign", key, m, rng.getrandbits(64),
                                  rng.getrandbits(64), status="fault", dp=1))
            lines.append(job_line(f"rsa{bits}_dp_p_less_2", bits, "sign", key, m,
                                  rng.getrandbits(64), rng.getrandbits(64), status="fault",
                                  dp=key["p"] - 2))
            short = make_key(bits, rng, short=True, p_below_q=True)
            message = b"short modulus"
            r_p, r_q = rng.getrandbits(64), rng.getrandbits(64)
            if not args.merged_edges:
                lines.append(job_line(f"rsa{bits}_short_p_below_q", bits, "sign", short,
                                      pkcs1(message, nbytes), r_p, r_q, message))
            lines.append(job_line(f"rsa{bits}_short_p_below_q", bits, "public", short,
                                  rng.randrange(short["p"] * short["q"]), 0, 0))
            lines.append(job_line(f"rsa{bits}_short_p_below_q", bits, "loaded_sign", short,
                                  pkcs1(message, nbytes), rng.getrandbits(64),
                                  rng.getrandbits(64), message))
            lines += refused_loads(bits, key)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


def refused_loads(bits, key):
    """KEY_LOAD jobs whose material fails one check each."""
    p, q = key["p"], key["q"]
    n = p * q
    qinv = pow(q, -1, p)
    bad = [("n_plus_2", {"n": n + 2}), ("n_plus_2_pow_64", {"n": n + (1 << 64)}),
           ("qinv_plus_1", {"qinv": qinv + 1}), ("p_even", {"p": p + 1, "n": (p + 1) * q}),
           ("q_three", {"q": 3, "n": 3 * p})]
    return [job_line(f"rsa{bits}_{name}", bits, "key_load", key, 0, 0, 0, status="invalid",
                     staged=staged) for name, staged in bad]


def check(path, min_count):
    """Lines "name n e message s" from the bench, verified as PKCS #1 v1.5 SHA-256 signatures."""
    from cryptography.exceptions import InvalidSignature
    from cryptography.hazmat.primitives import hashes
    from cryptography.hazmat.primitives.asymmetric import padding, rsa
    count = 0
    failures = 0
    with open(path, encoding="ascii") as handle:
        for line in handle:
            name, n, e, message, sig = line.split()
            n, e, sig = int(n, 16), int(e, 16), int(sig, 16)
            public = rsa.RSAPublicNumbers(e, n).public_key()
            nbytes = (n.bit_length() + 7) // 8
            try:
                public.verify(sig.to_bytes(nbytes, "big"), bytes.fromhex(message),
                              padding.PKCS1v15(), hashes.SHA256())
                count += 1
            except InvalidSignature:
                print(f"TEST rsa_library_verify FAIL {name} rejected")
                failures += 1
    if failures == 0 and count < min_count:
        print(f"TEST rsa_library_verify FAIL only {count} signatures, {min_count} expected")
        return 1
    if failures == 0:
        print(f"TEST rsa_library_verify PASS {count} signatures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
