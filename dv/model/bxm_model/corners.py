# ============================================================================
# corners.py : corner-case and query-chain case generators
# ============================================================================
import numpy as np

from . import cases as base
from . import fhe, noise

D = base.D

EQUALITY_T = 40961
SCRUB_WAIT = 2 * D["BXM_SPAD_DEPTH"] + 10_000
ABORT_READS = {"large": 16, "small": 1}
KEY_EXTRA = 2_000_000


def max_n(case):
    return 1 << case.cfg["logn_max"]


def relin_job(case, ps, a_ct, b_ct, rlk, key_addr, tag, a_addr=None,
              b_addr=None, extra=KEY_EXTRA):
    """CTMUL of two ciphertexts, with its expected result when it passes."""
    limbs = a_ct.limbs
    if a_addr is None:
        a_addr, _ = case.put_ct(ps, a_ct)
    if b_addr is None:
        b_addr, _ = case.put_ct(ps, b_ct)
    res = fhe.op_ctmul(ps, a_ct, b_ct, rlk)
    res.est, ok = fhe.estimate(ps, "ctmul", limbs, a_ct.est, b_ct.est)
    r_addr = case.put_result(limbs, ps.n)
    job = case.job(0, "ctmul", 0, tag, a=a_addr, b=b_addr, key=key_addr,
                   result=r_addr, status="ok" if ok else "noise", est=res.est,
                   timeout=case.timeout_for(6 * limbs * ps.n, extra))
    if ok:
        case.expect_result(job, ps, res)
    else:
        case.expect_zero_header(job)
    return job, res, ok


def rotate_job(case, ps, a_ct, g, glk, key_addr, tag, ring=0, a_addr=None,
               extra=1_500_000):
    limbs = a_ct.limbs
    if a_addr is None:
        a_addr, _ = case.put_ct(ps, a_ct)
    res = fhe.op_rotate(ps, a_ct, g, glk)
    res.est, ok = fhe.estimate(ps, "rotate", limbs, a_ct.est)
    assert ok, "rotation out of budget"
    r_addr = case.put_result(limbs, ps.n)
    job = case.job(ring, "rotate", 0, tag, a=a_addr, key=key_addr,
                   result=r_addr, galois=g, est=res.est,
                   timeout=case.timeout_for(6 * limbs * ps.n, extra))
    case.expect_result(job, ps, res)
    return job, res


def key_word_address(key_addr, limbs, n, target, digit, component, position):
    return key_addr + 64 + 8 * (((target * limbs + digit) * 2 + component) * n
                                + position)


# ----------------------------------------------------------------------------
# Every residue at q_i - 1
# ----------------------------------------------------------------------------
def case_max_residue(case, n, key_at_max):
    """CTMUL with both operands at q_i - 1 in every residue.

    Every coefficient of such an operand is the integer q - 1, so
    c0 + c1 s = -1 - (1 + X + ... + X^(N-1)) s, an encryption of zero with
    error at most N + 1 under any ternary key, which is the estimate that
    the host claims. With the real relinearization key the result still
    decrypts, and the check of the expected result applies. With the key
    also at p - 1 in every residue (key_at_max) the key is not a key of
    the test secret, the result decrypts to nothing defined, and only the
    RNS result is checked.
    """
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps)
    top = np.array([[q - 1] for q in ps.q[:limbs]], dtype=np.uint64)
    rows = np.repeat(top, n, axis=1)
    claim = noise.fresh(n + 1)
    operands = [fhe.Ciphertext(rows, rows, ps.L - limbs, claim,
                               msg=np.zeros(n, dtype=np.int64), sk=sk)
                for _ in range(2)]
    rlk = fhe.relin_key(ps, sk, limbs, case.rng)
    if key_at_max:
        for target, p in enumerate([ps.P] + ps.q[:limbs]):
            rlk.rows[target] = p - 1
    key_addr, _ = case.put_key(ps, rlk)
    a_addr, _ = case.put_ct(ps, operands[0])
    res = fhe.op_ctmul(ps, operands[0], operands[1], rlk)
    if key_at_max:
        res.no_decrypt = "key rows at p - 1 are not a key of the test secret"
    res.est, ok = fhe.estimate(ps, "ctmul", limbs, claim, claim)
    assert ok, "claimed estimate leaves no budget"
    r_addr = case.put_result(limbs, n)
    job = case.job(0, "ctmul", 0, 0x1E, a=a_addr, b=a_addr, key=key_addr,
                   result=r_addr, est=res.est,
                   timeout=case.timeout_for(6 * limbs * n, KEY_EXTRA))
    case.expect_result(job, ps, res)
    case.doorbell(0)
    case.finish(job)


# ----------------------------------------------------------------------------
# Double-bit scratchpad error during the key stream of a multiply
# ----------------------------------------------------------------------------
def case_ecc_relin(case, n):
    """Two bits flipped in every word of bank 0 that the job has written.

    The flip is made at the first R beat of the key's second target limb,
    when the digits of the later target limbs and the joined terms e0 and
    e1 are still to be read, so the first read of any live row after the
    flip finds a double-bit error. The flip precedes detection, so the
    bound measured from that beat is an upper bound of the true one.
    """
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps)
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    b_ct = base.fresh_ct(case, ps, sk, limbs)
    rlk = fhe.relin_key(ps, sk, limbs, case.rng)
    key_addr, _ = case.put_key(ps, rlk)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr, _ = case.put_ct(ps, b_ct)
    r_addr = case.put_result(limbs, n)
    bad = case.job(0, "ctmul", 0, 0xEC, a=a_addr, b=b_addr, key=key_addr,
                   result=r_addr, status="ecc",
                   timeout=case.timeout_for(6 * limbs * n, KEY_EXTRA))
    case.expect_zero_header(bad)
    wb = (r_addr, limbs, n)

    mid_key = key_word_address(key_addr, limbs, n, 1, 0, 0, 0)
    case.line("spad_snapshot")
    case.line("watch", "key_target1", "%x" % mid_key)
    case.line("abort_watch", "key_target1")
    base.wb_watch(case, "ecc_result", *wb, cpl=bad.cpl)
    case.doorbell(0)
    case.line("wait_watch", "key_target1", bad.timeout)
    case.line("spad_flip_written", 0, 3, 17)
    case.finish(bad)
    case.line("bound", "key_target1", "%x" % bad.cpl, 20000)
    case.line("abort_expect", "key_target1", "%x" % bad.cpl, 1)
    case.line("wb_expect", "ecc_result", 0)
    case.cycles(SCRUB_WAIT)
    case.line("spad_expect_scrubbed")

    # The same multiply again on fresh operands must be exact
    good, _, ok = relin_job(case, ps, base.fresh_ct(case, ps, sk, limbs),
                            base.fresh_ct(case, ps, sk, limbs), rlk, key_addr,
                            0xED)
    assert ok
    case.doorbell(0)
    case.finish(good)


# ----------------------------------------------------------------------------
# Abort during key streaming
# ----------------------------------------------------------------------------
def case_abort_key(case, kind):
    """A rotation aborted by a bad key word while key reads are in flight.

    slverr puts a SLVERR window on one beat of target limb 1 (q_0), inside
    the first third of the key. range puts a word equal to P in target
    limb 0, halfway through its rows.
    """
    n = 4096
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps)
    g = 2 * n - 1
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
    if kind == "range":
        digit, component, position = limbs // 2, 1, n // 2
        glk.rows[0, digit, component, position] = ps.P
        key_addr, key_len = case.put_key(ps, glk)
        event = key_word_address(key_addr, limbs, n, 0, digit, component,
                                 position)
        status = "range"
    else:
        key_addr, key_len = case.put_key(ps, glk)
        event = key_word_address(key_addr, limbs, n, 1, limbs // 2, 0, n // 2)
        assert event - key_addr < key_len // 3
        case.line("error_window", "%x" % event, "%x" % (event + 64), "slverr",
                  "read")
        status = "bus"
    r_addr = case.put_result(limbs, n)
    bad = case.job(0, "rotate", 0, 0xAB, a=a_addr, key=key_addr,
                   result=r_addr, galois=g, status=status,
                   timeout=case.timeout_for(6 * limbs * n, 1_500_000))
    case.expect_zero_header(bad)

    case.line("watch", "key_fault", "%x" % event)
    case.line("abort_watch", "key_fault")
    base.wb_watch(case, "aborted", r_addr, limbs, n, bad.cpl)
    case.doorbell(0)
    case.finish(bad)
    case.line("bound", "key_fault", "%x" % bad.cpl, 20000)
    case.line("wb_expect", "aborted", 0)

    # The abort watch logs every write after the event, so it is checked
    # before the next job starts its write-back
    case.line("abort_expect", "key_fault", "%x" % bad.cpl,
              ABORT_READS[case.build])
    case.line("error_clear")

    # A rotation with a good key afterwards must be exact
    good_key = fhe.galois_key(ps, sk, g, limbs, case.rng)
    good_addr, _ = case.put_key(ps, good_key)
    good, _ = rotate_job(case, ps, base.fresh_ct(case, ps, sk, limbs), g,
                         good_key, good_addr, 0xAC)
    case.doorbell(0)
    case.finish(good)


# ----------------------------------------------------------------------------
# Two maximum-size multiplies in flight
# ----------------------------------------------------------------------------
def case_ctmul_back_to_back(case):
    n = max_n(case)
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps)
    rlk = fhe.relin_key(ps, sk, limbs, case.rng)
    key_addr, _ = case.put_key(ps, rlk)
    jobs = []
    for tag in (0xB1, 0xB2):
        job, _, ok = relin_job(case, ps, base.fresh_ct(case, ps, sk, limbs),
                               base.fresh_ct(case, ps, sk, limbs), rlk,
                               key_addr, tag, extra=2 * KEY_EXTRA)
        assert ok
        jobs.append(job)
    case.doorbell(0)
    both = (1 << D["BXM_STATUS_JOB0"]) | (1 << D["BXM_STATUS_JOB1"])
    case.poll(base.REG_STATUS, both, both, 50_000)
    for job in jobs:
        case.finish(job)


# ----------------------------------------------------------------------------
# Query chains, each job reading the previous result from card memory
# ----------------------------------------------------------------------------
def exponent_steps(exponent):
    """Square-and-multiply from the top bit: 'square' or 'multiply' steps."""
    steps = []
    for bit in bin(exponent)[3:]:
        steps.append("square")
        if bit == "1":
            steps.append("multiply")
    return steps


def case_chain_equality(case, n, limbs):
    """(a - b)^(t - 1) by squarings and products until the budget is spent.

    Every job is posted at once, so each waits for the result it reads.
    The first multiply whose estimate leaves no budget must report NOISE
    without a result, and the chain stops there.
    """
    ps = base.new_params(case, n, limbs=limbs, t=EQUALITY_T)
    sk = base.start(case, ps)
    rlk = fhe.relin_key(ps, sk, limbs, case.rng)
    key_addr, _ = case.put_key(ps, rlk)
    # Half of the coefficients equal, so the difference has zeros
    m_a = base.message(case, ps)
    m_b = base.message(case, ps)
    m_b[: n // 2] = m_a[: n // 2]
    a_ct = fhe.encrypt(ps, sk, m_a, limbs, case.rng)
    b_ct = fhe.encrypt(ps, sk, m_b, limbs, case.rng)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr, _ = case.put_ct(ps, b_ct)
    base_ct = fhe.op_sub(ps, a_ct, b_ct)
    base_ct.est, ok = fhe.estimate(ps, "sub", limbs, a_ct.est, b_ct.est)
    assert ok
    r_addr = case.put_result(limbs, n)
    first = case.job(0, "sub", 0, 0xE0, a=a_addr, b=b_addr, result=r_addr,
                     est=base_ct.est, timeout=case.timeout_for(6 * limbs * n))
    case.expect_result(first, ps, base_ct)
    jobs = [first]

    power, power_addr = base_ct, r_addr
    steps = exponent_steps(ps.t - 1)
    for k, step in enumerate(steps):
        other, other_addr = ((power, power_addr) if step == "square"
                             else (base_ct, r_addr))
        job, res, ok = relin_job(case, ps, power, other, rlk, key_addr,
                                 0xE1 + k, a_addr=power_addr,
                                 b_addr=other_addr,
                                 extra=KEY_EXTRA * (k + 2))
        jobs.append(job)
        if not ok:
            break
        power, power_addr = res, job.result
    assert jobs[-1].status == "noise", "chain ended with budget left"
    case.doorbell(0)
    for job in jobs:
        case.finish(job)


def sum_elements(n):
    """Galois elements of a SUM: 5^(2^k) for k below log2 N - 1, then 2N - 1."""
    elements = [pow(5, 1 << k, 2 * n) for k in range(n.bit_length() - 2)]
    return elements + [2 * n - 1]


def case_chain_sum(case, n):
    """SUM by log2 N rotate-and-add steps, then a modulus drop."""
    limbs = 2
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps)
    total = base.fresh_ct(case, ps, sk, limbs)
    total_addr, _ = case.put_ct(ps, total)
    jobs = []
    for k, g in enumerate(sum_elements(n)):
        glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
        key_addr, _ = case.put_key(ps, glk)
        rotated, rotated_res = rotate_job(case, ps, total, g, glk, key_addr,
                                          0x100 + 2 * k, a_addr=total_addr,
                                          extra=1_500_000 * (2 * k + 2))
        summed = fhe.op_add(ps, total, rotated_res)
        summed.est, ok = fhe.estimate(ps, "add", limbs, total.est,
                                      rotated_res.est)
        assert ok
        s_addr = case.put_result(limbs, n)
        add = case.job(0, "add", 0, 0x101 + 2 * k, a=total_addr,
                       b=rotated.result, result=s_addr, est=summed.est,
                       timeout=rotated.timeout)
        case.expect_result(add, ps, summed)
        jobs += [rotated, add]
        total, total_addr = summed, s_addr

    dropped = fhe.op_moddrop(ps, total)
    dropped.est, ok = fhe.estimate(ps, "moddrop", limbs, total.est)
    assert ok
    r_addr = case.put_result(limbs - 1, n)
    drop = case.job(0, "moddrop", 0, 0x1FF, a=total_addr, result=r_addr,
                    est=dropped.est, timeout=jobs[-1].timeout)
    case.expect_result(drop, ps, dropped)
    jobs.append(drop)
    case.doorbell(0)
    for job in jobs:
        case.finish(job)


# ----------------------------------------------------------------------------
# Registry
# ----------------------------------------------------------------------------
def rotation_elements(n):
    """g = 3, 5, 5^k mod 2N for a drawn k, a drawn odd g and 2N - 1."""
    rng = np.random.default_rng([77, n])
    k = int(rng.integers(2, n // 2))
    odd = int(rng.integers(3, n)) * 2 + 1
    return [3, 5, pow(5, k, 2 * n), odd, 2 * n - 1]


def names(build):
    cfg = base.BUILDS[build]
    out = ["ctmul_max_residue", "ctmul_max_residue_key",
           "ctmul_max_residue_nmax", "ecc_double_relin",
           "ecc_double_relin_nmax", "abort_key_slverr", "abort_key_range",
           "ctmul_back_to_back", "chain_equality", "chain_equality_nmax",
           "chain_sum", "chain_sum_nmax"]
    for logn in range(12, cfg["logn_max"] + 1):
        for g in rotation_elements(1 << logn):
            out.append("rotate_n%d_l2_g%d" % (1 << logn, g))
    top = "n%d_l%d_rb" % (1 << cfg["logn_max"], cfg["lmax"])
    out += ["ctmul_" + top, "rotate_" + top]
    return out


GENERATORS = {
    "ctmul_max_residue": lambda case: case_max_residue(case, 4096, False),
    "ctmul_max_residue_key": lambda case: case_max_residue(case, 4096, True),
    "ctmul_max_residue_nmax": lambda case: case_max_residue(case, max_n(case),
                                                            False),
    "ecc_double_relin": lambda case: case_ecc_relin(case, 4096),
    "ecc_double_relin_nmax": lambda case: case_ecc_relin(case, max_n(case)),
    "abort_key_slverr": lambda case: case_abort_key(case, "slverr"),
    "abort_key_range": lambda case: case_abort_key(case, "range"),
    "ctmul_back_to_back": case_ctmul_back_to_back,
    "chain_equality": lambda case: case_chain_equality(case, 4096,
                                                       case.cfg["lmax"]),
    "chain_equality_nmax": lambda case: case_chain_equality(case, max_n(case),
                                                            4),
    "chain_sum": lambda case: case_chain_sum(case, 4096),
    "chain_sum_nmax": lambda case: case_chain_sum(case, max_n(case)),
}
