#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : bxm_auto unit vectors from the reference model
# ============================================================================
"""Write the automorphism cases that tb_auto replays."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from bxm_model import fhe, ntmath  # noqa: E402

SEED = 20261
RANDOM_G = 3


def residues(rng, n, p):
    """Random residues with zeros and p - 1 mixed in."""
    row = np.array([rng.randrange(p) for _ in range(n)], dtype=np.uint64)
    for k in range(0, n, 7):
        row[k] = 0
    for k in range(3, n, 11):
        row[k] = p - 1
    return row


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logn-max", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(SEED)
    cases = []
    for logn in range(12, args.logn_max + 1):
        n = 1 << logn
        p = ntmath.ntt_primes(2 * n, 1 + rng.randrange(4))[-1]
        elements = [1, 3, 2 * n - 1] + [2 * rng.randrange(n) + 1 for _ in range(RANDOM_G)]
        for g in elements:
            row = residues(rng, n, p)
            cases.append((logn - 12, g, p, row, fhe.automorph(row, g, p)))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "cases.txt"), "w") as handle:
        handle.write("%d\n" % len(cases))
        for code, g, p, row, image in cases:
            handle.write("%d %x %x\n" % (code, g, p))
            handle.write(" ".join("%x" % int(x) for x in row) + "\n")
            handle.write(" ".join("%x" % int(x) for x in image) + "\n")


if __name__ == "__main__":
    main()
