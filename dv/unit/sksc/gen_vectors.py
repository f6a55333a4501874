#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : bxm_sksc unit vectors from the reference model
# ============================================================================
"""Write the slot images and the micro-op list that tb_sksc replays.

Expected rows at 36 bits come from the reference model's scale-and-round
and Shenoy-Kumaresan functions. Rows made from a consistent integer E are
also checked against a big-integer computation of F = floor((t E + h)/q)
minus alpha. A third slot image holds a toy parameter set of three primes
below 2^10 for the exhaustive run at MW = 10, whose expected values the
bench computes itself.
"""

import argparse
import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
from bxm_model import defs, fhe, params  # noqa: E402

D = defs.D
N = 4096
SLOTS = [
    {"log_mt": 8, "t": 65537, "seed": 3},
    {"log_mt": 35, "t": (1 << 32) - 5, "seed": 5},
]
KINDS = ["bound", "pm1", "edge", "rand"]
CRT_SAMPLE = 128

# Toy set at MW = 10: q_0, b_0 and m_sk, every one in (2^9, 2^10)
TOY_MW = 10
TOY_Q = 541
TOY_B = 523
TOY_MSK = 521
TOY_T = 3


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def product(values):
    result = 1
    for value in values:
        result *= value
    return result


def e_bound(ps, l):
    """Largest tensor magnitude the specification allows at limb count l."""
    q = product(ps.q[:l])
    rho_num = ps.mtilde + l - 1
    return 2 * ps.n * q * q * rho_num * rho_num // (ps.mtilde * ps.mtilde)


def residues(ps, l, values):
    rows_q = [[v % qi for v in values] for qi in ps.q[:l]]
    rows_b = [[v % ps.bsk_modulus(k) for v in values] for k in ps.bsk_index()]
    return rows_q, rows_b


def make_input(rng, ps, l, kind, n):
    """Returns residue rows and the integers behind them, or None."""
    bound = e_bound(ps, l)
    if kind == "pm1":
        rows_q = [[qi - 1] * n for qi in ps.q[:l]]
        rows_b = [[ps.bsk_modulus(k) - 1] * n for k in ps.bsk_index()]
        return rows_q, rows_b, None
    if kind == "bound":
        picks = [bound, -bound, bound - 1, -bound + 1]
        values = [rng.choice(picks) if rng.random() < 0.5 else rng.randrange(-bound, bound + 1)
                  for _ in range(n)]
    elif kind == "edge":
        q = product(ps.q[:l])
        picks = [0, 1, -1, q // 2, -(q // 2), (q - 1) // 2, q, -q, q * ps.t]
        values = [rng.choice(picks) if rng.random() < 0.5 else rng.randrange(-bound, bound + 1)
                  for _ in range(n)]
    else:
        values = [rng.randrange(-bound, bound + 1) for _ in range(n)]
    rows_q, rows_b = residues(ps, l, values)
    return rows_q, rows_b, values


# ----------------------------------------------------------------------------
# Independent check: F = floor((t E + h) / q) - alpha
# ----------------------------------------------------------------------------
def crt_check(ps, l, values, out, columns):
    q_list = ps.q[:l]
    q = product(q_list)
    h = (q - 1) // 2
    t = ps.t
    M = product(ps.B)
    for c in columns:
        e = values[c]
        total = 0
        for qi in q_list:
            part = q // qi
            s = ((e % qi) * t * pow(part, -1, qi) + h * pow(part, -1, qi)) % qi
            total += s * part
        alpha, rest = divmod(total - (t * e + h) % q, q)
        assert rest == 0 and 0 <= alpha < l
        f_value = (t * e + h) // q - alpha
        assert 2 * abs(f_value) < M
        for i, qi in enumerate(q_list):
            if int(out[i][c]) != f_value % qi:
                raise SystemExit("model and CRT disagree: l=%d coef %d limb %d" % (l, c, i))


# ----------------------------------------------------------------------------
# Toy slot image
# ----------------------------------------------------------------------------
def toy_image():
    words = [0] * D["BXM_SLOT_WORDS"]
    words[D["BXM_SLOT_W_INFO"]] = (1 << 16) | (1 << 24) | (8 << 32) | (12 << 8)
    words[D["BXM_SLOT_W_T"]] = TOY_T
    shift = 2 * TOY_MW + 4
    for mi, p in ((0, TOY_Q), (D["BXM_MI_B0"], TOY_B), (D["BXM_MI_MSK"], TOY_MSK)):
        base = D["BXM_SLOT_MOD_BASE"] + D["BXM_SLOT_MOD_STRIDE"] * mi
        words[base + D["BXM_MREC_P"]] = p
        words[base + D["BXM_MREC_MU"]] = (1 << shift) // p
    q = TOY_Q
    h = (q - 1) // 2
    M = TOY_B
    lvl = D["BXM_SLOT_LVL_BASE"]
    words[lvl + D["BXM_LREC_SKSC_TW"]] = TOY_T % q
    words[lvl + D["BXM_LREC_SKSC_HW"]] = h % q
    bsk = {0: TOY_B, D["BXM_BSK_MSK"]: TOY_MSK}
    for k, mk in bsk.items():
        words[lvl + D["BXM_LREC_BCONV_MAT"] + k] = 1 % mk
        words[lvl + D["BXM_LREC_SKSC_QINV"] + k] = pow(q, -1, mk)
        words[lvl + D["BXM_LREC_SKSC_TQINV"] + k] = TOY_T * pow(q, -1, mk) % mk
        words[lvl + D["BXM_LREC_SKSC_HQINV"] + k] = h * pow(q, -1, mk) % mk
    words[lvl + D["BXM_LREC_SKSC_MBINV"]] = 1
    words[lvl + D["BXM_LREC_SKSC_BINV_MSK"]] = pow(TOY_B, -1, TOY_MSK)
    words[lvl + D["BXM_LREC_SKSC_NMINV_MSK"]] = (-pow(M, -1, TOY_MSK)) % TOY_MSK
    words[lvl + D["BXM_LREC_SKSC_MB_Q"]] = 1
    words[lvl + D["BXM_LREC_SKSC_M_Q"]] = M % q
    words[lvl + D["BXM_LREC_SKSC_NM_Q"]] = (-M) % q
    return words


# ----------------------------------------------------------------------------
# Case list
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lmax", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    sets = [params.ParamSet(N, args.lmax, s["t"], seed=s["seed"], log_mt=s["log_mt"])
            for s in SLOTS]

    cases = []
    for l in range(1, args.lmax + 1):
        cases.append((0, l, "rand"))
    cases.append((0, args.lmax, "pm1"))
    cases.append((0, args.lmax, "bound"))
    for l in range(1, args.lmax + 1):
        cases.append((1, l, KINDS[(l - 1) % len(KINDS)]))

    words = [len(cases)]
    for slot, l, kind in cases:
        ps = sets[slot]
        rows_q, rows_b, values = make_input(rng, ps, l, kind, N)
        e_q = np.array(rows_q, dtype=np.uint64)
        e_b = np.array(rows_b, dtype=np.uint64)
        scaled = fhe.scale_round(ps, l, e_q, {k: e_b[j] for j, k in enumerate(ps.bsk_index())})
        out = fhe.shenoy_kumaresan(ps, l, scaled)
        if values is not None:
            crt_check(ps, l, values, out, rng.sample(range(N), CRT_SAMPLE))
        words += [slot, l, 0, ps.nb + 1]
        words += [int(v) for v in e_q.ravel()]
        words += [int(v) for v in e_b.ravel()]
        words += [int(v) for v in out.ravel()]

    with open(os.path.join(args.out, "slots.hex"), "w") as handle:
        for image in [ps.image for ps in sets] + [toy_image()]:
            handle.write("\n".join("%016x" % int(v) for v in image))
            handle.write("\n")
    with open(os.path.join(args.out, "cases.hex"), "w") as handle:
        handle.write("\n".join("%016x" % v for v in words))
        handle.write("\n")
    with open(os.path.join(args.out, "toy.hex"), "w") as handle:
        handle.write("\n".join("%016x" % v for v in (TOY_Q, TOY_B, TOY_MSK, TOY_T)))
        handle.write("\n")
    print("%d cases, %d words" % (len(cases), len(words)))


if __name__ == "__main__":
    main()
