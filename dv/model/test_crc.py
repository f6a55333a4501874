# ============================================================================
# test_crc.py : CRC-32C vectors and transfer-order combination
# ============================================================================
import numpy as np

from bxm_model import crc


def test_known_vectors():
    assert crc.crc32c(b"123456789") == 0xE3069283
    assert crc.crc32c(bytes(32)) == 0x8A9136AA
    assert crc.crc32c(b"\xff" * 32) == 0x62A8AB43
    assert crc.crc32c(bytes(range(32))) == 0x46DD794E
    assert crc.crc32c(bytes(range(31, -1, -1))) == 0x113FDB5C


def test_word_version_matches_bytewise():
    rng = np.random.default_rng(5)
    for count in (1, 2, 3, 7, 64, 1000, 4097):
        words = rng.integers(0, 1 << 63, count, dtype=np.uint64)
        assert crc.crc32c_words(words) == crc.crc32c(crc.words_to_bytes(words))


def test_transfers_in_any_order():
    rng = np.random.default_rng(6)
    words = rng.integers(0, 1 << 63, 4096, dtype=np.uint64)
    data = crc.words_to_bytes(words)
    cuts = sorted(set(int(x) * 64 for x in rng.integers(1, len(data) // 64, 30)))
    pieces = list(zip([0] + cuts, cuts + [len(data)]))
    rng.shuffle(pieces)
    total = 0
    for lo, hi in pieces:
        seed = 0xFFFFFFFF if lo == 0 else 0
        raw = crc.raw_bytes(data[lo:hi], seed)
        total ^= int(crc.shift(np.uint32(raw), len(data) - hi))
    assert total ^ 0xFFFFFFFF == crc.crc32c(data)
