#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : bxm_ntt unit vectors, checked against galois and the model
# ============================================================================
"""Write the micro-op list that tb_ntt replays, with expected results.

Expected values come from a plain Python transform written from the
arithmetic document. Each forward result of the single cases is also
checked against galois's cyclic NTT of the psi-twisted input, and against
the reference model's NTT when the model package is found. The back-to-back
runs at the end reuse the same transforms and carry the result after every
micro-op, so the bench can check each LP at its uop_done. An inverse and
forward pair in the same format follows them.
"""

import argparse
import os
import random
import sys

import galois

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
try:
    from bxm_model import ntt as model_ntt
except ImportError:
    model_ntt = None

OPS = {"FWD": 0, "INV": 1, "FWD_RED": 2, "FWD_LIFT": 3}

# Smallest and largest primes between 2^35 and 2^36 with p = 1 mod 2^15,
# then two random ones
PRIMES = [0x800008001, 0xFFFF00001, 0xC497D0001, 0x8C78A0001]
# Odd and even plaintext moduli, so both sides of the lift boundary are hit
PLAIN_T = 0xFFFFFFFB


def brv(value, bits):
    return int(format(value, "0{}b".format(bits))[::-1], 2)


def psi_of(p, n):
    g = galois.primitive_root(p)
    psi = pow(g, (p - 1) // (2 * n), p)
    assert pow(psi, n, p) == p - 1
    return psi


def forward(a, p, psi):
    a = list(a)
    n = len(a)
    bits = n.bit_length() - 1
    m = 1
    while m < n:
        h = n // (2 * m)
        for i in range(m):
            w = pow(psi, brv(m + i, bits), p)
            for j in range(2 * i * h, 2 * i * h + h):
                u = a[j]
                v = a[j + h] * w % p
                a[j] = (u + v) % p
                a[j + h] = (u - v) % p
        m *= 2
    return a


def inverse(a, p, psi):
    a = list(a)
    n = len(a)
    bits = n.bit_length() - 1
    psi_inv = pow(psi, p - 2, p)
    m = n // 2
    while m >= 1:
        h = n // (2 * m)
        for i in range(m):
            w = pow(psi_inv, brv(m + i, bits), p)
            for j in range(2 * i * h, 2 * i * h + h):
                u = a[j]
                v = a[j + h]
                a[j] = (u + v) % p
                a[j + h] = (u - v) * w % p
        m //= 2
    n_inv = pow(n, p - 2, p)
    return [x * n_inv % p for x in a]


def check_forward(a, result, p, psi):
    n = len(a)
    bits = n.bit_length() - 1
    twisted = [x * pow(psi, i, p) % p for i, x in enumerate(a)]
    cyclic = [int(x) for x in galois.ntt(twisted, size=n, modulus=p)]
    assert result == [cyclic[brv(j, bits)] for j in range(n)], "galois disagrees"
    if model_ntt is not None:
        assert [int(x) for x in model_ntt.ntt(a, p)] == result, "model disagrees"


def constants(p, n, plain_t):
    psi = psi_of(p, n)
    psi_inv = pow(psi, p - 2, p)
    words = [p, (1 << 76) // p, pow(n, p - 2, p), plain_t]
    words += [pow(psi, 1 << k, p) for k in range(14)]
    words += [pow(psi_inv, 1 << k, p) for k in range(14)]
    return words, psi


def make_case(rng, op, mi, logn, kind, plain_t=PLAIN_T):
    n = 4096 << logn
    p = PRIMES[mi]
    words, psi = constants(p, n, plain_t)
    if kind == "max":
        data = [p - 1] * n
    elif op == "FWD_RED":
        data = [rng.randrange(1 << 36) for _ in range(n)]
        data[:4] = [0, p - 1, p, (1 << 36) - 1]
    elif op == "FWD_LIFT":
        data = [rng.randrange(plain_t) for _ in range(n)]
        data[:5] = [0, plain_t - 1, plain_t // 2, plain_t // 2 + 1, 1]
    else:
        data = [rng.randrange(p) for _ in range(n)]

    if op == "FWD":
        result = forward(data, p, psi)
        check_forward(data, result, p, psi)
    elif op == "FWD_RED":
        reduced = [x - p if x >= p else x for x in data]
        result = forward(reduced, p, psi)
        check_forward(reduced, result, p, psi)
    elif op == "FWD_LIFT":
        lifted = [x if 2 * x <= plain_t else (x - plain_t) % p for x in data]
        result = forward(lifted, p, psi)
        check_forward(lifted, result, p, psi)
    else:
        result = inverse(data, p, psi)
        assert forward(result, p, psi) == data, "round trip failed"
        if model_ntt is not None:
            assert [int(x) for x in model_ntt.intt(data, p)] == result, "model disagrees"

    # Source 3, destination 3 (in place) or 6
    dst = 3 if rng.random() < 0.5 else 6
    fields = [OPS[op], 3, dst, mi, logn]
    return fields, words, {3: data}, {dst: result}


# Back-to-back run: one forward transform per LP in place, then the inverse
# of each. Neighbours share a modulus in some places and differ in others.
CHAIN_LPS = 8
CHAIN_MI = [0, 0, 1, 2, 3, 3, 1, 2]
CHAIN_OPS = ["FWD", "FWD", "FWD_LIFT", "FWD", "FWD", "FWD_RED", "FWD", "FWD"]


def make_chain(rng, logn):
    n = 4096 << logn
    psis = []
    words = []
    for mi, p in enumerate(PRIMES):
        consts, psi = constants(p, n, PLAIN_T)
        words.append(consts)
        psis.append(psi)
    uops = []
    start = []
    middle = []
    final = []
    for lp in range(CHAIN_LPS):
        mi = CHAIN_MI[lp]
        p = PRIMES[mi]
        op = CHAIN_OPS[lp]
        if op == "FWD_LIFT":
            data = [rng.randrange(PLAIN_T) for _ in range(n)]
            loaded = [x if 2 * x <= PLAIN_T else (x - PLAIN_T) % p for x in data]
        elif op == "FWD_RED":
            data = [rng.randrange(1 << 36) for _ in range(n)]
            loaded = [x - p if x >= p else x for x in data]
        else:
            data = [rng.randrange(p) for _ in range(n)]
            loaded = data
        result = forward(loaded, p, psis[mi])
        start.append(data)
        middle.append(result)
        final.append(inverse(result, p, psis[mi]))
        uops.append([OPS[op], lp, lp, mi, logn])
    for lp in range(CHAIN_LPS):
        uops.append([OPS["INV"], lp, lp, CHAIN_MI[lp], logn])
    return words, uops, start, middle, final


# An inverse and then a forward transform on another modulus, offered back
# to back. The inverse waits for its twiddle tables, so the forward first
# pass is listed ahead of it.
def make_pair(rng, logn):
    n = 4096 << logn
    psis = []
    words = []
    for mi, p in enumerate(PRIMES):
        consts, psi = constants(p, n, PLAIN_T)
        words.append(consts)
        psis.append(psi)
    start = [[rng.randrange(PRIMES[0]) for _ in range(n)] for _ in range(CHAIN_LPS)]
    middle = [list(data) for data in start]
    final = [list(data) for data in start]
    middle[0] = inverse(start[0], PRIMES[0], psis[0])
    assert forward(middle[0], PRIMES[0], psis[0]) == start[0], "round trip failed"
    final[0] = middle[0]
    final[1] = forward(start[1], PRIMES[1], psis[1])
    check_forward(start[1], final[1], PRIMES[1], psis[1])
    uops = [[OPS["INV"], 0, 0, 0, logn], [OPS["FWD"], 1, 1, 1, logn]]
    return words, uops, start, middle, final


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logn-max", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    cases = []
    for logn in range(args.logn_max - 12 + 1):
        cases.append(make_case(rng, "FWD", 0, logn, "random"))
        cases.append(make_case(rng, "INV", 1, logn, "random"))
        cases.append(make_case(rng, "FWD", 1, logn, "max"))
        cases.append(make_case(rng, "INV", 0, logn, "max"))
    cases.append(make_case(rng, "FWD_RED", 2, 0, "random"))
    cases.append(make_case(rng, "FWD_LIFT", 3, 1, "random"))
    cases.append(make_case(rng, "FWD_LIFT", 0, 0, "random", plain_t=1 << 20))
    cases.append(make_case(rng, "FWD", 2, args.logn_max - 12, "random"))

    words = [len(cases)]
    for fields, consts, inputs, outputs in cases:
        words.extend(fields)
        words.extend(consts)
        for table in (inputs, outputs):
            words.append(len(table))
            for lp, data in table.items():
                words.append(lp)
                words.extend(data)

    chains = [make_chain(rng, logn) for logn in range(args.logn_max - 12 + 1)]
    words.append(len(chains))
    for consts, uops, start, middle, final in chains + [make_pair(rng, 0)]:
        words.append(uops[0][4])
        for table in consts:
            words.extend(table)
        words.append(len(uops))
        for fields in uops:
            words.extend(fields)
        for table in (start, middle, final):
            for data in table:
                words.extend(data)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "cases.hex"), "w") as f:
        f.write("\n".join("%016x" % w for w in words) + "\n")


if __name__ == "__main__":
    main()
