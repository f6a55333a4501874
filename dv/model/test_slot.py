# ============================================================================
# test_slot.py : parameter object image and per-level record
# ============================================================================
import numpy as np
import pytest

from bxm_model import crc, defs, ntmath, params

D = defs.D


@pytest.fixture(scope="module", params=[(4096, 1, 3), (8192, 4, 65537),
                                        (16384, 8, (1 << 32) - 1)])
def slot(request):
    n, limbs, t = request.param
    return params.ParamSet(n, limbs, t, psid=9, seed=31)


def test_sizes_and_sizing(slot):
    assert slot.image.size == D["BXM_SLOT_WORDS"]
    assert 1 <= slot.nb <= D["BXM_SLOT_NB_MAX"] and slot.nb <= slot.L + 2
    rho = 1 + (slot.L - 1) / slot.mtilde
    assert slot.M > 4 * slot.t * slot.n * rho * rho * ntmath.prod(slot.q)
    moduli = slot.q + [slot.P] + slot.B + [slot.msk]
    assert len(set(moduli)) == len(moduli)
    for p in moduli:
        assert (1 << 35) < p < (1 << 36) and p % (2 * slot.n) == 1
        assert ntmath.is_prime(p)


def test_info_words_and_modulus_records(slot):
    info = int(slot.image[0])
    assert defs.field(info, "SLOT_PSID") == 9
    assert defs.field(info, "SLOT_LOGN") == slot.logn
    assert defs.field(info, "SLOT_L") == slot.L
    assert defs.field(info, "SLOT_NB") == slot.nb
    assert D["BXM_SLOT_LOG_MT_MIN"] <= defs.field(info, "SLOT_LOG_MTILDE") <= D["BXM_SLOT_LOG_MT_MAX"]
    assert int(slot.image[1]) == slot.t
    for mi in range(D["BXM_MI_COUNT"]):
        base = 16 + 32 * mi
        p = slot.modulus(mi)
        record = [int(x) for x in slot.image[base:base + 32]]
        if p is None:
            assert not any(record)
            continue
        assert record[0] == p and record[1] == (1 << 76) // p and record[3] == 0


def test_level_records(slot):
    for l in range(1, slot.L + 1):
        base = 1024 + 384 * (l - 1)
        rec = [int(x) for x in slot.image[base:base + 384]]
        q = ntmath.prod(slot.q[:l])
        for i in range(8):
            if i >= l:
                assert rec[4 + i] == 0 and rec[160 + i] == 0 and rec[310 + i] == 0
                continue
            qi = slot.q[i]
            assert rec[4 + i] == (q // slot.t) % qi
            assert rec[12 + i] * (q // qi) % qi == slot.mtilde % qi
            assert rec[147 + i] * slot.P % qi == 1
            assert rec[326 + i] == slot.P % qi
            assert (rec[310 + i] + rec[318 + i]) % qi == 0
            for j, bj in enumerate(slot.B):
                assert rec[230 + 10 * i + j] == (slot.M // bj) % qi
            if i < l - 1:
                assert rec[139 + i] * slot.q[l - 1] % qi == 1
                assert rec[334 + i] == slot.q[l - 1] % qi
        for k in slot.bsk_index():
            mk = slot.bsk_modulus(k)
            assert rec[176 + k] * q % mk == 1
            assert rec[187 + k] == slot.t * rec[176 + k] % mk
            assert rec[117 + k] == q % mk
        assert rec[116] * q % slot.mtilde == slot.mtilde - 1
        assert rec[229] * slot.M % slot.msk == slot.msk - 1
        assert not any(rec[342:])
        assert all(x < (1 << 64) for x in rec)


def test_noise_words(slot):
    for l in range(1, slot.L + 1):
        for op in ("add", "ptadd", "ptmul", "ctmul", "rotate"):
            k1, k2 = slot.noise_k(l, op)
            assert k1 >= 0 and k2 >= 64
        k1, _ = slot.noise_k(l, "moddrop")
        assert (k1 < 0) == (l > 1)
        assert slot.noise_limit(l) >= (slot.noise_limit(l - 1) if l > 1 else 0)


def test_crc_of_image(slot):
    assert slot.crc() == crc.crc32c(crc.words_to_bytes(slot.image))


def test_load_result(slot):
    lmax = 8
    logn_max = 14

    def verdict(image, limbs=slot.L, crc_value=None):
        if crc_value is None:
            crc_value = crc.crc32c_words(image)
        return params.load_result(image, 9, slot.logn, limbs, crc_value,
                                  logn_max, lmax)

    def edited(index, value):
        image = slot.image.copy()
        image[index] = value
        return image

    assert verdict(slot.image) == "ok"
    assert verdict(slot.image, crc_value=slot.crc() ^ 1) == "crc"
    assert verdict(slot.image, limbs=slot.L % 8 + 1) == "field"
    assert verdict(edited(1, slot.t | (1 << 32))) == "field"
    for mi in params.used_indices(slot.L, slot.nb):
        p = slot.modulus(mi)
        mu = (1 << 76) // p
        assert verdict(edited(params.record_index(mi, 1), mu + 1)) == "barrett"
        assert verdict(edited(params.record_index(mi, 1), mu | (1 << 41))) == "barrett"
        assert verdict(edited(params.record_index(mi, 1), mu | (1 << 63))) == "barrett"
        assert verdict(edited(params.record_index(mi, 0), p | (1 << 36))) == "field"
        assert verdict(edited(params.record_index(mi, 0), p | (1 << 63))) == "field"
    # Field bounds of word 0, and FIELD ahead of BARRETT
    info = int(slot.image[0])
    logn_shift = D["BXM_SLOT_LOGN"][1]
    nb_shift = D["BXM_SLOT_NB"][1]
    assert verdict(edited(0, info & ~(0xFF << nb_shift) | ((slot.L + 3) << nb_shift))) == "field"
    assert verdict(edited(0, info & ~(0xFF << logn_shift) | (11 << logn_shift))) == "field"
    assert verdict(edited(1, 1)) == "field"
    bad_root = edited(params.record_index(params.MI_MSK, 0), slot.msk + slot.n)
    bad_root[params.record_index(0, 1)] = int(bad_root[params.record_index(0, 1)]) + 1
    assert verdict(bad_root) == "field"
    unused = [mi for mi in range(D["BXM_MI_COUNT"]) if slot.modulus(mi) is None]
    for mi in unused:
        assert verdict(edited(params.record_index(mi, 0), (1 << 64) - 1)) == "ok"
        assert verdict(edited(params.record_index(mi, 1), (1 << 64) - 1)) == "ok"
