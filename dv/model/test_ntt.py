# ============================================================================
# test_ntt.py : NTT order and values against galois
# ============================================================================
import galois
import numpy as np
import pytest

from bxm_model import ntmath, ntt, params


@pytest.fixture(scope="module")
def slot():
    return params.ParamSet(4096, 8, (1 << 32) - 5, seed=11)


def test_forward_matches_galois_on_every_prime(slot):
    rng = np.random.default_rng(1)
    n = slot.n
    order = ntt.brv_table(n)
    moduli = [slot.modulus(mi) for mi in range(20) if slot.modulus(mi)]
    assert len(moduli) == slot.L + 1 + slot.nb + 1
    for p in moduli:
        assert galois.primitive_root(p) == ntmath.primitive_root(p)
        a = rng.integers(0, p, n, dtype=np.uint64)
        psi = ntmath.psi_of(p, n)
        twisted = [int(x) * pow(psi, i, p) % p for i, x in enumerate(a)]
        reference = np.array(galois.ntt(twisted, size=n, modulus=p), dtype=object)
        ours = ntt.ntt(a, p)
        assert [int(x) for x in ours] == [int(x) for x in reference[order]], p


def test_inverse_round_trip_and_scaling(slot):
    rng = np.random.default_rng(2)
    for p in slot.q + [slot.P]:
        a = rng.integers(0, p, slot.n, dtype=np.uint64)
        assert (ntt.intt(ntt.ntt(a, p), p) == a).all()
        assert (ntt.ntt(a, p) < np.uint64(p)).all()


def test_position_is_evaluation_point():
    n = 64
    p = ntmath.ntt_primes(2 * n, 1)[0]
    rng = np.random.default_rng(3)
    a = rng.integers(0, p, n, dtype=np.uint64)
    psi = ntmath.psi_of(p, n)
    out = ntt.ntt(a, p)
    for j in range(n):
        point = pow(psi, 2 * ntt.brv(j, 6) + 1, p)
        assert int(out[j]) == sum(int(x) * pow(point, i, p) for i, x in enumerate(a)) % p


def test_product_is_negacyclic():
    n = 128
    p = ntmath.ntt_primes(2 * n, 1)[0]
    rng = np.random.default_rng(4)
    a = rng.integers(0, p, n, dtype=np.uint64)
    b = rng.integers(0, p, n, dtype=np.uint64)
    expected = [0] * n
    for i in range(n):
        for j in range(n):
            term = int(a[i]) * int(b[j])
            if i + j < n:
                expected[i + j] += term
            else:
                expected[i + j - n] -= term
    assert [int(x) for x in ntt.polymul(a, b, p)] == [x % p for x in expected]


def test_slot_twiddle_seeds(slot):
    for mi in range(20):
        p = slot.modulus(mi)
        if p is None:
            continue
        base = 16 + 32 * mi
        psi = ntmath.psi_of(p, slot.n)
        assert int(slot.image[base + 4]) == psi
        assert int(slot.image[base + 4 + 12]) == p - 1   # psi^N = -1
        assert int(slot.image[base + 18]) * psi % p == 1
        assert int(slot.image[base + 2]) * slot.n % p == 1
