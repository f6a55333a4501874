#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : bxm_ksw mod-down vectors from the reference model
# ============================================================================
"""Write the slot image and the mod-down cases that tb_ksw replays."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from bxm_model import fhe, ntt, params  # noqa: E402

SEED = 4242
PLAIN_T = 65537
U64 = np.uint64

OPS = {"MODDOWN": 1, "MODDOWN_ADD": 2, "MODDROP": 3}


def row_of(rng, n, modulus, specials):
    """Random residues below modulus with the special values spread over the row."""
    row = np.array([rng.randrange(modulus) for _ in range(n)], dtype=U64)
    for offset, value in enumerate(specials):
        row[offset::2 * len(specials) + 1] = value
    return row


def make_case(rng, ps, op, l, i, n):
    qi = ps.q[i]
    top_p = ps.q[l - 1] if op == "MODDROP" else ps.P
    half = top_p // 2
    a = row_of(rng, n, qi, [0, qi - 1, 1, qi // 2])
    top = row_of(rng, n, top_p, [0, top_p - 1, half, half + 1, 1])
    join = row_of(rng, n, qi, [qi - 1, 0]) if op == "MODDOWN_ADD" else np.zeros(n, dtype=U64)

    rows = np.zeros((i + 1, n), dtype=U64)
    rows[i] = a
    if op == "MODDROP":
        out = fhe.mod_down(ps, l, top, rows, top_p, "DROP_INV", "DROP_MOD_Q")[i]
    else:
        out = fhe.mod_down(ps, l, top, rows, top_p, "P_INV", "P_MOD_Q")[i]
        out = ntt.addmod(out, join, qi)
    return (OPS[op], l, i, n, a, top, join, out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lmax", type=int, required=True)
    parser.add_argument("--logn-max", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(SEED)
    ps = params.ParamSet(4096, args.lmax, PLAIN_T, seed=3)
    lmax = args.lmax
    small = 4096
    plan = [
        ("MODDOWN", lmax, 0, small),
        ("MODDOWN", lmax, lmax - 1, small),
        ("MODDOWN_ADD", lmax, 1, small),
        ("MODDOWN_ADD", 1, 0, small),
        ("MODDROP", lmax, 0, small),
        ("MODDROP", lmax, lmax - 2, small),
        ("MODDROP", 2, 0, small),
        ("MODDOWN_ADD", lmax, lmax - 1, 1 << args.logn_max),
    ]
    cases = [make_case(rng, ps, *entry) for entry in plan]

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "slot.hex"), "w") as handle:
        for word in ps.image:
            handle.write("%016x\n" % int(word))
    with open(os.path.join(args.out, "cases.txt"), "w") as handle:
        handle.write("%d\n" % len(cases))
        for op, l, i, n, a, top, join, out in cases:
            handle.write("%d %d %d %d\n" % (op, l, i, n.bit_length() - 13))
            for row in (a, top, join, out):
                handle.write(" ".join("%x" % int(x) for x in row) + "\n")


if __name__ == "__main__":
    main()
