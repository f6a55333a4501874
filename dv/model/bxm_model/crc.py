# ============================================================================
# crc.py : CRC-32C, bytewise and vectorised over 64-bit words
# ============================================================================
import functools

import numpy as np

POLY = 0x82F63B78
U32 = np.uint32


def _table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ POLY if crc & 1 else crc >> 1
        table.append(crc)
    return np.array(table, dtype=U32)


TABLE = _table()
_TABLE_LIST = [int(x) for x in TABLE]


def raw_bytes(data, crc=0):
    for byte in data:
        crc = _TABLE_LIST[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc


def crc32c(data):
    return raw_bytes(data, 0xFFFFFFFF) ^ 0xFFFFFFFF


# Zero-byte shift operators as four byte tables
def _zero_byte(state):
    return TABLE[state & U32(0xFF)] ^ (state >> U32(8))


def _apply(op, state):
    state = np.asarray(state, dtype=U32)
    return (op[0][state & U32(0xFF)] ^ op[1][(state >> U32(8)) & U32(0xFF)]
            ^ op[2][(state >> U32(16)) & U32(0xFF)] ^ op[3][state >> U32(24)])


def _basis():
    values = np.arange(256, dtype=U32)
    return [values << U32(8 * k) for k in range(4)]


@functools.lru_cache(maxsize=None)
def shift_op(nbytes_log2):
    """Tables for x^(8 2^k) mod G applied to a raw CRC state."""
    if nbytes_log2 == 0:
        return tuple(_zero_byte(b) for b in _basis())
    half = shift_op(nbytes_log2 - 1)
    return tuple(_apply(half, _apply(half, b)) for b in _basis())


def shift(state, nbytes):
    """Raw CRC state followed by nbytes zero bytes."""
    state = np.asarray(state, dtype=U32)
    k = 0
    while nbytes:
        if nbytes & 1:
            state = _apply(shift_op(k), state)
        nbytes >>= 1
        k += 1
    return state


def raw_words(words):
    """Raw CRC (seed 0) of each 64-bit little-endian word."""
    words = np.asarray(words, dtype=np.uint64)
    state = np.zeros(words.shape, dtype=U32)
    for k in range(8):
        byte = ((words >> np.uint64(8 * k)) & np.uint64(0xFF)).astype(U32)
        state = _zero_byte(state ^ byte)
    return state


def crc32c_words(words):
    """CRC-32C of a body of 64-bit words stored little-endian."""
    words = np.asarray(words, dtype=np.uint64).ravel()
    count = len(words)
    if count == 0:
        return 0
    size = 1
    while size < count:
        size *= 2
    state = np.zeros(size, dtype=U32)
    state[size - count:] = raw_words(words)

    level = 3
    while len(state) > 1:
        pairs = state.reshape(-1, 2)
        state = _apply(shift_op(level), pairs[:, 0]) ^ pairs[:, 1]
        level += 1

    seed = shift(U32(0xFFFFFFFF), 8 * count)
    return int(state[0] ^ seed ^ U32(0xFFFFFFFF))


def words_to_bytes(words):
    return np.asarray(words, dtype="<u8").tobytes()
