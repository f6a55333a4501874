# ============================================================================
# ntt.py : vectorised modular arithmetic and negacyclic NTT
# ============================================================================
import functools

import numpy as np

from . import ntmath

U64 = np.uint64
SPLIT = U64(18)
LOW_MASK = U64((1 << 18) - 1)


def mulmod(a, b, p):
    """a b mod p for a, b below 2^36 and p below 2^36, in uint64."""
    a = np.asarray(a, dtype=U64)
    b = np.asarray(b, dtype=U64)
    p = U64(p)
    high = (a * (b >> SPLIT)) % p
    high = (high << SPLIT) % p
    return (high + a * (b & LOW_MASK)) % p


def addmod(a, b, p):
    s = np.asarray(a, dtype=U64) + np.asarray(b, dtype=U64)
    return np.where(s >= U64(p), s - U64(p), s)


def submod(a, b, p):
    a = np.asarray(a, dtype=U64)
    b = np.asarray(b, dtype=U64)
    return np.where(a >= b, a - b, a + U64(p) - b)


def negmod(a, p):
    a = np.asarray(a, dtype=U64)
    return np.where(a == 0, a, U64(p) - a)


def brv(j, bits):
    return int(format(j, "0{}b".format(bits))[::-1], 2) if bits else 0


@functools.lru_cache(maxsize=None)
def brv_table(n):
    bits = n.bit_length() - 1
    idx = np.arange(n)
    out = np.zeros(n, dtype=np.int64)
    for b in range(bits):
        out |= ((idx >> b) & 1) << (bits - 1 - b)
    return out


@functools.lru_cache(maxsize=None)
def tables(p, n):
    psi = ntmath.psi_of(p, n)
    psi_inv = ntmath.inv(psi, p)
    fwd = np.zeros(n, dtype=U64)
    rev = np.zeros(n, dtype=U64)
    x = y = 1
    powers_f = [0] * n
    powers_i = [0] * n
    for i in range(n):
        powers_f[i] = x
        powers_i[i] = y
        x = x * psi % p
        y = y * psi_inv % p
    order = brv_table(n)
    fwd[:] = np.array(powers_f, dtype=U64)[order]
    rev[:] = np.array(powers_i, dtype=U64)[order]
    return psi, fwd, rev, ntmath.inv(n, p)


def ntt(a, p):
    """Forward negacyclic NTT, natural in, bit-reversed out."""
    a = np.array(a, dtype=U64)
    n = a.shape[-1]
    _, fwd, _, _ = tables(int(p), n)
    m = 1
    h = n // 2
    while m < n:
        view = a.reshape(m, 2, h)
        w = fwd[m:2 * m][:, None]
        u = view[:, 0, :].copy()
        v = mulmod(view[:, 1, :], w, p)
        view[:, 0, :] = addmod(u, v, p)
        view[:, 1, :] = submod(u, v, p)
        m *= 2
        h //= 2
    return a


def intt(a, p):
    """Inverse negacyclic NTT, bit-reversed in, natural out, scaled."""
    a = np.array(a, dtype=U64)
    n = a.shape[-1]
    _, _, rev, n_inv = tables(int(p), n)
    m = n // 2
    h = 1
    while m >= 1:
        view = a.reshape(m, 2, h)
        w = rev[m:2 * m][:, None]
        u = view[:, 0, :].copy()
        v = view[:, 1, :].copy()
        view[:, 0, :] = addmod(u, v, p)
        view[:, 1, :] = mulmod(submod(u, v, p), w, p)
        m //= 2
        h *= 2
    return mulmod(a, U64(n_inv), p)


def polymul(a, b, p):
    return intt(mulmod(ntt(a, p), ntt(b, p), p), p)


def to_residue(values, p):
    """Signed integer coefficients (int64 or object) to residues mod p."""
    values = np.asarray(values)
    if values.dtype == object:
        return np.array([int(v) % p for v in values], dtype=U64)
    return (values.astype(np.int64) % np.int64(p)).astype(U64)
