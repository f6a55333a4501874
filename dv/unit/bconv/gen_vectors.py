#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : bxm_bconv unit vectors from the reference model
# ============================================================================
"""Write the slot images and the micro-op list that tb_bconv replays.

Expected rows come from the reference model's fast conversion. Every row is
also checked against a plain big-integer CRT computation of
X' = (z + q r) / m~, so a fault in the model's tables is caught here.
"""

import argparse
import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
from bxm_model import fhe, params  # noqa: E402

N = 4096
# Two slots: the smallest m~ with a small t, the largest m~ with the largest t
SLOTS = [
    {"log_mt": 8, "t": 65537, "seed": 3},
    {"log_mt": 35, "t": (1 << 32) - 5, "seed": 5},
]
KINDS = ["qm1", "ymax", "edge", "rand"]
CRT_SAMPLE = 192


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def make_input(rng, ps, l, kind, n):
    q_list = ps.q[:l]
    q = 1
    for qi in q_list:
        q *= qi
    if kind == "qm1":
        return np.array([[qi - 1] * n for qi in q_list], dtype=np.uint64)
    if kind == "ymax":
        # y_i = q_i - 1 for every limb gives the largest z
        rows = []
        for i, qi in enumerate(q_list):
            y_coef = ps.lrec(l, "BCONV_Y", i)
            rows.append([(qi - 1) * pow(y_coef, -1, qi) % qi] * n)
        return np.array(rows, dtype=np.uint64)
    if kind == "edge":
        picks = [0, 1, 2, q - 1, q - 2, (q - 1) // 2, (q + 1) // 2, q // 3]
        values = [rng.choice(picks) if rng.random() < 0.75 else rng.randrange(q)
                  for _ in range(n)]
        return np.array([[v % qi for v in values] for qi in q_list], dtype=np.uint64)
    return np.array([[rng.randrange(qi) for _ in range(n)] for qi in q_list],
                    dtype=np.uint64)


# ----------------------------------------------------------------------------
# Independent CRT check
# ----------------------------------------------------------------------------
def crt_check(ps, l, x, out, columns):
    q_list = ps.q[:l]
    q = 1
    for qi in q_list:
        q *= qi
    mt = ps.mtilde
    q_inv_mt = pow(q, -1, mt)
    for c in columns:
        value = 0
        z = 0
        for i, qi in enumerate(q_list):
            part = q // qi
            xi = int(x[i][c])
            value += xi * part * pow(part, -1, qi)
            z += (xi * mt * pow(part, -1, qi) % qi) * part
        value %= q
        assert value % q_list[0] == int(x[0][c])
        r = (-z * q_inv_mt) % mt
        assert (z + q * r) % mt == 0
        lifted = (z + q * r) // mt
        assert lifted % q == value
        assert lifted * mt < q * (mt + l - 1)
        for k in ps.bsk_index():
            expect = lifted % ps.bsk_modulus(k)
            if int(out[k][c]) != expect:
                raise SystemExit("model and CRT disagree: l=%d coef %d k %d" % (l, c, k))


# ----------------------------------------------------------------------------
# Case list
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lmax", type=int, required=True)
    parser.add_argument("--logn-max", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    sets = [params.ParamSet(N, args.lmax, s["t"], seed=s["seed"], log_mt=s["log_mt"])
            for s in SLOTS]

    cases = []
    for l in range(1, args.lmax + 1):
        cases.append((0, l, 0, "rand"))
    cases.append((0, args.lmax, 0, "qm1"))
    cases.append((0, args.lmax, 0, "ymax"))
    for l in range(1, args.lmax + 1):
        cases.append((1, l, 0, KINDS[(l - 1) % len(KINDS)]))
    if args.logn_max >= 13:
        cases.append((1, args.lmax, 1, "rand"))
        cases.append((1, args.lmax, 1, "ymax"))

    words = [len(cases)]
    for slot, l, logn, kind in cases:
        ps = sets[slot]
        n = N << logn
        x = make_input(rng, ps, l, kind, n)
        # The model works on rows of the slot's N, so longer rows go in pieces
        pieces = [fhe.fast_convert(ps, l, x[:, start:start + N]) for start in range(0, n, N)]
        out = {k: np.concatenate([piece[k] for piece in pieces]) for k in ps.bsk_index()}
        # Uniform rows need only a few columns, the others a random sample
        if kind in ("qm1", "ymax"):
            columns = range(8)
        else:
            columns = rng.sample(range(n), CRT_SAMPLE)
        crt_check(ps, l, x, out, columns)
        order = ps.bsk_index()
        words += [slot, l, logn, len(order)]
        words += [int(v) for v in x.ravel()]
        for k in order:
            words += [int(v) for v in out[k]]

    with open(os.path.join(args.out, "slots.hex"), "w") as handle:
        for ps in sets:
            handle.write("\n".join("%016x" % int(v) for v in ps.image))
            handle.write("\n")
    with open(os.path.join(args.out, "cases.hex"), "w") as handle:
        handle.write("\n".join("%016x" % v for v in words))
        handle.write("\n")
    print("%d cases, %d words" % (len(cases), len(words)))


if __name__ == "__main__":
    main()
