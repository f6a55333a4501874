# ============================================================================
# test_ops.py : decryption and noise bound of every operation
# ============================================================================
import numpy as np
import pytest

from bxm_model import fhe, noise, params

OPS = ("add", "sub", "ptadd", "ptmul", "ctmul", "rotate", "moddrop")


def run(ps, sk, rng, op, a, ma, g=None):
    """Runs op on a, returns (result, expected message, passes)."""
    l = a.limbs
    t = ps.t
    if op in ("add", "sub", "ctmul"):
        mb = rng.integers(0, t, ps.n)
        b = fhe.encrypt(ps, sk, mb, l, rng)
        if op == "ctmul":
            res = fhe.op_ctmul(ps, a, b, fhe.relin_key(ps, sk, l, rng))
            expected = fhe.pt_mul(ps, ma, mb)
        else:
            res = (fhe.op_add if op == "add" else fhe.op_sub)(ps, a, b)
            expected = (fhe.pt_add if op == "add" else fhe.pt_sub)(ps, ma, mb)
        est, ok = fhe.estimate(ps, op, l, a.est, b.est)
    elif op in ("ptadd", "ptmul"):
        mb = rng.integers(0, t, ps.n)
        pt = fhe.Plaintext(mb)
        if op == "ptadd":
            res = fhe.op_ptadd(ps, a, pt)
            expected = fhe.pt_add(ps, ma, mb)
        else:
            res = fhe.op_ptmul(ps, a, pt)
            expected = fhe.pt_mul(ps, ma, mb)
        est, ok = fhe.estimate(ps, op, l, a.est)
    elif op == "rotate":
        res = fhe.op_rotate(ps, a, g, fhe.galois_key(ps, sk, g, l, rng))
        expected = fhe.pt_rotate(ps, ma, g)
        est, ok = fhe.estimate(ps, op, l, a.est)
    else:
        res = fhe.op_moddrop(ps, a)
        expected = np.asarray(ma) % t
        est, ok = fhe.estimate(ps, op, l, a.est)
    res.est = est
    return res, expected, ok


def check(ps, sk, res, expected):
    m, largest = fhe.decrypt(ps, sk, res)
    assert noise.bound_holds(largest, res.est), (largest, res.est / 64)
    assert (m.astype(np.int64) == np.asarray(expected, dtype=np.int64)).all()


@pytest.mark.parametrize("op", OPS)
def test_every_operation_small_ring(op):
    ps = params.ParamSet(1024, 4, 65537, seed=21)
    rng = np.random.default_rng(22)
    sk = fhe.SecretKey(ps, rng)
    for l in range(4, 0, -1):
        if op == "moddrop" and l == 1:
            continue
        ma = rng.integers(0, ps.t, ps.n)
        a = fhe.encrypt(ps, sk, ma, l, rng)
        res, expected, ok = run(ps, sk, rng, op, a, ma, g=2 * ps.n - 1)
        if ok:
            check(ps, sk, res, expected)
        else:
            assert op in ("ctmul", "ptmul") and l <= 2


@pytest.mark.parametrize("g", [3, 5, 2 * 4096 - 1, 4097])
def test_rotation_full_size(g):
    ps = params.ParamSet(4096, 3, 257, seed=23)
    rng = np.random.default_rng(g)
    sk = fhe.SecretKey(ps, rng)
    ma = rng.integers(0, ps.t, ps.n)
    a = fhe.encrypt(ps, sk, ma, 3, rng)
    res, expected, ok = run(ps, sk, rng, "rotate", a, ma, g=g)
    assert ok
    check(ps, sk, res, expected)


def test_linear_ops_full_size_every_level():
    ps = params.ParamSet(4096, 8, (1 << 32) - 5, seed=24)
    rng = np.random.default_rng(25)
    sk = fhe.SecretKey(ps, rng)
    for l in (1, 2, 8):
        ma = rng.integers(0, ps.t, ps.n)
        a = fhe.encrypt(ps, sk, ma, l, rng)
        for op in ("add", "sub", "ptadd", "moddrop"):
            if op == "moddrop" and l == 1:
                continue
            res, expected, ok = run(ps, sk, rng, op, a, ma)
            if ok:
                check(ps, sk, res, expected)


def test_chain_keeps_the_estimate_safe():
    ps = params.ParamSet(1024, 4, 257, seed=26)
    rng = np.random.default_rng(27)
    sk = fhe.SecretKey(ps, rng)
    ma = rng.integers(0, ps.t, ps.n)
    ct = fhe.encrypt(ps, sk, ma, 4, rng)
    steps = ("ctmul", "rotate", "ptadd", "moddrop", "add", "ptmul", "sub")
    for op in steps:
        res, expected, ok = run(ps, sk, rng, op, ct, ma, g=7)
        if not ok:
            break
        check(ps, sk, res, expected)
        ct, ma = res, expected
    assert ct.limbs == 3


def test_budget_edge():
    ps = params.ParamSet(4096, 2, 65537, seed=28)
    k1, k2 = ps.noise_k(2, "add")
    edge = ps.noise_limit(2) - k1
    assert fhe.estimate(ps, "add", 2, edge - 1, 0) == (edge - 1 + k1, True)
    assert fhe.estimate(ps, "add", 2, edge, 0) == (edge + k1, False)
    assert fhe.estimate(ps, "add", 2, 0xFFFF, 0)[0] == 0xFFFF
    k1, k2 = ps.noise_k(2, "moddrop")
    assert k1 < 0 and fhe.estimate(ps, "moddrop", 2, 0, None)[0] == k2
