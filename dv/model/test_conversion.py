# ============================================================================
# test_conversion.py : base conversion exactness and the full-q product
# ============================================================================
from fractions import Fraction

import numpy as np
import pytest

from bxm_model import fhe, ntmath, params


def crt_loop(rows, moduli):
    """Plain Python Garner-free CRT, one coefficient at a time."""
    big_q = ntmath.prod(moduli)
    out = []
    for k in range(rows.shape[1]):
        x = 0
        for row, m in zip(rows, moduli):
            part = big_q // m
            x += int(row[k]) * part * pow(part, -1, m)
        out.append(x % big_q)
    return out


def negacyclic(a, b):
    n = len(a)
    out = [0] * n
    for i, x in enumerate(a):
        if x == 0:
            continue
        for j, y in enumerate(b):
            if i + j < n:
                out[i + j] += x * y
            else:
                out[i + j - n] -= x * y
    return out


@pytest.fixture(scope="module")
def small():
    ps = params.ParamSet(128, 3, 65537, seed=4)
    rng = np.random.default_rng(9)
    return ps, fhe.SecretKey(ps, rng), rng


def test_crt_object_arrays_match_loop(small):
    ps, _, rng = small
    rows = np.array([rng.integers(0, p, ps.n, dtype=np.uint64) for p in ps.q])
    assert [int(x) for x in ntmath.crt(rows, ps.q)] == crt_loop(rows, ps.q)


def lifted_value(ps, l, residues):
    """X' from the Bsk residues, checked against its definition."""
    bsk = ps.bsk
    rows = np.array([residues[k] for k in ps.bsk_index()])
    return [int(x) for x in ntmath.crt(rows, bsk)]


def test_fast_conversion_at_every_residue_max():
    for n, limbs in ((4096, 8), (4096, 1), (8192, 4)):
        ps = params.ParamSet(n, limbs, (1 << 32) - 1, seed=2)
        for l in range(1, limbs + 1):
            q = ntmath.prod(ps.q[:l])
            x = np.array([[qi - 1] * 8 for qi in ps.q[:l]], dtype=np.uint64)
            x = np.repeat(x, n // 8, axis=1)
            out = fhe.fast_convert(ps, l, x)
            values = set(lifted_value(ps, l, out))
            assert len(values) == 1
            value = values.pop()
            rho = 1 + Fraction(l - 1, ps.mtilde)
            assert value % q == q - 1 and value < rho * q


def test_shenoy_kumaresan_at_the_bound():
    ps = params.ParamSet(4096, 8, (1 << 32) - 1, seed=3)
    big_m = ps.M
    rng = np.random.default_rng(10)
    values = [0, 1, -1, big_m // 2 - 1, -(big_m // 2), big_m // 3, -(big_m // 3)]
    # All w_j at b_j - 1 gives the largest gamma
    top = sum((b - 1) * (big_m // b) * pow(big_m // b, -1, b) for b in ps.B) % big_m
    values += [top if 2 * top < big_m else top - big_m]
    values += [int(rng.integers(0, 1 << 62)) * int(rng.integers(0, 1 << 62)) % big_m - big_m // 2
               for _ in range(ps.n - len(values))]
    f = {k: np.array([v % ps.bsk_modulus(k) for v in values], dtype=np.uint64)
         for k in ps.bsk_index()}
    for l in (1, 4, 8):
        out = fhe.shenoy_kumaresan(ps, l, f)
        for i, qi in enumerate(ps.q[:l]):
            assert [int(x) for x in out[i]] == [v % qi for v in values]


def test_tensor_scale_and_round_exact_with_residues_at_max():
    n = 4096
    for limbs, t in ((8, (1 << 32) - 1), (3, 65537)):
        ps = params.ParamSet(n, limbs, t, seed=5)
        l = limbs
        q = ntmath.prod(ps.q[:l])
        full = np.array([[qi - 1] * n for qi in ps.q[:l]], dtype=np.uint64)
        ct = fhe.Ciphertext(full, full, ps.L - l, 0)
        trace = {}
        e_q, e_bsk = fhe.tensor(ps, ct, ct, l, trace)
        lifted = lifted_value(ps, l, trace["lifted"][0])[0]
        k = np.arange(n, dtype=object)
        base = lifted * lifted * (2 * k + 2 - n)
        h = (q - 1) // 2
        for j, scale in enumerate((1, 2, 1)):
            exact = base * scale
            s_sum = 0
            for i, qi in enumerate(ps.q[:l]):
                part = q // qi
                s_sum = s_sum + ((t * exact + h) * pow(part, -1, qi) % qi) * part
            alpha = (s_sum - (t * exact + h) % q) // q
            assert all(0 <= int(a) < l for a in alpha)
            big_f = (t * exact + h) // q - alpha
            assert all(2 * abs(int(v)) < ps.M for v in big_f)
            scaled = fhe.scale_round(ps, l, e_q[j], e_bsk[j])
            for kk in ps.bsk_index():
                mk = ps.bsk_modulus(kk)
                assert [int(x) for x in scaled[kk]] == [int(v) % mk for v in big_f]
            back = fhe.shenoy_kumaresan(ps, l, scaled)
            for i, qi in enumerate(ps.q[:l]):
                assert [int(x) for x in back[i]] == [int(v) % qi for v in big_f]


def test_multiply_path_against_full_q_schoolbook(small):
    ps, sk, rng = small
    l = ps.L
    q = ntmath.prod(ps.q[:l])
    t = ps.t
    h = (q - 1) // 2
    a = fhe.encrypt(ps, sk, rng.integers(0, t, ps.n), l, rng)
    b = fhe.encrypt(ps, sk, rng.integers(0, t, ps.n), l, rng)
    rlk = fhe.relin_key(ps, sk, l, rng)
    trace = {}
    fhe.op_ctmul(ps, a, b, rlk, trace)
    lifted = [lifted_value(ps, l, x) for x in trace["lifted"]]
    for x, poly in zip(lifted, (a.c0, a.c1, b.c0, b.c1)):
        exact = [int(v) for v in ntmath.crt(poly, ps.q[:l])]
        assert [v % q for v in x] == exact
    c0, c1, d0, d1 = lifted
    tensor = [negacyclic(c0, d0),
              [u + v for u, v in zip(negacyclic(c0, d1), negacyclic(c1, d0))],
              negacyclic(c1, d1)]
    for j, exact in enumerate(tensor):
        for i, qi in enumerate(ps.q[:l]):
            assert [int(x) for x in trace["e_q"][j][i]] == [v % qi for v in exact]
        for k in ps.bsk_index():
            mk = ps.bsk_modulus(k)
            assert [int(x) for x in trace["e_bsk"][j][k]] == [v % mk for v in exact]
        s_sum = [sum(((t * v + h) * pow(q // qi, -1, qi) % qi) * (q // qi)
                     for qi in ps.q[:l]) for v in exact]
        big_f = [(t * v + h) // q - (s - (t * v + h) % q) // q
                 for v, s in zip(exact, s_sum)]
        for i, qi in enumerate(ps.q[:l]):
            assert [int(x) for x in trace["f"][j][i]] == [v % qi for v in big_f]
