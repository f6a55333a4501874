# ============================================================================
# noise.py : UQ10.6 noise estimate, constants and update rule
# ============================================================================
import math
from fractions import Fraction

FRAC = 64
EST_MAX = 0xFFFF
ERR_ETA = 4           # centred binomial error, |e| <= ERR_ETA
OPS = ("add", "ptadd", "ptmul", "ctmul", "rotate", "moddrop")

SPLIT_CHOICES = (64, 32, 16, 8, 4, 2, 1)


def _cmp_pow(k, x):
    """Sign of 2^k - x^64 for a positive Fraction x."""
    num = x.numerator ** FRAC
    den = x.denominator ** FRAC
    if k >= 0:
        lhs, rhs = den << k, num
    else:
        lhs, rhs = den, num << (-k)
    return (lhs > rhs) - (lhs < rhs)


def _log2(x):
    return math.log2(x.numerator) - math.log2(x.denominator)


def ceil_log2(x):
    """Smallest k with 2^(k/64) >= x."""
    x = Fraction(x)
    k = math.ceil(FRAC * _log2(x)) - 2
    while _cmp_pow(k, x) < 0:
        k += 1
    while _cmp_pow(k - 1, x) >= 0:
        k -= 1
    return k


def floor_log2(x):
    """Largest k with 2^(k/64) <= x."""
    x = Fraction(x)
    k = math.floor(FRAC * _log2(x)) + 2
    while _cmp_pow(k, x) > 0:
        k -= 1
    while _cmp_pow(k + 1, x) <= 0:
        k += 1
    return k


def fresh(max_abs_error):
    return ceil_log2(max(1, int(max_abs_error)))


def bound_holds(max_abs_error, est):
    """True when max |e| <= 2^(est/64)."""
    if max_abs_error <= 1:
        return True
    return _cmp_pow(est, Fraction(int(max_abs_error))) >= 0


def limit(q, t):
    x = Fraction(q, 2 * t) - t
    if x <= 1:
        return 0
    return min(floor_log2(x), EST_MAX)


def e_ks(n, q_list, special, key_bound):
    l = len(q_list)
    return Fraction(l * n * max(q_list) * key_bound, special) + Fraction(n + 1, 2)


def linear_terms(op, n, t, q_list, special, log_mt, key_bound):
    """(a, b) with result noise <= a B + b for operand bound B."""
    l = len(q_list)
    q = 1
    for p in q_list:
        q *= p
    if op == "add":
        return Fraction(2), Fraction(t)
    if op == "ptadd":
        return Fraction(1), Fraction(t)
    if op == "ptmul":
        return Fraction(n * t, 2), t * (Fraction(n * t, 2) + 1)
    if op == "ctmul":
        rho = 1 + Fraction(l - 1, 1 << log_mt)
        a = (n * (2 * t + Fraction(1, 2) + Fraction(t * t, q))
             + 2 * n * t * (rho * (n + 1) + 2))
        b = (a * t + t + (l - Fraction(1, 2)) * (n * n + n + 1)
             + e_ks(n, q_list, special, key_bound))
        return a, b
    if op == "rotate":
        return Fraction(1), t + e_ks(n, q_list, special, key_bound)
    if op == "moddrop":
        return Fraction(1, q_list[-1]), t + Fraction(n + 1, 2)
    raise ValueError(op)


def constants(op, n, t, q_list, special, log_mt, key_bound, result_limit):
    """K1, K2 with the largest split c that leaves a bit below the limit."""
    a, b = linear_terms(op, n, t, q_list, special, log_mt, key_bound)
    for c in SPLIT_CHOICES:
        k2 = ceil_log2((c + 1) * b)
        if k2 + FRAC <= result_limit:
            break
    k1 = ceil_log2(a * (1 + Fraction(1, c)))
    assert -32768 <= k1 < 32768 and 0 <= k2 <= EST_MAX, (op, k1, k2)
    return k1, k2


def update(est_a, est_b, k1, k2):
    base = est_a if est_b is None else max(est_a, est_b)
    return min(max(max(base + k1, k2), 0), EST_MAX)
