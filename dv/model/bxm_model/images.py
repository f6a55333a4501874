# ============================================================================
# images.py : headers, commands, completions and memory images
# ============================================================================
import numpy as np

from . import crc, defs

D = defs.D
HDR_WORDS = 8


def header(obj_type, psid, logn, limbs, level, body, noise=0, galois=0,
           crc_value=None, length=None):
    body = np.asarray(body, dtype=np.uint64)
    if crc_value is None:
        crc_value = crc.crc32c_words(body)
    if length is None:
        length = 8 * body.size
    words = [0] * HDR_WORDS
    words[0] = (defs.put("HDR_MAGIC", D["BXM_MAGIC"])
                | defs.put("HDR_TYPE", obj_type) | defs.put("HDR_PSID", psid)
                | defs.put("HDR_LOGN", logn))
    words[1] = (defs.put("HDR_LIMBS", limbs) | defs.put("HDR_LEVEL", level)
                | defs.put("HDR_GALOIS", galois))
    words[2] = defs.put("HDR_NOISE", noise)
    words[3] = defs.put("HDR_CRC", crc_value)
    words[4] = length
    return words


def command(opcode, slot, tag, a=0, b=0, key=0, result=0, galois=0,
            barrier=0, reserved=None):
    words = [0] * 8
    words[0] = (defs.put("CMD_OPCODE", opcode) | defs.put("CMD_SLOT", slot)
                | (barrier << D["BXM_CMD_BARRIER"]) | defs.put("CMD_TAG", tag)
                | defs.put("CMD_GALOIS", galois))
    words[D["BXM_CMD_WORD_A"]] = a
    words[D["BXM_CMD_WORD_B"]] = b
    words[D["BXM_CMD_WORD_KEY"]] = key
    words[D["BXM_CMD_WORD_RES"]] = result
    if reserved:
        for index, value in reserved.items():
            words[index] |= value
    return words


def completion(tag, status, phase, noise):
    return [defs.put("CPL_TAG", tag) | defs.put("CPL_STATUS", status)
            | (phase << D["BXM_CPL_PHASE"]) | defs.put("CPL_NOISE", noise), 0]


class Memory:
    """Sparse card memory as segments of 64-bit words."""

    def __init__(self):
        self.segments = []

    def put(self, address, words):
        assert address % 8 == 0
        self.segments.append((address, np.asarray(words, dtype=np.uint64).ravel()))

    def word_at(self, address):
        for base, words in reversed(self.segments):
            if base <= address < base + 8 * words.size:
                return int(words[(address - base) // 8])
        return None

    def write(self, path, comment=None):
        with open(path, "wb") as handle:
            if comment:
                handle.write(("# " + comment + "\n").encode())
            for base, words in self.segments:
                handle.write("@{:x}\n".format(base).encode())
                handle.write(hex_lines(words))


def hex_lines(words):
    """Words as 16-digit hex lines, vectorised."""
    words = np.asarray(words, dtype=np.uint64)
    if words.size == 0:
        return b""
    text = np.frombuffer(words.astype(">u8").tobytes().hex().encode(), dtype="S1")
    text = text.reshape(words.size, 16)
    newline = np.full((words.size, 1), b"\n", dtype="S1")
    return np.hstack([text, newline]).tobytes()
