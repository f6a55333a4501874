#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : bxm_mmul unit vectors from plain Python integers
# ============================================================================
"""Write the slot image and the micro-op list that tb_mmul replays."""

import argparse
import os
import random

# ----------------------------------------------------------------------------
# Slot layout (rtl/include/bxm_defs.vh)
# ----------------------------------------------------------------------------
SLOT_WORDS = 4096
MOD_BASE = 16
MOD_STRIDE = 32
MREC_P = 0
MREC_MU = 1
LVL_BASE = 1024
LVL_STRIDE = 384
LREC_DELTA = 4

OPS = {"ADD": 0, "SUB": 1, "PTADD": 2, "COPY": 3, "MUL": 4, "TENSOR": 5, "KEYMAC": 6}

# Smallest and largest legal primes, then random legal ones (p = 1 mod 2^15)
PRIMES = [0x800008001, 0xFFFF00001, 0xC497D0001, 0x8C78A0001]
PLAIN_T = 65537


def build_slot(limbs):
    slot = [0] * SLOT_WORDS
    for mi, p in enumerate(PRIMES):
        base = MOD_BASE + mi * MOD_STRIDE
        slot[base + MREC_P] = p
        slot[base + MREC_MU] = (1 << 76) // p
    q = 1
    for p in PRIMES[:limbs]:
        q *= p
    for l in range(1, limbs + 1):
        q_l = 1
        for p in PRIMES[:l]:
            q_l *= p
        for i in range(l):
            slot[LVL_BASE + (l - 1) * LVL_STRIDE + LREC_DELTA + i] = (q_l // PLAIN_T) % PRIMES[i]
    return slot


class Case:
    def __init__(self, op, p_index, logn, limbs, index, src0, src1, dst, count):
        self.fields = [OPS[op], src0, src1, dst, p_index, logn, limbs, index, count]
        self.inputs = {}
        self.keys = []
        self.outputs = {}


def poly(rng, n, p, extreme):
    return [p - 1] * n if extreme else [rng.randrange(p) for _ in range(n)]


def make_case(rng, op, mi, logn, lanes, extreme, limbs=4, index=0, digits=8):
    p = PRIMES[mi]
    n = 4096 << logn
    if op in ("ADD", "SUB", "MUL", "PTADD", "COPY"):
        case = Case(op, mi, logn, limbs, index, 2, 5, 9, 0)
        a = poly(rng, n, p, extreme)
        if op == "PTADD":
            b = [PLAIN_T - 1] * n if extreme else [rng.randrange(PLAIN_T) for _ in range(n)]
        else:
            b = poly(rng, n, p, extreme)
        case.inputs = {2: a, 5: b}
        if op == "ADD":
            r = [(x + y) % p for x, y in zip(a, b)]
        elif op == "SUB":
            r = [(x - y) % p for x, y in zip(a, b)]
        elif op == "MUL":
            r = [(x * y) % p for x, y in zip(a, b)]
        elif op == "COPY":
            r = list(a)
            del case.inputs[5]
        else:
            q_l = 1
            for prime in PRIMES[:limbs]:
                q_l *= prime
            delta = (q_l // PLAIN_T) % p
            r = [(x + delta * y) % p for x, y in zip(a, b)]
        case.outputs = {9: r}
    elif op == "TENSOR":
        # c0 c1 d0 d1 at 4, 7, 10, 13 (stride 3), result in place over c0
        stride = 3
        case = Case(op, mi, logn, limbs, index, 4, 10, 4, stride)
        c0, c1, d0, d1 = (poly(rng, n, p, extreme) for _ in range(4))
        case.inputs = {4: c0, 7: c1, 10: d0, 13: d1}
        case.outputs = {
            4: [(a * b) % p for a, b in zip(c0, d0)],
            7: [(a * d + b * c) % p for a, b, c, d in zip(c0, c1, d0, d1)],
            10: [(a * b) % p for a, b in zip(c1, d1)],
        }
    else:
        case = Case(op, mi, logn, limbs, index, 1, 0, 20, digits)
        digit = [poly(rng, n, p, extreme) for _ in range(digits)]
        key = [[poly(rng, n, p, extreme) for _ in range(2)] for _ in range(digits)]
        case.inputs = {1 + d: digit[d] for d in range(digits)}
        for row in range(n // lanes):
            for d in range(digits):
                for c in range(2):
                    case.keys.extend(key[d][c][row * lanes:(row + 1) * lanes])
        case.outputs = {
            20 + c: [sum(digit[d][i] * key[d][c][i] for d in range(digits)) % p for i in range(n)]
            for c in range(2)
        }
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--logn-max", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    big = args.logn_max - 12

    cases = []
    for extreme in (True, False):
        for op in ("ADD", "SUB", "PTADD", "COPY", "MUL", "TENSOR"):
            for mi in (0, 1):
                cases.append(make_case(rng, op, mi, 0, args.lanes, extreme, limbs=4, index=mi))
        cases.append(make_case(rng, "KEYMAC", 1, 0, args.lanes, extreme, digits=8))
    cases.append(make_case(rng, "KEYMAC", 0, 0, args.lanes, False, digits=3))
    cases.append(make_case(rng, "MUL", 2, big, args.lanes, False))
    cases.append(make_case(rng, "PTADD", 3, big, args.lanes, False, limbs=4, index=3))
    cases.append(make_case(rng, "TENSOR", 3, 0, args.lanes, False))

    words = [len(cases)]
    for case in cases:
        words.extend(case.fields)
        words.append(len(case.inputs))
        for lp, data in case.inputs.items():
            words.append(lp)
            words.extend(data)
        words.append(len(case.keys))
        words.extend(case.keys)
        words.append(len(case.outputs))
        for lp, data in case.outputs.items():
            words.append(lp)
            words.extend(data)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "slot.hex"), "w") as f:
        f.write("\n".join("%016x" % w for w in build_slot(4)) + "\n")
    with open(os.path.join(args.out, "cases.hex"), "w") as f:
        f.write("\n".join("%016x" % w for w in words) + "\n")
    with open(os.path.join(args.out, "size.txt"), "w") as f:
        f.write("%d\n" % len(words))


if __name__ == "__main__":
    main()
