# ============================================================================
# fhe.py : BFV keys, encryption and the seven RNS operations
# ============================================================================
import numpy as np

from . import noise, ntmath
from .ntt import U64, addmod, intt, mulmod, negmod, ntt, submod, to_residue


class Ciphertext:
    """msg and sk are the plaintext and key it decrypts under, when known."""

    def __init__(self, c0, c1, level, est, msg=None, sk=None):
        self.c0 = np.asarray(c0, dtype=U64)
        self.c1 = np.asarray(c1, dtype=U64)
        self.level = level
        self.est = est
        self.msg = msg
        self.sk = sk
        self.no_decrypt = None

    @property
    def limbs(self):
        return self.c0.shape[0]

    def body(self):
        return np.concatenate([self.c0.ravel(), self.c1.ravel()])


class Plaintext:
    def __init__(self, m):
        self.m = np.asarray(m, dtype=U64)

    def body(self):
        return self.m


class SwitchKey:
    """Key rows [target][digit][component][position] in NTT order."""

    def __init__(self, rows, limbs, level, galois=0):
        self.rows = rows
        self.limbs = limbs
        self.level = level
        self.galois = galois

    def body(self):
        return self.rows.ravel()


# ----------------------------------------------------------------------------
# Sampling
# ----------------------------------------------------------------------------
def ternary(rng, n):
    return rng.integers(-1, 2, n).astype(np.int64)


def cbd(rng, n, eta=noise.ERR_ETA):
    bits = rng.integers(0, 2, (2, eta, n)).sum(axis=1)
    return (bits[0] - bits[1]).astype(np.int64)


def uniform(rng, p, n):
    return rng.integers(0, p, n, dtype=U64)


class SecretKey:
    def __init__(self, ps, rng):
        self.ps = ps
        self.s = ternary(rng, ps.n)
        self._hat = {}

    def hat(self, p):
        if p not in self._hat:
            self._hat[p] = ntt(to_residue(self.s, p), p)
        return self._hat[p]


# ----------------------------------------------------------------------------
# Encryption and decryption
# ----------------------------------------------------------------------------
def encrypt(ps, sk, m, limbs, rng, error=None):
    n = ps.n
    m = np.asarray(m, dtype=U64)
    e = cbd(rng, n) if error is None else np.asarray(error, dtype=np.int64)
    delta = ps.delta(limbs)
    c0 = np.zeros((limbs, n), dtype=U64)
    c1 = np.zeros((limbs, n), dtype=U64)
    for i, qi in enumerate(ps.q[:limbs]):
        a = uniform(rng, qi, n)
        a_s = intt(mulmod(ntt(a, qi), sk.hat(qi), qi), qi)
        body = addmod(mulmod(m, delta % qi, qi), to_residue(e, qi), qi)
        c0[i] = submod(body, a_s, qi)
        c1[i] = a
    est = noise.fresh(int(np.max(np.abs(e))))
    return Ciphertext(c0, c1, ps.L - limbs, est,
                      msg=m.astype(np.int64) % ps.t, sk=sk)


def phase(ps, sk, ct):
    """[c0 + c1 s]_q as an object array."""
    limbs = ct.limbs
    rows = np.zeros((limbs, ps.n), dtype=U64)
    for i, qi in enumerate(ps.q[:limbs]):
        c1s = intt(mulmod(ntt(ct.c1[i], qi), sk.hat(qi), qi), qi)
        rows[i] = addmod(ct.c0[i], c1s, qi)
    return ntmath.crt(rows, ps.q[:limbs])


def decrypt(ps, sk, ct):
    """Returns (message, largest |noise|)."""
    limbs = ct.limbs
    q = ntmath.prod(ps.q[:limbs])
    t = ps.t
    v = phase(ps, sk, ct)
    m = ((2 * t * v + q) // (2 * q)) % t
    e = (v - ps.delta(limbs) * m) % q
    e = np.where(2 * e > q, e - q, e)
    largest = int(max(abs(int(x)) for x in e))
    return np.array([int(x) for x in m], dtype=U64), largest


def check_result(ps, ct):
    """Decrypts an expected result: message and noise bound must hold."""
    if ct.no_decrypt:
        return
    assert ct.msg is not None and ct.sk is not None, \
        "expected result has no plaintext to decrypt against"
    m, largest = decrypt(ps, ct.sk, ct)
    bad = np.flatnonzero(m.astype(np.int64) != np.asarray(ct.msg, dtype=np.int64))
    assert bad.size == 0, "result decrypts wrong at %d coefficients, first %d" % (
        bad.size, bad[0])
    assert ct.est is not None and noise.bound_holds(largest, ct.est), \
        "measured noise 2^%.2f above the estimate 2^%.2f" % (
            np.log2(max(largest, 1)), (ct.est or 0) / 64)


# ----------------------------------------------------------------------------
# Plaintext arithmetic mod t, for expected messages
# ----------------------------------------------------------------------------
def pt_add(ps, a, b):
    return (np.asarray(a, dtype=np.int64) + np.asarray(b, dtype=np.int64)) % ps.t


def pt_sub(ps, a, b):
    return (np.asarray(a, dtype=np.int64) - np.asarray(b, dtype=np.int64)) % ps.t


def pt_mul(ps, a, b):
    """Negacyclic product mod t through exact integers."""
    n = ps.n
    a = [int(x) for x in a]
    b = np.array([int(x) for x in b], dtype=object)
    out = np.zeros(n, dtype=object)
    for i, ai in enumerate(a):
        if ai:
            term = ai * b
            out[i:] += term[:n - i]
            out[:i] -= term[n - i:]
    return np.array([int(x) % ps.t for x in out], dtype=np.int64)


def pt_mul_ntt(ps, a, b):
    """pt_mul through NTTs over three primes of B, exact for t below 2^32."""
    n = ps.n
    t = ps.t
    primes = ps.B[:3]
    a = np.asarray(a, dtype=np.int64) % t
    b = np.asarray(b, dtype=np.int64) % t
    a = np.where(2 * a > t, a - t, a)
    b = np.where(2 * b > t, b - t, b)
    rows = np.zeros((3, n), dtype=U64)
    for k, p in enumerate(primes):
        rows[k] = intt(mulmod(ntt(to_residue(a, p), p), ntt(to_residue(b, p), p),
                              p), p)
    big = ntmath.prod(primes)
    values = ntmath.crt(rows, primes)
    return np.array([(int(v) - big if 2 * int(v) > big else int(v)) % t
                     for v in values], dtype=np.int64)


def automorph_int(x, g):
    n = len(x)
    idx = (np.arange(n, dtype=np.int64) * g) % (2 * n)
    out = np.zeros(n, dtype=np.asarray(x).dtype)
    sign = np.where(idx >= n, -1, 1)
    out[idx % n] = sign * np.asarray(x)
    return out


def pt_rotate(ps, a, g):
    return automorph_int(np.asarray(a, dtype=np.int64), g) % ps.t


# ----------------------------------------------------------------------------
# Automorphism on residues
# ----------------------------------------------------------------------------
def automorph(row, g, p):
    n = row.shape[-1]
    idx = (np.arange(n, dtype=np.int64) * g) % (2 * n)
    out = np.zeros(n, dtype=U64)
    out[idx % n] = np.where(idx >= n, negmod(row, p), row)
    return out


# ----------------------------------------------------------------------------
# Keys
# ----------------------------------------------------------------------------
def make_key(ps, sk, s_prime_of, limbs, rng, galois=0):
    """s_prime_of(p) gives the coefficient residues of s' mod p."""
    n = ps.n
    targets = [ps.P] + ps.q[:limbs]
    rows = np.zeros((limbs + 1, limbs, 2, n), dtype=U64)
    errors = [cbd(rng, n) for _ in range(limbs)]
    for j, p in enumerate(targets):
        s_hat = sk.hat(p)
        sp = s_prime_of(p)
        for d in range(limbs):
            a_hat = uniform(rng, p, n)
            body = to_residue(errors[d], p)
            if j == d + 1:
                body = addmod(body, mulmod(sp, ps.P % p, p), p)
            rows[j, d, 0] = submod(ntt(body, p), mulmod(a_hat, s_hat, p), p)
            rows[j, d, 1] = a_hat
    return SwitchKey(rows, limbs, ps.L - limbs, galois)


def relin_key(ps, sk, limbs, rng):
    def square(p):
        s_hat = sk.hat(p)
        return intt(mulmod(s_hat, s_hat, p), p)
    return make_key(ps, sk, square, limbs, rng)


def galois_key(ps, sk, g, limbs, rng):
    def rotated(p):
        return automorph(to_residue(sk.s, p), g, p)
    return make_key(ps, sk, rotated, limbs, rng, galois=g)


# ----------------------------------------------------------------------------
# Key switching and mod-down
# ----------------------------------------------------------------------------
def mod_down(ps, l, top, rows, big_p, inv_name, mod_name):
    """[(a_i - {top}) big_p^-1]_(q_i) for each row i."""
    out = np.zeros_like(rows)
    for i in range(rows.shape[0]):
        qi = ps.q[i]
        # The centred top limb is [top]_qi - [P]_qi when 2 top > P
        low = np.where(top >= U64(qi), top - U64(qi), top)
        negative = (U64(2) * top) > U64(big_p)
        fix = np.where(negative, U64(ps.lrec(l, mod_name, i)), U64(0))
        value = addmod(submod(rows[i], low, qi), fix, qi)
        out[i] = mulmod(value, ps.lrec(l, inv_name, i), qi)
    return out


def key_switch(ps, digits, key):
    l = key.limbs
    n = ps.n
    targets = [ps.P] + ps.q[:l]
    acc = np.zeros((2, l + 1, n), dtype=U64)
    for j, p in enumerate(targets):
        digit_hat = []
        for d in range(l):
            row = digits[d]
            row = np.where(row >= U64(p), row - U64(p), row)
            digit_hat.append(ntt(row, p))
        for c in range(2):
            total = np.zeros(n, dtype=U64)
            for d in range(l):
                total = addmod(total, mulmod(digit_hat[d], key.rows[j, d, c], p), p)
            acc[c, j] = intt(total, p)
    out = []
    for c in range(2):
        out.append(mod_down(ps, l, acc[c, 0], acc[c, 1:], ps.P,
                            "P_INV", "P_MOD_Q"))
    return out


# ----------------------------------------------------------------------------
# Base conversion
# ----------------------------------------------------------------------------
def fast_convert(ps, l, x):
    """q to Bsk with the m~ step; returns {k: row} for every Bsk index."""
    mask = U64(ps.mtilde - 1)
    y = [mulmod(x[i], ps.lrec(l, "BCONV_Y", i), qi)
         for i, qi in enumerate(ps.q[:l])]
    z_mt = np.zeros(ps.n, dtype=U64)
    with np.errstate(over="ignore"):
        for i in range(l):
            c = U64(ps.lrec(l, "BCONV_MAT", 12 * i + 11))
            z_mt = z_mt + y[i] * c
        r = ((z_mt & mask) * U64(ps.lrec(l, "NEG_QINV_MT"))) & mask
    out = {}
    for k in ps.bsk_index():
        mk = ps.bsk_modulus(k)
        z = np.zeros(ps.n, dtype=U64)
        for i in range(l):
            z = addmod(z, mulmod(y[i], ps.lrec(l, "BCONV_MAT", 12 * i + k), mk), mk)
        z = addmod(z, mulmod(U64(ps.lrec(l, "Q_MOD_BSK", k)), r, mk), mk)
        out[k] = mulmod(z, ps.lrec(l, "MTINV_BSK", k), mk)
    return out


def scale_round(ps, l, e_q, e_bsk):
    """t/q scale and round of one tensor component into Bsk."""
    s = [addmod(mulmod(e_q[i], ps.lrec(l, "SKSC_TW", i), qi),
                U64(ps.lrec(l, "SKSC_HW", i)), qi)
         for i, qi in enumerate(ps.q[:l])]
    out = {}
    for k in ps.bsk_index():
        mk = ps.bsk_modulus(k)
        v = np.zeros(ps.n, dtype=U64)
        for i in range(l):
            v = addmod(v, mulmod(s[i], ps.lrec(l, "BCONV_MAT", 12 * i + k), mk), mk)
        f = addmod(mulmod(e_bsk[k], ps.lrec(l, "SKSC_TQINV", k), mk),
                   U64(ps.lrec(l, "SKSC_HQINV", k)), mk)
        f = addmod(f, mulmod(U64(mk) - v, ps.lrec(l, "SKSC_QINV", k), mk), mk)
        out[k] = f
    return out


def shenoy_kumaresan(ps, l, f):
    """Bsk to q exactly, with gamma through m_sk centred."""
    msk = ps.msk
    w = [mulmod(f[j], ps.lrec(l, "SKSC_MBINV", j), bj)
         for j, bj in enumerate(ps.B)]
    gamma = mulmod(f[ps.bsk_index()[-1]], ps.lrec(l, "SKSC_NMINV_MSK"), msk)
    for j in range(ps.nb):
        gamma = addmod(gamma, mulmod(w[j], ps.lrec(l, "SKSC_BINV_MSK", j), msk), msk)
    negative = (U64(2) * gamma) > U64(msk)
    out = np.zeros((l, ps.n), dtype=U64)
    for i, qi in enumerate(ps.q[:l]):
        total = np.zeros(ps.n, dtype=U64)
        for j in range(ps.nb):
            total = addmod(total, mulmod(w[j], ps.lrec(l, "SKSC_MB_Q", 10 * i + j), qi), qi)
        fix = np.where(negative,
                       mulmod(U64(msk) - gamma, ps.lrec(l, "SKSC_M_Q", i), qi),
                       mulmod(gamma, ps.lrec(l, "SKSC_NM_Q", i), qi))
        out[i] = addmod(total, fix, qi)
    return out


# ----------------------------------------------------------------------------
# Operations
# ----------------------------------------------------------------------------
def _follow(res, plain, *operands):
    """Gives res the message plain(*messages) when every operand has one."""
    keys = {id(x.sk) for x in operands}
    if all(x.msg is not None for x in operands) and len(keys) == 1:
        res.msg = plain(*(x.msg for x in operands))
        res.sk = operands[0].sk
    return res


def _each(ps, ct, fn):
    c0 = np.zeros_like(ct.c0)
    c1 = np.zeros_like(ct.c1)
    for i, qi in enumerate(ps.q[:ct.limbs]):
        c0[i], c1[i] = fn(i, qi)
    return c0, c1


def op_add(ps, a, b):
    c0, c1 = _each(ps, a, lambda i, qi: (addmod(a.c0[i], b.c0[i], qi),
                                         addmod(a.c1[i], b.c1[i], qi)))
    return _follow(Ciphertext(c0, c1, a.level, None),
                   lambda x, y: pt_add(ps, x, y), a, b)


def op_sub(ps, a, b):
    c0, c1 = _each(ps, a, lambda i, qi: (submod(a.c0[i], b.c0[i], qi),
                                         submod(a.c1[i], b.c1[i], qi)))
    return _follow(Ciphertext(c0, c1, a.level, None),
                   lambda x, y: pt_sub(ps, x, y), a, b)


def op_ptadd(ps, a, pt):
    l = a.limbs
    c0, c1 = _each(ps, a, lambda i, qi: (
        addmod(a.c0[i], mulmod(pt.m, ps.lrec(l, "DELTA", i), qi), qi),
        a.c1[i].copy()))
    return _follow(Ciphertext(c0, c1, a.level, None),
                   lambda x: pt_add(ps, x, pt.m), a)


def lift(ps, m, qi):
    m = np.asarray(m, dtype=U64)
    return np.where(U64(2) * m <= U64(ps.t), m, m + U64(qi - ps.t))


def op_ptmul(ps, a, pt):
    def limb(i, qi):
        m_hat = ntt(lift(ps, pt.m, qi), qi)
        return (intt(mulmod(ntt(a.c0[i], qi), m_hat, qi), qi),
                intt(mulmod(ntt(a.c1[i], qi), m_hat, qi), qi))
    c0, c1 = _each(ps, a, limb)
    return _follow(Ciphertext(c0, c1, a.level, None),
                   lambda x: pt_mul_ntt(ps, x, pt.m), a)


def tensor(ps, a, b, l, trace=None):
    """E0, E1, E2 in q and Bsk (coefficient domain)."""
    lifted = [fast_convert(ps, l, x) for x in (a.c0, a.c1, b.c0, b.c1)]
    e_q = np.zeros((3, l, ps.n), dtype=U64)
    e_bsk = [dict(), dict(), dict()]
    moduli = [(qi, [x[i] for x in (a.c0, a.c1, b.c0, b.c1)], ("q", i))
              for i, qi in enumerate(ps.q[:l])]
    moduli += [(ps.bsk_modulus(k), [x[k] for x in lifted], ("b", k))
               for k in ps.bsk_index()]
    for p, rows, where in moduli:
        c0, c1, d0, d1 = (ntt(r, p) for r in rows)
        e0 = mulmod(c0, d0, p)
        e1 = addmod(mulmod(c0, d1, p), mulmod(c1, d0, p), p)
        e2 = mulmod(c1, d1, p)
        for j, e in enumerate((e0, e1, e2)):
            if where[0] == "q":
                e_q[j, where[1]] = intt(e, p)
            else:
                e_bsk[j][where[1]] = intt(e, p)
    if trace is not None:
        trace["lifted"] = lifted
        trace["e_q"] = e_q
        trace["e_bsk"] = e_bsk
    return e_q, e_bsk


def op_ctmul(ps, a, b, rlk, trace=None):
    l = a.limbs
    e_q, e_bsk = tensor(ps, a, b, l, trace)
    f = []
    for j in range(3):
        scaled = scale_round(ps, l, e_q[j], e_bsk[j])
        if trace is not None:
            trace.setdefault("scaled", []).append(scaled)
        f.append(shenoy_kumaresan(ps, l, scaled))
    k0, k1 = key_switch(ps, f[2], rlk)
    c0, c1 = _each(ps, a, lambda i, qi: (addmod(f[0][i], k0[i], qi),
                                         addmod(f[1][i], k1[i], qi)))
    if trace is not None:
        trace["f"] = f
    return _follow(Ciphertext(c0, c1, a.level, None),
                   lambda x, y: pt_mul_ntt(ps, x, y), a, b)


def op_rotate(ps, a, g, glk):
    l = a.limbs
    r0 = np.array([automorph(a.c0[i], g, qi) for i, qi in enumerate(ps.q[:l])])
    r1 = np.array([automorph(a.c1[i], g, qi) for i, qi in enumerate(ps.q[:l])])
    k0, k1 = key_switch(ps, r1, glk)
    c0, c1 = _each(ps, a, lambda i, qi: (addmod(r0[i], k0[i], qi), k1[i]))
    return _follow(Ciphertext(c0, c1, a.level, None),
                   lambda x: pt_rotate(ps, x, g), a)


def op_moddrop(ps, a):
    l = a.limbs
    p = ps.q[l - 1]
    rows = []
    for poly in (a.c0, a.c1):
        rows.append(mod_down(ps, l, poly[l - 1], poly[:l - 1], p,
                             "DROP_INV", "DROP_MOD_Q"))
    return _follow(Ciphertext(rows[0], rows[1], a.level + 1, None),
                   lambda x: x.copy(), a)


# ----------------------------------------------------------------------------
# Noise estimate of a job's result
# ----------------------------------------------------------------------------
def estimate(ps, op, l, est_a, est_b=None):
    """(est_out, passes) for operand limb count l."""
    k1, k2 = ps.noise_k(l, op)
    est = noise.update(est_a, est_b, k1, k2)
    result_l = l - 1 if op == "moddrop" else l
    return est, est < ps.noise_limit(result_l)
