# ============================================================================
# kills.py : kills and waits beside other jobs, slot changes
# ============================================================================
from . import cases as base
from . import fhe, images, params

D = base.D

SPAD_NTT = 0
FLIP_BITS = (3, 17)
REG_ECC_ULOG = 0x00A0
LOG_VALID = 1 << 31
OP_EXTRA = {"ptmul": 400_000, "ctmul": 2_000_000, "rotate": 1_500_000}
T_SMALL = 257
YOUNGER_GAP = 0x80_0000
KEY_SWEEP_POINTS = 16

# Cycles from the doorbell to the flip of the next NTT read. Every delay
# must end before the killed job's last NTT read, or the flip lands on the
# job behind it, so the faster large build has shorter ones.
KILL_DELAYS = {"large": (0, 1_500, 4_500, 9_000, 15_000),
               "small": (0, 3_000, 9_000, 18_000, 30_000),
               "reduced": (0, 3_000, 9_000, 18_000, 30_000)}


def max_n(case):
    return 1 << case.cfg["logn_max"]


def other_params(case, n, limbs, step, t=base.T_DEFAULT):
    """A parameter set with its own primes and its own ID."""
    return params.ParamSet(n, limbs, t,
                           psid=1 + (case.seed + 40 * step) % 200,
                           seed=case.seed + step)


def load_other(case, slot, ps):
    case.load_slot(slot, ps)
    return fhe.SecretKey(ps, case.rng)


def heavy_job(case, ps, sk, op, limbs, slot, ring, tag, g=None, status=None):
    """PTMUL, CTMUL or rotation, expected exact unless a status is given."""
    n = ps.n
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr = key_addr = galois = 0
    b_est = None
    if op == "ptmul":
        pt = fhe.Plaintext(base.message(case, ps))
        b_addr, _ = case.put_pt(ps, pt)
    elif op == "ctmul":
        b_ct = base.fresh_ct(case, ps, sk, limbs)
        b_est = b_ct.est
        b_addr, _ = case.put_ct(ps, b_ct)
        key = fhe.relin_key(ps, sk, limbs, case.rng)
        key_addr, key_len = case.put_key(ps, key)
    else:
        galois = 2 * n - 1 if g is None else g
        key = fhe.galois_key(ps, sk, galois, limbs, case.rng)
        key_addr, key_len = case.put_key(ps, key)
    r_addr = case.put_result(limbs, n)
    est, ok = fhe.estimate(ps, op, limbs, a_ct.est, b_est)
    assert ok, "%s at N = %d with %d limbs leaves no budget" % (op, n, limbs)
    timeout = case.timeout_for(6 * limbs * n, OP_EXTRA[op])
    if status:
        job = case.job(ring, op, slot, tag, a=a_addr, b=b_addr, key=key_addr,
                       result=r_addr, galois=galois, status=status,
                       timeout=timeout)
        case.expect_zero_header(job)
    else:
        if op == "ptmul":
            res = fhe.op_ptmul(ps, a_ct, pt)
        elif op == "ctmul":
            res = fhe.op_ctmul(ps, a_ct, b_ct, key)
        else:
            res = fhe.op_rotate(ps, a_ct, galois, key)
        res.est = est
        job = case.job(ring, op, slot, tag, a=a_addr, b=b_addr, key=key_addr,
                       result=r_addr, galois=galois, est=est, timeout=timeout)
        case.expect_result(job, ps, res)
    if key_addr:
        job.key = (key_addr, key_len)
    return job


# ----------------------------------------------------------------------------
# Kill in an NTT batch, next job on other moduli
# ----------------------------------------------------------------------------
def case_kill_ntt_batch(case):
    """A PTMUL killed by a double-bit error on an NTT read, at five delays.

    The job behind it is posted with it, so its first transform follows the
    kill at once, on another slot with other primes and, every other time,
    another N.
    """
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, 4096, limbs=limbs)
    sk = base.start(case, ps)
    small_t = other_params(case, 4096, 2, 1, t=T_SMALL)
    large_n = other_params(case, max_n(case), 2, 2)
    assert not set(small_t.q) & set(ps.q)
    keys = {0: sk, 1: load_other(case, 1, small_t),
            2: load_other(case, 2, large_n)}
    sets = {0: ps, 1: small_t, 2: large_n}
    followers = (("ctmul", 1), ("rotate", 2), ("ptmul", 1), ("ptmul", 2),
                 ("rotate", 1))
    case.read(REG_ECC_ULOG, 0)
    delays = KILL_DELAYS[case.build]
    for k, (delay, (op, slot)) in enumerate(zip(delays, followers)):
        bad = heavy_job(case, ps, sk, "ptmul", limbs, 0, 0, 0x40 + k,
                        status="ecc")
        good = heavy_job(case, sets[slot], keys[slot], op, 2, slot, 0,
                         0x50 + k)
        case.doorbell(0)
        if delay:
            case.cycles(delay)
        name = "ntt_read_%d" % k
        lane = (5 * k + 3) % case.cfg["lanes"]
        case.line("spad_read_flip", name, SPAD_NTT, lane, bad.timeout,
                  *FLIP_BITS)
        case.finish(bad)
        case.line("bound", name, "%x" % bad.cpl, 20000)
        case.line("expect_log", "%x" % REG_ECC_ULOG, name)
        case.write(REG_ECC_ULOG, LOG_VALID)
        case.finish(good)

    # The killed job's own slot afterwards
    last = heavy_job(case, ps, sk, "ptmul", limbs, 0, 0, 0x4F)
    case.doorbell(0)
    case.finish(last)


# ----------------------------------------------------------------------------
# Abort in the key switch, next job on other moduli
# ----------------------------------------------------------------------------
def case_kill_key_switch(case):
    """Rotations aborted by a SLVERR key beat of each target limb.

    The digit transforms of a target limb run between its key beats, so the
    kills land among them. A rotation or multiply on other primes follows
    each one at once.
    """
    n = 4096
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps)
    small_t = other_params(case, n, 2, 1, t=T_SMALL)
    sk_t = load_other(case, 1, small_t)
    for target in range(limbs + 1):
        bad = heavy_job(case, ps, sk, "rotate", limbs, 0, 0, 0x60 + target,
                        status="bus")
        key_addr, _ = bad.key
        digit = target % limbs
        position = (n // (limbs + 1)) * target + 17
        event = key_addr + 64 + 8 * (((target * limbs + digit) * 2 + 1) * n
                                     + position)
        case.line("error_window", "%x" % event, "%x" % (event + 64), "slverr",
                  "read")
        name = "key_fault_%d" % target
        case.line("watch", name, "%x" % event)
        op = ("ctmul", "rotate")[target % 2]
        good = heavy_job(case, small_t, sk_t, op, 2, 1, 0, 0x70 + target,
                         g=3 if op == "rotate" else None)
        case.doorbell(0)
        case.finish(bad)
        case.line("bound", name, "%x" % bad.cpl, 20000)
        case.finish(good)
        case.line("error_clear")


# ----------------------------------------------------------------------------
# Aborts swept over the key stream, alternating primes
# ----------------------------------------------------------------------------
def case_kill_key_sweep(case):
    """Two-limb rotations aborted at points spread over the whole key.

    The bad key beats step through the key in equal parts, so the kills
    fall at many points of the digit transforms and their table builds.
    The rotations alternate between two slots with other primes and are
    posted in pairs, so the job behind each abort starts its transforms
    at once on the other primes. One good rotation on each slot follows.
    """
    n = 4096
    limbs = 2
    points = KEY_SWEEP_POINTS
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps)
    other = other_params(case, n, limbs, 3)
    sk_other = load_other(case, 1, other)
    sets = ((0, ps, sk), (1, other, sk_other))
    key_words = (limbs + 1) * limbs * 2 * n
    for pair in range(points // 2):
        jobs = []
        for k in (2 * pair, 2 * pair + 1):
            slot, job_ps, job_sk = sets[k % 2]
            bad = heavy_job(case, job_ps, job_sk, "rotate", limbs, slot, 0,
                            0xC0 + k, status="bus")
            key_addr, _ = bad.key
            word = (key_words * k) // points + 37 * k + 5
            event = key_addr + 64 + 8 * word
            case.line("error_window", "%x" % event, "%x" % (event + 8),
                      "slverr", "read")
            case.line("watch", "sweep_%d" % k, "%x" % event)
            jobs.append((bad, "sweep_%d" % k))
        case.doorbell(0)
        for bad, name in jobs:
            case.finish(bad)
            case.line("bound", name, "%x" % bad.cpl, 20000)
        case.line("error_clear")
    good = [heavy_job(case, job_ps, job_sk, "rotate", limbs, slot, 0,
                      0xE0 + slot) for slot, job_ps, job_sk in sets]
    case.doorbell(0)
    for job in good:
        case.finish(job)


# ----------------------------------------------------------------------------
# Younger jobs killed while the older one transforms
# ----------------------------------------------------------------------------
def younger_faults(case, choices, count, tag):
    """Range errors spread over the body, and one CRC mismatch at the end.

    The jobs take their slot from choices in turn, as (slot, params, key).
    """
    jobs = []
    for k in range(count):
        slot, ps, sk = choices[k % len(choices)]
        n = ps.n
        a_ct = base.fresh_ct(case, ps, sk, 1)
        b_ct = base.fresh_ct(case, ps, sk, 1)
        status = "range"
        b_kw = {}
        if k == count - 1:
            status = "crc"
            b_kw["crc_value"] = images.crc.crc32c_words(b_ct.body()) ^ 1
        else:
            position = (2 * n * k) // (count - 1) + 1
            b_ct = base.corrupt_ct_word(b_ct, position // n, 0, position % n,
                                        ps.q[0] + k)
        a_addr, _ = case.put_ct(ps, a_ct)
        b_addr, _ = case.put_ct(ps, b_ct, **b_kw)
        r_addr = case.put_result(1, n)
        job = case.job(1, "add", slot, tag + k, a=a_addr, b=b_addr,
                       result=r_addr, status=status,
                       timeout=case.timeout_for(12 * n, 400_000))
        case.expect_zero_header(job)
        jobs.append(job)
    return jobs


def case_kill_beside_ntt(case):
    """Younger jobs on ring 1 aborted in ingest while the older job runs.

    Every kill reaches bxm_ntt for a job it holds nothing of while it
    transforms for the older job, whose result must stay exact. The older
    job is a PTMUL and a rotation at the build's largest N, then a PTMUL and
    a CTMUL at N = 4,096. The younger jobs alternate between the older job's slot and
    a slot with other primes, and the older job must still be running
    when the first two have completed.
    """
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, 4096, limbs=limbs)
    sk = base.start(case, ps, rings=(0, 1))
    young = other_params(case, 4096, 1, 1)
    sk_young = load_other(case, 1, young)
    large_n = other_params(case, max_n(case), limbs, 2)
    sk_large = load_other(case, 2, large_n)
    both = (1 << D["BXM_STATUS_JOB0"]) | (1 << D["BXM_STATUS_JOB1"])
    rounds = ((large_n, sk_large, "ptmul", 2),
              (large_n, sk_large, "rotate", 2),
              (ps, sk, "ptmul", 0),
              (ps, sk, "ctmul", 0))
    for index, (older_ps, older_sk, op, slot) in enumerate(rounds):
        older = heavy_job(case, older_ps, older_sk, op, limbs, slot, 0,
                          0x80 + index)

        # The wait between jobs may take conservative object lengths, so a
        # gap keeps the younger objects clear of every older range
        case.alloc(YOUNGER_GAP)
        choices = ((slot, older_ps, older_sk), (1, young, sk_young))
        youngers = younger_faults(case, choices, 6, 0x100 + 16 * index)
        case.doorbell(0)
        case.cycles(20)
        case.doorbell(1)
        case.poll(base.REG_STATUS, both, both, 50_000)
        for job in youngers[:2]:
            case.finish(job)
        label = "older_pending_%d" % index
        case.line("expect_mem", base.expect_pending(case, older, label))
        for job in youngers[2:]:
            case.finish(job)
        case.finish(older)


# ----------------------------------------------------------------------------
# Younger jobs killed while the older one streams its key
# ----------------------------------------------------------------------------
# Classes of the four adds beside each older job, in the order of their kill
# points. The header classes go first, because a body class that the design
# holds back until the older job's checks also holds back the adds behind it.
KEY_KILL_ROUNDS = (("rotate", ("param", "noise", "range", "bus")),
                   ("ctmul", ("noise", "param", "crc", "range")))


def key_word(job, limbs, n, target):
    """Address of the first key word of a target limb."""
    key_addr, _ = job.key
    return key_addr + 64 + 8 * target * limbs * 2 * n


def younger_fault(case, choice, kind, step, tag, timeout):
    """A one-limb add on ring 1 with one fault of the given class.

    Returns the job and the addresses whose reads detect the fault, the
    latest of which is the detection event.
    """
    slot, ps, sk = choice
    n = ps.n
    a_ct = base.fresh_ct(case, ps, sk, 1)
    b_ct = base.fresh_ct(case, ps, sk, 1)
    position = 1 + 37 * step if step % 2 == 0 else 2 * n - 1
    est = 0
    b_kw = {}
    if kind == "range":
        b_ct = base.corrupt_ct_word(b_ct, position // n, 0, position % n,
                                    ps.q[0] + step)
    elif kind == "crc":
        b_kw["crc_value"] = images.crc.crc32c_words(b_ct.body()) ^ 1
    elif kind == "param":
        b_kw["psid"] = ps.psid % 255 + 1
    elif kind == "noise":
        a_ct = fhe.Ciphertext(a_ct.c0, a_ct.c1, a_ct.level, 0xFF00)
        est, ok = fhe.estimate(ps, "add", 1, a_ct.est, b_ct.est)
        assert not ok
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr, b_len = case.put_ct(ps, b_ct, **b_kw)
    r_addr = case.put_result(1, n)
    job = case.job(1, "add", slot, tag, a=a_addr, b=b_addr, result=r_addr,
                   status=kind, est=est, timeout=timeout)
    case.expect_zero_header(job)
    if kind == "range":
        events = [b_addr + 64 + 8 * position]
    elif kind == "crc":
        events = [b_addr + b_len - 8]
    elif kind in ("param", "noise"):
        events = [a_addr + 56, b_addr + 56]
    else:
        events = [b_addr + 64 + 8 * (n + 5 + step)]
    return job, events


def case_kill_beside_key(case):
    """Younger adds on ring 1 aborted while the older job streams its key.

    The older job is a rotation and then a CTMUL of L limbs at N = 4,096.
    Each add is posted once the key stream reaches a target limb, at four
    limbs spread over the key, and is aborted by PARAM or NOISE at its
    headers or by RANGE, BUS or CRC in its body, on the older job's slot or
    a slot with other primes. Each add reports its class within 20,000
    cycles and the older job's result is exact. Where each detection fell
    against the older job's key stream is reported, not checked.
    """
    n = 4096
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps, rings=(0, 1))
    young = other_params(case, n, 1, 1)
    sk_young = load_other(case, 1, young)
    choices = ((0, ps, sk), (1, young, sk_young))
    for index, (op, kinds) in enumerate(KEY_KILL_ROUNDS):
        older = heavy_job(case, ps, sk, op, limbs, 0, 0, 0x90 + index)
        key_addr, key_len = older.key
        first = "key_first_%d" % index
        last = "key_last_%d" % index
        case.line("watch", first, "%x" % (key_addr + 64))
        case.line("watch", last, "%x" % (key_addr + key_len - 8))

        # Every key watch is armed before the older job starts, because a
        # watch armed later misses a word that was already read
        triggers = []
        for k in range(len(kinds)):
            target = (k * limbs) // len(kinds)
            trigger = "key_limb_%d_%d" % (index, target)
            case.line("watch", trigger,
                      "%x" % key_word(older, limbs, n, target))
            triggers.append(trigger)
        case.alloc(YOUNGER_GAP)
        case.doorbell(0)
        spans = []
        for k, (trigger, kind) in enumerate(zip(triggers, kinds)):
            job, events = younger_fault(case, choices[k % 2], kind,
                                        2 * index + k, 0x140 + 16 * index + k,
                                        older.timeout)
            names = []
            for e, address in enumerate(events):
                name = "young_%d_%d_%s_%d" % (index, k, kind, e)
                case.line("watch", name, "%x" % address)
                names.append(name)
            if kind == "bus":
                case.line("error_window", "%x" % events[0],
                          "%x" % (events[0] + 8), "slverr", "read")
            case.line("wait_watch", trigger, older.timeout)
            case.doorbell(1)
            case.finish(job)
            for name in names:
                case.line("bound", name, "%x" % job.cpl, 20000)
            if kind == "bus":
                case.line("error_clear")
            spans.append(names)
        case.finish(older)
        for names in spans:
            case.line("during", first, last, *names)
    # A younger job waits for no part of the older one's key stream
    case.line("during_count", 8)


# ----------------------------------------------------------------------------
# Independent add behind a multiply
# ----------------------------------------------------------------------------
def case_add_behind_ctmul(case):
    """A one-limb add alone, then the same add beside a CTMUL of L limbs.

    The add's objects lie far from the CTMUL's and it has no barrier, so
    the specification lets its fetch, header checks and ingest overlap the
    multiply. Both runs are exact, and the counts of the two completions
    are printed side by side, with the add's last operand read placed
    against the multiply's key stream.
    """
    n = 4096
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps, rings=(0, 1))
    a_ct = base.fresh_ct(case, ps, sk, 1)
    b_ct = base.fresh_ct(case, ps, sk, 1)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr, b_len = case.put_ct(ps, b_ct)
    res = fhe.op_add(ps, a_ct, b_ct)
    res.est, ok = fhe.estimate(ps, "add", 1, a_ct.est, b_ct.est)
    assert ok
    results = [case.put_result(1, n) for _ in range(2)]
    case.alloc(YOUNGER_GAP)
    older = heavy_job(case, ps, sk, "ctmul", limbs, 0, 0, 0x20)

    def add_job(tag, r_addr, timeout):
        job = case.job(1, "add", 0, tag, a=a_addr, b=b_addr, result=r_addr,
                       est=res.est, timeout=timeout)
        case.expect_result(job, ps, res)
        return job

    # The add by itself
    alone = add_job(0x21, results[0], case.timeout_for(12 * n))
    case.doorbell(1)
    case.finish(alone)

    # The same add posted 20 cycles after the multiply
    key_addr, key_len = older.key
    case.line("watch", "key_first", "%x" % (key_addr + 64))
    case.line("watch", "key_last", "%x" % (key_addr + key_len - 8))
    case.line("watch", "add_last_read", "%x" % (b_addr + b_len - 8))
    behind = add_job(0x22, results[1], older.timeout)
    case.doorbell(0)
    case.cycles(20)
    case.doorbell(1)
    case.finish(behind)
    case.finish(older)
    case.line("during", "key_first", "key_last", "add_last_read")
    case.line("cpl_compare", "add_behind_ctmul", "%x" % alone.cpl,
              "%x" % behind.cpl)


# ----------------------------------------------------------------------------
# Rotations and multiplies back to back on other parameter sets
# ----------------------------------------------------------------------------
def case_ring_switch_chain(case):
    """Jobs on three slots with other primes and N, posted on four rings.

    Every ring holds two jobs, so consecutive jobs nearly always change
    slot. After an idle gap one more transform job on each slot follows.
    """
    ps0 = base.new_params(case, 4096, limbs=2)
    sk0 = base.start(case, ps0, rings=(0, 1, 2, 3))
    ps1 = other_params(case, 4096, 2, 1, t=T_SMALL)
    sk1 = load_other(case, 1, ps1)
    ps2 = other_params(case, max_n(case), 2, 2)
    sk2 = load_other(case, 2, ps2)
    sets = {0: (ps0, sk0), 1: (ps1, sk1), 2: (ps2, sk2)}
    plan = ((0, "rotate", 0, 3), (0, "ctmul", 1, None),
            (1, "ctmul", 1, None), (1, "rotate", 2, 5),
            (2, "ptmul", 2, None), (2, "rotate", 1, None),
            (3, "ptmul", 0, None), (3, "ctmul", 1, None))
    jobs = []
    for k, (ring, op, slot, g) in enumerate(plan):
        ps, sk = sets[slot]
        jobs.append(heavy_job(case, ps, sk, op, 2, slot, ring, 0xA0 + k,
                              g=g))
    for ring in range(4):
        case.doorbell(ring)
    for job in jobs:
        case.finish(job)

    case.cycles(30_000)
    tail = [heavy_job(case, ps2, sk2, "ptmul", 2, 2, 0, 0xB0),
            heavy_job(case, ps1, sk1, "rotate", 2, 1, 0, 0xB1, g=3),
            heavy_job(case, ps0, sk0, "ptmul", 2, 0, 0, 0xB2)]
    case.doorbell(0)
    for job in tail:
        case.finish(job)


def names(build):
    return list(GENERATORS)


GENERATORS = {
    "kill_ntt_batch": case_kill_ntt_batch,
    "kill_key_switch": case_kill_key_switch,
    "kill_key_sweep": case_kill_key_sweep,
    "kill_beside_ntt": case_kill_beside_ntt,
    "kill_beside_key": case_kill_beside_key,
    "add_behind_ctmul": case_add_behind_ctmul,
    "ring_switch_chain": case_ring_switch_chain,
}
