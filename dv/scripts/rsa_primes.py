"""Primes for RSA test keys, shared by the instruction model and the engine bench generator."""

import math

SMALL_PRIMES = [x for x in range(3, 20000, 2) if all(x % y for y in range(3, int(x ** 0.5) + 1, 2))]
# One gcd against the product of the small primes replaces a trial division per prime
SMALL_PRODUCT = math.prod(SMALL_PRIMES)


def is_probable_prime(n, rng, rounds=8):
    if n < 2 or n % 2 == 0:
        return n == 2
    if (n > SMALL_PRIMES[-1] and math.gcd(n, SMALL_PRODUCT) != 1) or pow(2, n - 1, n) != 1:
        return False
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for _ in range(rounds):
        x = pow(rng.randrange(2, n - 1), d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def random_prime(bits, e, rng):
    """A prime of exactly bits bits with its top two bits set and gcd(e, p - 1) = 1."""
    while True:
        candidate = rng.getrandbits(bits) | (3 << (bits - 2)) | 1
        if (candidate - 1) % e and is_probable_prime(candidate, rng):
            return candidate


def short_primes(bits, e, rng):
    """p < q with p*q of bits - 1 bits: q of bits/2 bits, p of bits/2 - 1 bits."""
    q = random_prime(bits // 2, e, rng)
    p = random_prime(bits // 2 - 1, e, rng)
    assert (p * q).bit_length() == bits - 1 and p < q
    return p, q


def key_primes(bits, e, rng, short=False, p_below_q=False):
    """The primes of a test key from the seeded generator, so every run gets the same keys."""
    if short:
        return short_primes(bits, e, rng)
    while True:
        p = random_prime(bits // 2, e, rng)
        q = random_prime(bits - bits // 2, e, rng)
        if p == q:
            continue
        if (p_below_q and p > q) or (not p_below_q and rng.random() < 0.5):
            p, q = q, p
        assert (p * q).bit_length() == bits
        return p, q
