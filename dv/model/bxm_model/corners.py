# ============================================================================
# corners.py : corner-case and query-chain case generators
# ============================================================================
import numpy as np

from . import cases as base
from . import fhe, images, noise, params
from .images import Memory

D = base.D

EQUALITY_T = 40961
SCRUB_MARGIN = 10_000
ABORT_READS = {"large": 16, "small": 1}
RESET_READS = 16
IDS_FULL_LATENCY = (2000, 2000)
IDS_FULL_READS = 31
IDS_FULL_LIMBS = (2, 1)
IDS_FULL_REJECTS = 60
IDS_FULL_SLOT = 7
IDS_FULL_RING_OFFSET = 0x2_0000
IDS_FULL_GAP = 0x100_0000
KEY_EXTRA = 2_000_000

# Scratchpad error log registers and requester indices
REG_ECC_ULOG = 0x00A0
REG_ECC_CLOG = 0x00A4
LOG_VALID = 1 << 31
SPAD_MMUL = 3
SPAD_KSW = 6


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
               extra=1_500_000, slot=0):
    limbs = a_ct.limbs
    if a_addr is None:
        a_addr, _ = case.put_ct(ps, a_ct)
    res = fhe.op_rotate(ps, a_ct, g, glk)
    res.est, ok = fhe.estimate(ps, "rotate", limbs, a_ct.est)
    assert ok, "rotation out of budget"
    r_addr = case.put_result(limbs, ps.n)
    job = case.job(ring, "rotate", slot, tag, a=a_addr, key=key_addr,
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
# Double-bit scratchpad error on a read of the key switch
# ----------------------------------------------------------------------------
def case_ecc_relin(case, n):
    """Two bits flipped in the word that the key switch reads next.

    Once the first key beat has arrived, the bench waits for the next read
    request of bxm_ksw at its scratchpad port and flips two bits of the
    word that lane LANES / 2 + 3 of that request reads, ahead of the
    grant, so that the bank in the log is not bank 0. The read
    returns BXM_SPAD_RD_LAT cycles after the grant, which is the event of
    the bound, and ECC_ULOG must name that bank, word and requester.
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

    case.read(REG_ECC_ULOG, 0)
    first_key = key_word_address(key_addr, limbs, n, 0, 0, 0, 0)
    case.line("spad_snapshot")
    case.line("watch", "key_start", "%x" % first_key)
    base.wb_watch(case, "ecc_result", *wb, cpl=bad.cpl)
    case.doorbell(0)
    case.line("wait_watch", "key_start", bad.timeout)
    lane = case.cfg["lanes"] // 2 + 3
    case.line("spad_read_flip", "ksw_read", SPAD_KSW, lane, bad.timeout, 3, 17)
    case.line("abort_watch", "ksw_read")
    case.finish(bad)
    case.line("bound", "ksw_read", "%x" % bad.cpl, 20000)
    case.line("abort_expect", "ksw_read", "%x" % bad.cpl, 0)
    case.line("wb_expect", "ecc_result", 0)
    case.line("expect_log", "%x" % REG_ECC_ULOG, "ksw_read")
    case.write(REG_ECC_ULOG, LOG_VALID)
    case.read(REG_ECC_ULOG, 0)
    case.cycles(2 * case.cfg["spad_depth"] + SCRUB_MARGIN)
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
# Resets with reads outstanding, alone and nested
# ----------------------------------------------------------------------------
def first_access(case, ring, check_address, check_value, check_mask):
    """Ring base write and a register read for the first cycle after reset."""
    base_address = base.RING_MEM + base.RING_STRIDE * ring
    return ("%x" % base.ring_reg(ring, "BASE_LO"),
            "%x" % (base_address & 0xFFFFFFFF), "%x" % check_address,
            "%x" % check_value, "%x" % check_mask)


def ring_after_access(case, ring, cq_set):
    """Sizes a ring whose BASE_LO came only from the first access."""
    base_address = base.RING_MEM + base.RING_STRIDE * ring
    size_log2 = 6
    cq = base.CQ_MEM + base.CQ_SET_STRIDE * cq_set + base.CQ_STRIDE * ring
    case.mem.put(cq, np.zeros(2 << size_log2, dtype=np.uint64))
    case.read(base.ring_reg(ring, "BASE_LO"), base_address & 0xFFFFFFFF)
    case.write(base.ring_reg(ring, "BASE_HI"), base_address >> 32)
    case.write(base.ring_reg(ring, "SIZE_LOG2"), size_log2)
    case.write(base.ring_reg(ring, "CQ_LO"), cq & 0xFFFFFFFF)
    case.write(base.ring_reg(ring, "CQ_HI"), cq >> 32)
    case.rings[ring] = {"base": base_address, "cq": cq,
                        "size": 1 << size_log2, "count": 0, "posted": 0,
                        "commands": []}


def expect_cleared_reset_state(case):
    case.read(base.REG_CTRL, 0)
    case.read(base.REG_STATUS, 0)
    case.read(D["BXM_REG_SLOT_STATUS"], 0, 0xFF)
    case.read(base.ring_reg(0, "HEAD"), 0)


def expect_untouched(case, job, label):
    """A job killed by a reset leaves no completion and no result header."""
    memory = Memory()
    memory.put(job.cpl, np.zeros(2, dtype=np.uint64))
    memory.put(job.result, np.zeros(8, dtype=np.uint64))
    name = "expect_%s_%s.hex" % (case.name, label)
    case.expects[name] = memory
    case.line("expect_mem", name)


def case_reset_key_stream(case, soft):
    """Reset of either kind while a rotation streams its key, reordered.

    The rotation after the reset reads another operand and key, so read
    data left over from the killed job would show in its result.
    """
    n = 4096
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps, latency=(200, 300))
    case.line("reorder", 1)
    g = 2 * n - 1
    glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    killed, _ = rotate_job(case, ps, base.fresh_ct(case, ps, sk, limbs), g,
                           glk, key_addr, 0xA1)
    mid_key = key_word_address(key_addr, limbs, n, 1, limbs // 2, 0, n // 2)
    case.line("watch", "key_mid", "%x" % mid_key)
    case.doorbell(0)
    case.line("wait_watch", "key_mid", killed.timeout)
    case.line("expect_reads", RESET_READS)

    # Ring 2 base written and ID read in the first cycle after the reset
    access = first_access(case, 2, base.REG_ID, D["BXM_ID_VALUE"], 0xFFFFFFFF)
    if soft:
        case.line("soft_reset_then_write", 200_000, *access)
        case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, 1000)
    else:
        case.line("reset_then_write", 10, *access)
    expect_cleared_reset_state(case)

    ring_after_access(case, 2, cq_set=1)
    case.load_slot(0, ps)
    case.enable()
    other_key = fhe.galois_key(ps, sk, g, limbs, case.rng)
    other_addr, _ = case.put_key(ps, other_key)
    again, _ = rotate_job(case, ps, base.fresh_ct(case, ps, sk, limbs), g,
                          other_key, other_addr, 0xA2, ring=2)
    case.doorbell(2)
    case.finish(again)
    expect_untouched(case, killed, "killed")


def case_reset_ids_full(case, soft):
    """Reset of either kind with 31 read bursts outstanding.

    A rotation streams its key on ring 0 while an add on ring 1 ingests,
    so the key stream and ingest hold 14 pool IDs each. A load of slot 3
    reads its object on IDs 30 and 31, and commands on the unloaded slot 7
    keep one fetch at a time busy on rings 2 and 3. The reset follows the
    first cycle with 31 read bursts outstanding, the most that a single
    command fetch allows. Afterwards ring 0 is moved to
    fresh memory, so the jobs posted there read other operands and keys.
    """
    n = 4096
    limbs, add_limbs = IDS_FULL_LIMBS
    ps = base.new_params(case, n)
    sk = base.start(case, ps, rings=(0, 1, 2, 3), latency=IDS_FULL_LATENCY)
    case.line("reorder", 1)
    g = 2 * n - 1
    glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    rotation, _ = rotate_job(case, ps, base.fresh_ct(case, ps, sk, limbs), g,
                             glk, key_addr, 0xA5)
    # The add may wait for the rotation while their ranges overlap under the
    # conservative lengths of unread headers, so its objects lie well clear
    case.alloc(IDS_FULL_GAP)
    add, _ = base.run_linear(case, ps, sk, "add", add_limbs, ring=1,
                             tag=0xA6)
    for ring in (2, 3):
        for k in range(IDS_FULL_REJECTS):
            case.job(ring, "add", IDS_FULL_SLOT, 0x700 + 0x100 * ring + k,
                     status="slot")

    first_key = key_word_address(key_addr, limbs, n, 0, 0, 0, 0)
    add_body = int(case.rings[1]["commands"][0][D["BXM_CMD_WORD_A"]]) + 64
    case.line("watch", "key_start", "%x" % first_key)
    case.line("watch", "add_body", "%x" % add_body)
    case.doorbell(0)
    case.line("wait_watch", "key_start", rotation.timeout)
    case.doorbell(1)
    case.line("wait_watch", "add_body", rotation.timeout)
    start_load(case, 3, ps)
    case.doorbell(2)
    case.doorbell(3)
    case.line("wait_reads", IDS_FULL_READS, 100_000)

    # Ring 0 base written and ID read in the first cycle after the reset
    ring_base = base.RING_MEM + IDS_FULL_RING_OFFSET
    access = ("%x" % base.ring_reg(0, "BASE_LO"), "%x" % ring_base,
              "%x" % base.REG_ID, "%x" % D["BXM_ID_VALUE"], "ffffffff")
    if soft:
        case.line("soft_reset_then_write", 200_000, *access)
        case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, 1000)
    else:
        case.line("reset_then_write", 10, *access)
    case.line("expect_reset_reads", IDS_FULL_READS)
    expect_cleared_reset_state(case)

    cq = base.CQ_MEM + base.CQ_SET_STRIDE
    size_log2 = 6
    case.mem.put(cq, np.zeros(2 << size_log2, dtype=np.uint64))
    case.read(base.ring_reg(0, "BASE_LO"), ring_base)
    case.write(base.ring_reg(0, "BASE_HI"), 0)
    case.write(base.ring_reg(0, "SIZE_LOG2"), size_log2)
    case.write(base.ring_reg(0, "CQ_LO"), cq)
    case.write(base.ring_reg(0, "CQ_HI"), 0)
    case.rings[0] = {"base": ring_base, "cq": cq, "size": 1 << size_log2,
                     "count": 0, "posted": 0, "commands": []}
    case.line("latency", 200, 300)
    case.load_slot(0, ps)
    case.enable()
    other_key = fhe.galois_key(ps, sk, g, limbs, case.rng)
    other_addr, _ = case.put_key(ps, other_key)
    rotation_again, _ = rotate_job(case, ps,
                                   base.fresh_ct(case, ps, sk, limbs), g,
                                   other_key, other_addr, 0xA7)
    add_again, _ = base.run_linear(case, ps, sk, "add", add_limbs, tag=0xA8)
    case.doorbell(0)
    case.finish(rotation_again)
    case.finish(add_again)
    expect_untouched(case, rotation, "rotation")
    expect_untouched(case, add, "add")


def case_reset_in_soft_reset(case):
    """Pin reset while a software reset waits for the bus to drain."""
    ps = base.new_params(case, 8192, limbs=min(2, case.cfg["lmax"]))
    sk = base.start(case, ps, rings=(0, 1), latency=(300, 400))
    jobs = []
    for k in range(6):
        jobs.append(base.run_linear(case, ps, sk, ("add", "sub", "ptadd")[k % 3],
                                    1 + k % ps.L, ring=k % 2,
                                    tag=0x30 + k)[0])
    case.doorbell(0)
    case.doorbell(1)
    case.cycles(3000)
    case.line("expect_reads", RESET_READS)
    srst = 1 << D["BXM_STATUS_SRST"]
    case.write(base.REG_CTRL, base.CTRL_SOFT_RESET)
    case.read(base.REG_STATUS, srst, srst)
    access = first_access(case, 2, base.REG_CTRL, 0, 0xFFFFFFFF)
    case.line("reset_then_write", 10, *access)
    expect_cleared_reset_state(case)
    case.read(base.ring_reg(2, "BASE_LO"),
              (base.RING_MEM + base.RING_STRIDE * 2) & 0xFFFFFFFF)

    base.rerun_after_reset(case, ps, jobs)


def case_reset_idle(case):
    """Each reset on an idle engine, with an access in its first cycle."""
    ps = base.new_params(case, 4096, limbs=1)
    sk = base.start(case, ps)
    case.cycles(100)
    slot_status = D["BXM_REG_SLOT_STATUS"]
    case.line("reset_then_write", 10,
              *first_access(case, 2, slot_status, 0, 0xFF))
    expect_cleared_reset_state(case)
    ring_after_access(case, 2, cq_set=1)

    case.load_slot(0, ps)
    case.enable()
    case.cycles(100)
    case.line("soft_reset_then_write", 200_000,
              *first_access(case, 3, slot_status, 0, 0xFF))
    case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, 1000)
    expect_cleared_reset_state(case)
    ring_after_access(case, 3, cq_set=2)

    case.load_slot(0, ps)
    case.enable()
    job, _ = base.run_linear(case, ps, sk, "add", 1, ring=3, tag=0x3F)
    case.doorbell(3)
    case.finish(job)


def case_reset_slot_load(case):
    """Each reset while a slot load is reading its object.

    A load started during the software reset is ignored, and the
    registers written then are cleared at its end.
    """
    slot = 1
    ps = base.new_params(case, max_n(case))
    sk = fhe.SecretKey(ps, case.rng)
    case.line("latency", 200, 200)
    case.setup_rings((0,))
    case.enable()
    slot_status = D["BXM_REG_SLOT_STATUS"]
    status_mask = (0xF << base.SLOT_RESULT_LOW) | base.SLOT_BUSY | 0xFF

    # Pin reset, then a SLOT_INDEX write and SLOT_STATUS read in its first cycle
    start_load(case, slot, ps)
    case.line("reset_then_write", 10, "%x" % D["BXM_REG_SLOT_INDEX"], "3",
              "%x" % slot_status, "0", "%x" % status_mask)
    case.read(D["BXM_REG_SLOT_INDEX"], 3, 0x7)
    expect_cleared_reset_state(case)

    # Software reset, with a load started while it waits for the bus
    case.enable()
    start_load(case, slot, ps)
    srst = 1 << D["BXM_STATUS_SRST"]
    case.write(base.REG_CTRL, base.CTRL_SOFT_RESET)
    case.read(base.REG_STATUS, srst, srst)
    ignored = case.alloc(64 + 8 * ps.image.size)
    case.mem.put(ignored, images.header(D["BXM_OBJ_PARAM"], ps.psid, ps.logn,
                                        ps.L, 0, ps.image))
    case.mem.put(ignored + 64, ps.image)
    case.write(D["BXM_REG_SLOT_INDEX"], 2)
    case.write(D["BXM_REG_SLOT_ADDR_LO"], ignored & 0xFFFFFFFF)
    case.write(D["BXM_REG_SLOT_ADDR_HI"], ignored >> 32)
    case.write(D["BXM_REG_SLOT_CTRL"], 1)
    case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, 200_000)
    case.read(slot_status, 0, status_mask)
    case.read(D["BXM_REG_SLOT_INDEX"], 0, 0x7)
    case.read(D["BXM_REG_SLOT_ADDR_LO"], 0)
    case.cycles(2000)
    case.read(slot_status, 0, status_mask)
    expect_cleared_reset_state(case)

    # The slot loads and runs a job afterwards
    case.cq_set = 1
    case.setup_rings((0,))
    case.load_slot(slot, ps)
    case.enable()
    job, _ = base.run_linear(case, ps, sk, "add", 1, slot=slot, tag=0x5A)
    case.doorbell(0)
    case.finish(job)


# ----------------------------------------------------------------------------
# Galois checks against a reloaded or failed slot
# ----------------------------------------------------------------------------
def start_load(case, slot, ps, header_crc=None):
    """Starts a slot load and returns the address of its last body word."""
    address = case.alloc(64 + 8 * ps.image.size)
    case.mem.put(address, images.header(D["BXM_OBJ_PARAM"], ps.psid, ps.logn,
                                        ps.L, 0, ps.image,
                                        crc_value=header_crc))
    case.mem.put(address + 64, ps.image)
    case.write(D["BXM_REG_SLOT_INDEX"], slot)
    case.write(D["BXM_REG_SLOT_ADDR_LO"], address & 0xFFFFFFFF)
    case.write(D["BXM_REG_SLOT_ADDR_HI"], address >> 32)
    case.write(D["BXM_REG_SLOT_CTRL"], 1)
    case.read(D["BXM_REG_SLOT_STATUS"], base.SLOT_BUSY, base.SLOT_BUSY)
    return address + 64 + 8 * (ps.image.size - 1)


def poll_load(case, slot, result, loaded):
    case.poll(D["BXM_REG_SLOT_STATUS"],
              (base.LOAD[result] << base.SLOT_RESULT_LOW)
              | ((1 << slot) if loaded else 0),
              (0xF << base.SLOT_RESULT_LOW) | base.SLOT_BUSY | (1 << slot),
              3_000_000)


def command_end(case, job):
    state = case.rings[job.ring]
    return state["base"] + 64 * (job.index % state["size"]) + 56


def rejected_rotation(case, ps, sk, ring, slot, tag, g, status, key_g,
                      event):
    """Rotation that ends at the command check, with its bound event."""
    a_addr, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, 1))
    glk = fhe.galois_key(ps, sk, key_g, 1, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    job = case.job(ring, "rotate", slot, tag, a=a_addr, key=key_addr,
                   result=case.put_result(1, ps.n), galois=g, status=status,
                   timeout=3_000_000)
    case.expect_zero_header(job)
    label = "%s_%d_%d" % (status, ring, job.index)
    job.events = [(label, "watch",
                   command_end(case, job) if event is None else event)]
    return job


def case_galois_after_grow(case):
    """A slot reloaded from N = 4,096 to the build's largest N.

    g = 8,193 is out of range on the old contents and valid on the new
    ones. The first command on the new contents waits in its check for
    the load, so its bound runs from the last beat of the load.
    """
    slot = 2
    n_old = 4096
    n_new = max_n(case)
    g = 2 * n_old + 1
    old_ps = params.ParamSet(n_old, 1, 65537, psid=1 + case.seed % 200,
                             seed=case.seed)
    new_ps = params.ParamSet(n_new, 1, 65537, psid=(old_ps.psid + 100) % 256,
                             seed=case.seed + 1)
    case.line("latency", 200, 200)
    case.setup_rings((0, 1))
    case.load_slot(slot, old_ps)
    case.enable()
    old_sk = fhe.SecretKey(old_ps, case.rng)
    new_sk = fhe.SecretKey(new_ps, case.rng)

    old_job = rejected_rotation(case, old_ps, old_sk, 0, slot, 0x91, g,
                                "galois", 5, None)
    base.watch_events(case, old_job)
    case.doorbell(0)
    case.finish(old_job)
    base.bound_events(case, old_job)

    load_end = start_load(case, slot, new_ps)
    new_jobs = [rejected_rotation(case, new_ps, new_sk, 1, slot, 0x92,
                                  2 * n_new + 1, "galois", 5, load_end),
                rejected_rotation(case, new_ps, new_sk, 1, slot, 0x93, 4,
                                  "galois", 5, None)]
    a_ct = base.fresh_ct(case, new_ps, new_sk, 1)
    glk = fhe.galois_key(new_ps, new_sk, g, 1, case.rng)
    key_addr, _ = case.put_key(new_ps, glk)
    good, _ = rotate_job(case, new_ps, a_ct, g, glk, key_addr, 0x94, ring=1,
                         slot=slot)
    new_jobs.append(good)
    for job in new_jobs:
        base.watch_events(case, job)
    case.doorbell(1)
    poll_load(case, slot, "ok", True)
    for job in new_jobs:
        case.finish(job)
        base.bound_events(case, job)


def case_galois_bad_reload(case):
    """Rotations on a slot whose reload failed its CRC report SLOT.

    The first waits in its check for the failing load, and the others
    carry an even g, a g past 2N and a valid g. A good reload then
    brings the slot back.
    """
    slot = 2
    n = 4096
    ps = params.ParamSet(n, 1, 65537, psid=1 + case.seed % 200,
                         seed=case.seed)
    case.line("latency", 200, 200)
    case.setup_rings((0, 1))
    case.load_slot(slot, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)

    def good_rotation(ring, tag, g):
        glk = fhe.galois_key(ps, sk, g, 1, case.rng)
        key_addr, _ = case.put_key(ps, glk)
        return rotate_job(case, ps, base.fresh_ct(case, ps, sk, 1), g, glk,
                          key_addr, tag, ring=ring, slot=slot)[0]

    first = good_rotation(0, 0xC1, 3)
    case.doorbell(0)
    case.finish(first)

    load_end = start_load(case, slot, ps, header_crc=ps.crc() ^ 0x1)
    bad_jobs = [rejected_rotation(case, ps, sk, 1, slot, 0xC2, 4, "slot", 5,
                                  load_end)]
    for tag, g in ((0xC3, 2 * n + 1), (0xC4, 2 * n - 1)):
        bad_jobs.append(rejected_rotation(case, ps, sk, 1, slot, tag, g,
                                          "slot", 2 * n - 1, None))
    for job in bad_jobs:
        base.watch_events(case, job)
    case.doorbell(1)
    poll_load(case, slot, "crc", False)
    for job in bad_jobs:
        case.finish(job)
        base.bound_events(case, job)

    case.load_slot(slot, ps)
    last = good_rotation(0, 0xC5, 2 * n - 1)
    case.doorbell(0)
    case.finish(last)


# ----------------------------------------------------------------------------
# Single-bit scratchpad error
# ----------------------------------------------------------------------------
def case_ecc_single(case):
    """One flipped bit in the word that the add reads next.

    After 12,000 cycles the bench flips one bit of the word that lane 5 of
    the next read of bxm_mmul fetches, ahead of its grant. That row is read
    once, so ECC_CORR counts exactly one read, ECC_CLOG names the bank, word
    and requester, and the result is exact.
    """
    n = max_n(case)
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps)
    case.write(D["BXM_REG_ECC_CORR"], 0)
    case.write(D["BXM_REG_ECC_UNCORR"], 0)
    case.read(REG_ECC_CLOG, 0)
    job, _ = base.run_linear(case, ps, sk, "add", limbs, tag=0xE5)
    case.doorbell(0)
    case.cycles(12_000)
    case.line("spad_read_flip", "mmul_read", SPAD_MMUL, 5, job.timeout, 3)
    case.finish(job)
    case.read(D["BXM_REG_ECC_CORR"], 1)
    case.read(D["BXM_REG_ECC_UNCORR"], 0)
    case.line("expect_log", "%x" % REG_ECC_CLOG, "mmul_read")
    case.read(REG_ECC_ULOG, 0)
    case.write(REG_ECC_CLOG, LOG_VALID)
    case.read(REG_ECC_CLOG, 0)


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
           "chain_sum", "chain_sum_nmax", "mal_range_last_nmax",
           "mal_range_last_a_nmax", "reset_key_stream",
           "soft_reset_key_stream", "reset_in_soft_reset", "reset_idle",
           "galois_after_grow", "galois_bad_reload", "ecc_single",
           "mal_range_key_last", "mal_range_key_last_nmax",
           "reset_slot_load", "mal_range_pt_last_nmax", "reset_ids_full",
           "soft_reset_ids_full"]
    for logn in range(12, cfg["logn_max"] + 1):
        for g in rotation_elements(1 << logn):
            out.append("rotate_n%d_l2_g%d" % (1 << logn, g))
    top = "n%d_l%d_rb" % (1 << cfg["logn_max"], cfg["lmax"])
    out += ["ctmul_" + top, "rotate_" + top]
    out += ["ctmul_n%d_l%d_reorder_seed%d" % (1 << cfg["logn_max"], cfg["lmax"],
                                               seed) for seed in (1, 2, 3)]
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
    "mal_range_last_nmax": lambda case: base.case_malformed(
        case, "range_last", largest=True),
    "mal_range_last_a_nmax": lambda case: base.case_malformed(
        case, "range_last_a", largest=True),
    "reset_key_stream": lambda case: case_reset_key_stream(case, False),
    "soft_reset_key_stream": lambda case: case_reset_key_stream(case, True),
    "reset_in_soft_reset": case_reset_in_soft_reset,
    "reset_ids_full": lambda case: case_reset_ids_full(case, False),
    "soft_reset_ids_full": lambda case: case_reset_ids_full(case, True),
    "reset_idle": case_reset_idle,
    "galois_after_grow": case_galois_after_grow,
    "galois_bad_reload": case_galois_bad_reload,
    "ecc_single": case_ecc_single,
    "mal_range_key_last": lambda case: base.case_malformed(
        case, "range_key_last"),
    "mal_range_key_last_nmax": lambda case: base.case_malformed(
        case, "range_key_last", largest=True),
    "reset_slot_load": case_reset_slot_load,
    "mal_range_pt_last_nmax": lambda case: base.case_malformed(
        case, "range_pt_last", largest=True),
}
