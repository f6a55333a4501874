# ============================================================================
# test_corners.py : result decryption check and corner-case writers
# ============================================================================
import numpy as np
import pytest

from bxm_model import cases, corners, fhe, params


def test_ntt_product_matches_schoolbook():
    ps = params.ParamSet(1024, 2, (1 << 32) - 5, seed=31)
    rng = np.random.default_rng(32)
    a = rng.integers(0, ps.t, ps.n)
    b = rng.integers(0, ps.t, ps.n)
    assert (fhe.pt_mul_ntt(ps, a, b) == fhe.pt_mul(ps, a, b)).all()


def test_check_result_catches_message_and_estimate():
    ps = params.ParamSet(1024, 2, 65537, seed=33)
    rng = np.random.default_rng(34)
    sk = fhe.SecretKey(ps, rng)
    a = fhe.encrypt(ps, sk, rng.integers(0, ps.t, ps.n), 2, rng)
    b = fhe.encrypt(ps, sk, rng.integers(0, ps.t, ps.n), 2, rng)
    res = fhe.op_add(ps, a, b)
    res.est, ok = fhe.estimate(ps, "add", 2, a.est, b.est)
    assert ok
    fhe.check_result(ps, res)
    res.msg = res.msg.copy()
    res.msg[7] = (res.msg[7] + 1) % ps.t
    with pytest.raises(AssertionError):
        fhe.check_result(ps, res)
    res.msg[7] = (res.msg[7] - 1) % ps.t
    res.est = 0
    with pytest.raises(AssertionError):
        fhe.check_result(ps, res)
    res.msg = None
    with pytest.raises(AssertionError):
        fhe.check_result(ps, res)


def test_residues_at_q_minus_one_encrypt_zero():
    ps = params.ParamSet(1024, 3, 65537, seed=35)
    sk = fhe.SecretKey(ps, np.random.default_rng(36))
    rows = np.array([[q - 1] * ps.n for q in ps.q], dtype=np.uint64)
    m, largest = fhe.decrypt(ps, sk, fhe.Ciphertext(rows, rows, 0, 0))
    assert not m.any() and largest <= ps.n + 1


def test_sum_elements():
    assert corners.sum_elements(4096)[:3] == [5, 25, 625]
    assert len(corners.sum_elements(4096)) == 12
    assert corners.sum_elements(4096)[-1] == 8191
    for n in (4096, 8192, 16384):
        assert all(g % 2 == 1 and g < 2 * n for g in corners.rotation_elements(n))


@pytest.mark.parametrize("name", ["ctmul_max_residue", "abort_key_range",
                                  "chain_equality"])
def test_corner_folder(tmp_path, name):
    assert cases.main([name, "--build", "small", "--out",
                       str(tmp_path / name)]) == 0
    script = (tmp_path / name / "script.txt").read_text()
    assert "expect_mem" in script


def test_corner_names_listed():
    for build in ("small", "large"):
        listed = cases.names(build)
        assert set(corners.GENERATORS) <= set(listed)
        assert len(listed) == len(set(listed))
