# ============================================================================
# ntmath.py : primes, roots, Barrett and CRT helpers
# ============================================================================
import numpy as np

MR_BASES = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37)


def is_prime(n):
    if n < 2:
        return False
    for p in MR_BASES:
        if n % p == 0:
            return n == p
    d = n - 1
    s = 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in MR_BASES:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def ntt_primes(two_n, count, low=1 << 35, high=1 << 36, skip=0, exclude=()):
    """Primes p = 1 mod two_n in (low, high), from the top down."""
    found = []
    k = (high - 2) // two_n
    while len(found) < count:
        p = k * two_n + 1
        if p <= low:
            raise ValueError("not enough NTT primes in range")
        if p < high and is_prime(p) and p not in exclude:
            if skip:
                skip -= 1
            else:
                found.append(p)
        k -= 1
    return found


def factor(n):
    factors = []
    d = 2
    while d * d <= n:
        if n % d == 0:
            factors.append(d)
            while n % d == 0:
                n //= d
        d += 1 if d == 2 else 2
    if n > 1:
        factors.append(n)
    return factors


def primitive_root(p):
    factors = factor(p - 1)
    g = 2
    while any(pow(g, (p - 1) // f, p) == 1 for f in factors):
        g += 1
    return g


def psi_of(p, n):
    """Primitive 2N-th root g^((p-1)/2N) for the smallest primitive root g."""
    psi = pow(primitive_root(p), (p - 1) // (2 * n), p)
    assert pow(psi, n, p) == p - 1
    return psi


def barrett_mu(p):
    return (1 << 76) // p


def barrett(x, p, mu=None):
    """Reducer as specified, returns (residue, subtractions used)."""
    assert 0 <= x < (1 << 76)
    if mu is None:
        mu = barrett_mu(p)
    qhat = ((x >> 35) * mu) >> 41
    r = x - qhat * p
    used = 0
    while r >= p:
        r -= p
        used += 1
    return r, used


def inv(a, p):
    return pow(a % p, -1, p)


def centred(x, p):
    x %= p
    return x - p if 2 * x > p else x


def prod(values):
    out = 1
    for v in values:
        out *= int(v)
    return out


def crt(residues, moduli):
    """CRT of rows of residues into an object array of integers in [0, Q)."""
    big_q = prod(moduli)
    total = np.zeros(residues.shape[-1], dtype=object)
    for row, m in zip(residues, moduli):
        m = int(m)
        part = big_q // m
        coef = inv(part, m)
        y = (row.astype(object) * coef) % m
        total = total + y * part
    return total % big_q
