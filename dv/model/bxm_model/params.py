# ============================================================================
# params.py : parameter sets and the slot image
# ============================================================================
import random
from fractions import Fraction

import numpy as np

from . import crc, defs, noise, ntmath

D = defs.D
WORDS = D["BXM_SLOT_WORDS"]
MOD_BASE = D["BXM_SLOT_MOD_BASE"]
MOD_STRIDE = D["BXM_SLOT_MOD_STRIDE"]
LVL_BASE = D["BXM_SLOT_LVL_BASE"]
LVL_STRIDE = D["BXM_SLOT_LVL_STRIDE"]
MI_P = D["BXM_MI_P"]
MI_B0 = D["BXM_MI_B0"]
MI_MSK = D["BXM_MI_MSK"]
BSK_MSK = D["BXM_BSK_MSK"]
BSK_COUNT = D["BXM_BSK_COUNT"]
BCONV_COLS = D["BXM_BCONV_COLS"]
MB_COLS = D["BXM_LREC_SKSC_MB_COLS"]
NB_MAX = D["BXM_SLOT_NB_MAX"]
LMAX_ALL = 8
PSI_POWERS = 14


def sksc_bound(n, t, q, l, log_mt):
    """Bound on 2 |F| + 1 for the scale-and-round output at limb count l."""
    rho = 1 + Fraction(l - 1, 1 << log_mt)
    return 4 * t * n * rho * rho * q + 2 * l + 1


class ParamSet:
    """One slot's moduli, constants and image."""

    def __init__(self, n, limbs, t, psid=1, seed=0, log_mt=16,
                 key_bound=noise.ERR_ETA, nb=None):
        assert n & (n - 1) == 0 and limbs >= 1
        self.n = n
        self.logn = n.bit_length() - 1
        self.L = limbs
        self.t = t
        self.psid = psid
        self.log_mt = log_mt
        self.mtilde = 1 << log_mt
        self.key_bound = key_bound
        self.seed = seed

        # Primes drawn from a seeded window below 2^36
        pool = ntmath.ntt_primes(2 * n, 24 + 3 * limbs, skip=seed % 7)
        random.Random(seed).shuffle(pool)
        self.q = pool[:limbs]
        self.P = pool[limbs]
        rest = pool[limbs + 1:]
        q_all = ntmath.prod(self.q)
        need = sksc_bound(n, t, q_all, limbs, log_mt)
        self.B = []
        if nb is None:
            while ntmath.prod(self.B) <= need:
                self.B.append(rest.pop(0))
        else:
            self.B = [rest.pop(0) for _ in range(nb)]
        self.msk = rest.pop(0)
        self.nb = len(self.B)
        assert self.nb <= NB_MAX
        self.M = ntmath.prod(self.B)
        self.bsk = self.B + [self.msk]
        self.image = self._build_image()

    # Modulus index tables
    def modulus(self, mi):
        if mi < len(self.q):
            return self.q[mi]
        if mi == MI_P:
            return self.P
        if MI_B0 <= mi < MI_B0 + self.nb:
            return self.B[mi - MI_B0]
        if mi == MI_MSK:
            return self.msk
        return None

    def bsk_modulus(self, k):
        if k < self.nb:
            return self.B[k]
        if k == BSK_MSK:
            return self.msk
        return None

    def bsk_index(self):
        return list(range(self.nb)) + [BSK_MSK]

    def delta(self, l):
        return ntmath.prod(self.q[:l]) // self.t

    # Level constants
    def level_words(self, l):
        rec = [0] * LVL_STRIDE
        q_list = self.q[:l]
        q = ntmath.prod(q_list)
        t = self.t
        mt = self.mtilde
        h = (q - 1) // 2

        rec[D["BXM_LREC_NOISE_LIMIT"]] = noise.limit(q, t)
        ks = {}
        for op in noise.OPS:
            if op == "moddrop" and l == 1:
                ks[op] = (0, 0)
                continue
            result_q = q // q_list[-1] if op == "moddrop" else q
            ks[op] = noise.constants(op, self.n, t, q_list, self.P,
                                     self.log_mt, self.key_bound,
                                     noise.limit(result_q, t))

        def pack(first, second):
            word = 0
            for shift, op in ((0, first), (32, second)):
                k1, k2 = ks[op]
                word |= ((k1 & 0xFFFF) | (k2 << 16)) << shift
            return word

        rec[D["BXM_LREC_NOISE_K0"]] = pack("add", "ptadd")
        rec[D["BXM_LREC_NOISE_K1"]] = pack("ptmul", "ctmul")
        rec[D["BXM_LREC_NOISE_K2"]] = pack("rotate", "moddrop")

        for i, qi in enumerate(q_list):
            part = q // qi
            rec[D["BXM_LREC_DELTA"] + i] = (q // t) % qi
            rec[D["BXM_LREC_BCONV_Y"] + i] = mt * ntmath.inv(part, qi) % qi
            for k in self.bsk_index():
                mk = self.bsk_modulus(k)
                rec[D["BXM_LREC_BCONV_MAT"] + BCONV_COLS * i + k] = part % mk
            rec[D["BXM_LREC_BCONV_MAT"] + BCONV_COLS * i + BCONV_COLS - 1] = \
                part % mt
            if i < l - 1:
                rec[D["BXM_LREC_DROP_INV"] + i] = ntmath.inv(q_list[-1], qi)
                rec[D["BXM_LREC_DROP_MOD_Q"] + i] = q_list[-1] % qi
            rec[D["BXM_LREC_P_INV"] + i] = ntmath.inv(self.P, qi)
            rec[D["BXM_LREC_P_MOD_Q"] + i] = self.P % qi
            rec[D["BXM_LREC_SKSC_TW"] + i] = t * ntmath.inv(part, qi) % qi
            rec[D["BXM_LREC_SKSC_HW"] + i] = h * ntmath.inv(part, qi) % qi
            for j, bj in enumerate(self.B):
                rec[D["BXM_LREC_SKSC_MB_Q"] + MB_COLS * i + j] = \
                    (self.M // bj) % qi
            rec[D["BXM_LREC_SKSC_M_Q"] + i] = self.M % qi
            rec[D["BXM_LREC_SKSC_NM_Q"] + i] = (-self.M) % qi

        rec[D["BXM_LREC_NEG_QINV_MT"]] = (-ntmath.inv(q, mt)) % mt
        for k in self.bsk_index():
            mk = self.bsk_modulus(k)
            rec[D["BXM_LREC_Q_MOD_BSK"] + k] = q % mk
            rec[D["BXM_LREC_MTINV_BSK"] + k] = ntmath.inv(mt, mk)
            rec[D["BXM_LREC_SKSC_QINV"] + k] = ntmath.inv(q, mk)
            rec[D["BXM_LREC_SKSC_TQINV"] + k] = t * ntmath.inv(q, mk) % mk
            rec[D["BXM_LREC_SKSC_HQINV"] + k] = h * ntmath.inv(q, mk) % mk

        for j, bj in enumerate(self.B):
            rec[D["BXM_LREC_SKSC_MBINV"] + j] = ntmath.inv(self.M // bj, bj)
            rec[D["BXM_LREC_SKSC_BINV_MSK"] + j] = ntmath.inv(bj, self.msk)
        rec[D["BXM_LREC_SKSC_NMINV_MSK"]] = (-ntmath.inv(self.M, self.msk)) \
            % self.msk
        return rec

    def _build_image(self):
        words = [0] * WORDS
        words[D["BXM_SLOT_W_INFO"]] = (
            defs.put("SLOT_PSID", self.psid) | defs.put("SLOT_LOGN", self.logn)
            | defs.put("SLOT_L", self.L) | defs.put("SLOT_NB", self.nb)
            | defs.put("SLOT_LOG_MTILDE", self.log_mt))
        words[D["BXM_SLOT_W_T"]] = self.t

        for mi in range(D["BXM_MI_COUNT"]):
            p = self.modulus(mi)
            if p is None:
                continue
            base = record_index(mi)
            psi = ntmath.psi_of(p, self.n)
            psi_inv = ntmath.inv(psi, p)
            words[base + D["BXM_MREC_P"]] = p
            words[base + D["BXM_MREC_MU"]] = ntmath.barrett_mu(p)
            words[base + D["BXM_MREC_NINV"]] = ntmath.inv(self.n, p)
            for k in range(PSI_POWERS):
                words[base + D["BXM_MREC_PSI_FWD"] + k] = pow(psi, 1 << k, p)
                words[base + D["BXM_MREC_PSI_INV"] + k] = pow(psi_inv, 1 << k, p)

        for l in range(1, self.L + 1):
            base = LVL_BASE + LVL_STRIDE * (l - 1)
            words[base:base + LVL_STRIDE] = self.level_words(l)
        return np.array(words, dtype=np.uint64)

    # Reads of the slot image, so the model uses exactly what it ships
    def lrec(self, l, name, index=0):
        return int(self.image[LVL_BASE + LVL_STRIDE * (l - 1)
                              + D["BXM_LREC_" + name] + index])

    def noise_k(self, l, op):
        word_name, half = {
            "add": ("NOISE_K0", 0), "sub": ("NOISE_K0", 0),
            "ptadd": ("NOISE_K0", 1), "ptmul": ("NOISE_K1", 0),
            "ctmul": ("NOISE_K1", 1), "rotate": ("NOISE_K2", 0),
            "moddrop": ("NOISE_K2", 1)}[op]
        word = self.lrec(l, word_name) >> (32 * half)
        k1 = word & 0xFFFF
        if k1 & 0x8000:
            k1 -= 0x10000
        return k1, (word >> 16) & 0xFFFF

    def noise_limit(self, l):
        return self.lrec(l, "NOISE_LIMIT") & 0xFFFF

    def crc(self):
        return crc.crc32c_words(self.image)


# ----------------------------------------------------------------------------
# Load checks
# ----------------------------------------------------------------------------
def record_index(mi, word=0):
    return MOD_BASE + MOD_STRIDE * mi + word


def used_indices(limbs, nb):
    return list(range(limbs)) + [MI_P] + list(range(MI_B0, MI_B0 + nb)) + [MI_MSK]


def load_result(body, psid, logn, limbs, crc_value, logn_max, lmax):
    """RESULT name of a load whose header passes, first failing check wins."""
    words = [int(word) for word in body]
    if crc_value != crc.crc32c_words(body):
        return "crc"

    # Fields of words 0 and 1
    info = words[D["BXM_SLOT_W_INFO"]]
    body_logn = defs.field(info, "SLOT_LOGN")
    body_l = defs.field(info, "SLOT_L")
    nb = defs.field(info, "SLOT_NB")
    log_mt = defs.field(info, "SLOT_LOG_MTILDE")
    t = words[D["BXM_SLOT_W_T"]]
    if not (D["BXM_SLOT_LOGN_MIN"] <= body_logn <= logn_max
            and 1 <= body_l <= lmax
            and D["BXM_SLOT_NB_MIN"] <= nb <= body_l + 2
            and D["BXM_SLOT_LOG_MT_MIN"] <= log_mt <= D["BXM_SLOT_LOG_MT_MAX"]
            and D["BXM_SLOT_T_MIN"] <= t < (1 << 32)
            and defs.field(info, "SLOT_PSID") == psid
            and body_logn == logn and body_l == limbs):
        return "field"

    # Used moduli, whole words
    used = used_indices(body_l, nb)
    low = 1 << D["BXM_MOD_MIN_EXP"]
    for mi in used:
        p = words[record_index(mi, D["BXM_MREC_P"])]
        if not (low < p < 2 * low and p % (2 << body_logn) == 1):
            return "field"
    for mi in used:
        p = words[record_index(mi, D["BXM_MREC_P"])]
        if words[record_index(mi, D["BXM_MREC_MU"])] != ntmath.barrett_mu(p):
            return "barrett"
    return "ok"
