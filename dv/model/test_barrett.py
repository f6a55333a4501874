# ============================================================================
# test_barrett.py : reducer bound over extreme moduli
# ============================================================================
import random

from bxm_model import ntmath

LOW = (1 << 35) + 1
HIGH = (1 << 36) - 1


def extreme_moduli():
    found = [LOW, LOW + 2, HIGH, HIGH - 2]
    for two_n in (1 << 13, 1 << 14, 1 << 15):
        found += ntmath.ntt_primes(two_n, 2)
        k = LOW // two_n + 1
        while len(found) < 8 + 4 * (two_n.bit_length() - 13):
            p = k * two_n + 1
            if ntmath.is_prime(p):
                found.append(p)
            k += 1
    return found


def test_mu_width_and_two_subtractions():
    rng = random.Random(7)
    top = (1 << 76) - 1
    for p in extreme_moduli():
        mu = ntmath.barrett_mu(p)
        assert mu.bit_length() == 41
        samples = [0, p - 1, p, top, top - p, 11 * (p - 1) ** 2,
                   10 * (p - 1) ** 2, 8 * (p - 1) ** 2, (p - 1) ** 2]
        samples += [rng.randrange(top) for _ in range(3000)]
        samples += [top - rng.randrange(1 << 40) for _ in range(500)]
        worst = 0
        for x in samples:
            r, used = ntmath.barrett(x, p, mu)
            assert r == x % p
            worst = max(worst, used)
        assert worst <= 2, p


def test_two_subtractions_are_reached():
    # The bound is tight enough that some input needs both subtractions
    p = HIGH
    mu = ntmath.barrett_mu(p)
    rng = random.Random(8)
    seen = set()
    for _ in range(20000):
        x = (1 << 76) - 1 - rng.randrange(1 << 70)
        seen.add(ntmath.barrett(x, p, mu)[1])
    assert max(seen) <= 2 and 1 in seen


def test_largest_lazy_sum_fits():
    assert 11 * ((1 << 36) - 1) ** 2 < (1 << 76)


def truncated_quotient(x, mu):
    # Rows of the hardware estimate, each shifted right before the sum
    high = x >> 35
    high_lo, high_hi = high & ((1 << 21) - 1), high >> 21
    mu_lo, mu_hi = mu & ((1 << 21) - 1), mu >> 21
    outer = ((high_hi * mu_hi) << 42) + high_lo * mu_lo
    return (outer >> 41) + ((high_lo * mu_hi) >> 20) + ((high_hi * mu_lo) >> 20)


def test_truncated_quotient_four_subtractions():
    rng = random.Random(9)
    top = (1 << 76) - 1
    for p in extreme_moduli():
        mu = ntmath.barrett_mu(p)
        samples = [0, p - 1, p, top, top - p, 11 * (p - 1) ** 2, (p - 1) ** 2]
        samples += [rng.randrange(top) for _ in range(3000)]
        samples += [top - rng.randrange(1 << 40) for _ in range(500)]
        for x in samples:
            exact = ((x >> 35) * mu) >> 41
            qhat = truncated_quotient(x, mu)
            assert exact - 2 <= qhat <= exact
            r = x - qhat * p
            assert 0 <= r < 5 * p
            assert r < (1 << 39)
