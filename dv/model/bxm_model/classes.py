# ============================================================================
# classes.py : malformed classes per operation, watchdog, barrier and resets
# ============================================================================
import numpy as np

from . import cases as base
from . import corners, fhe, images

D = base.D

CLASS_T = 257
CLASS_L = 2
OPS = ("add", "sub", "ptadd", "ptmul", "ctmul", "rotate", "moddrop")
CLASSES = ("slot", "malformed", "bus", "param", "limbs", "noise", "crc",
           "range")
UNLOADED_SLOT = 7
HIGH_NOISE = 0xFF00
RANGE_WORD = 3
ECC_BITS = (3, 17)
WATCHDOG_LIMIT = 1000
WATCHDOG_RESET = D["BXM_WATCHDOG_RESET"]
REG_WATCHDOG = D["BXM_REG_WATCHDOG"]

# Requester that makes the first scratchpad read of each operation
# (Brixham-FHE Unit Interfaces and Micro-ops, section 3)
FIRST_READER = {"add": 3, "sub": 3, "ptadd": 3, "ptmul": 0, "ctmul": 4,
                "rotate": 7, "moddrop": 6}


def err_count(status):
    return D["BXM_REG_ERR_BASE"] + 4 * base.ST[status]


# ----------------------------------------------------------------------------
# Objects of one job
# ----------------------------------------------------------------------------
def base_limbs(op):
    """Limb count at which each operation passes its header checks."""
    return 2 if op in ("ptmul", "ctmul", "moddrop") else 1


class Keys:
    """One key per operation and limb count, shared by the jobs that read it."""

    def __init__(self, case, ps, sk):
        self.case = case
        self.ps = ps
        self.sk = sk
        self.galois = 2 * ps.n - 1
        self.made = {}

    def get(self, op, limbs):
        if (op, limbs) not in self.made:
            if op == "ctmul":
                key = fhe.relin_key(self.ps, self.sk, limbs, self.case.rng)
            else:
                key = fhe.galois_key(self.ps, self.sk, self.galois, limbs,
                                     self.case.rng)
            address, _ = self.case.put_key(self.ps, key)
            self.made[(op, limbs)] = (key, address)
        return self.made[(op, limbs)]


def zero_limb(case, ps, obj_type, est=0, galois=0):
    """A header that claims no limbs, with an empty body."""
    address, _ = case.put_object(obj_type, ps, 0, ps.L, np.zeros(0), est,
                                 galois=galois)
    return address


def class_job(case, ps, sk, keys, op, cls, ring, tag):
    """One job of operation op that must end with the status of class cls."""
    n = ps.n
    limbs = 1 if (op, cls) == ("ctmul", "noise") else base_limbs(op)
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    b_obj = None
    if op in ("add", "sub", "ctmul"):
        b_obj = base.fresh_ct(case, ps, sk, limbs)
    elif op in ("ptadd", "ptmul"):
        b_obj = fhe.Plaintext(base.message(case, ps))
    key_addr = 0
    galois = keys.galois if op == "rotate" else 0
    slot = 0
    reserved = None
    est = 0
    windows = []
    a_kw = {}

    if cls == "slot":
        slot = UNLOADED_SLOT
    elif cls == "malformed":
        reserved = {0: 1 << 12}
    elif cls == "param":
        a_kw["psid"] = (ps.psid % 255) + 1
    elif cls == "noise":
        if op != "ctmul":
            a_ct = fhe.Ciphertext(a_ct.c0, a_ct.c1, a_ct.level, HIGH_NOISE)
        b_est = b_obj.est if isinstance(b_obj, fhe.Ciphertext) else None
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est, b_est)
        assert not ok, "%s keeps its noise budget" % op
    elif cls == "crc":
        a_kw["crc_value"] = images.crc.crc32c_words(a_ct.body()) ^ 0x20
    elif cls == "range":
        a_ct = base.corrupt_ct_word(a_ct, 0, 0, RANGE_WORD, ps.q[0] + 5)
    elif cls == "galois":
        galois = 4
    elif cls not in ("bus", "limbs", "ecc"):
        raise ValueError(cls)
    if cls not in ("noise", "limbs"):
        b_est = b_obj.est if isinstance(b_obj, fhe.Ciphertext) else None
        assert fhe.estimate(ps, op, limbs, a_ct.est, b_est)[1], \
            "%s of %d limbs has no noise budget" % (op, limbs)

    # Operands and key, all claiming no limbs for LIMBS
    if cls == "limbs":
        a_addr = zero_limb(case, ps, D["BXM_OBJ_CT"], a_ct.est)
        a_len = 64
        if isinstance(b_obj, fhe.Ciphertext):
            b_addr = zero_limb(case, ps, D["BXM_OBJ_CT"], b_obj.est)
        elif b_obj is not None:
            b_addr, _ = case.put_pt(ps, b_obj)
        if op == "ctmul":
            key_addr = zero_limb(case, ps, D["BXM_OBJ_RLK"])
        elif op == "rotate":
            key_addr = zero_limb(case, ps, D["BXM_OBJ_GLK"], galois=galois)
        if key_addr:
            # The command check takes the key range at one limb, so the
            # result must lie past it
            case.alloc(32 * n)
    else:
        a_addr, a_len = case.put_ct(ps, a_ct, **a_kw)
        if isinstance(b_obj, fhe.Ciphertext):
            b_addr, _ = case.put_ct(ps, b_obj)
        elif b_obj is not None:
            b_addr, _ = case.put_pt(ps, b_obj)
        if op in ("ctmul", "rotate"):
            key_addr = keys.get(op, limbs)[1]
    if b_obj is None:
        b_addr = 0

    r_limbs = limbs - 1 if op == "moddrop" else limbs
    r_addr = case.put_result(r_limbs, n)
    if cls == "bus":
        kind = "slverr" if OPS.index(op) % 2 == 0 else "decerr"
        windows.append((a_addr + 64, a_addr + 128, kind, "read"))

    extra = corners.KEY_EXTRA if op in ("ctmul", "rotate") else 100_000
    job = case.job(ring, op, slot, tag, a=a_addr, b=b_addr, key=key_addr,
                   result=r_addr, galois=galois,
                   status="malformed" if cls == "malformed" else cls, est=est,
                   timeout=case.timeout_for(6 * limbs * n, extra),
                   reserved=reserved)
    case.expect_zero_header(job)

    # Detection events of the bound (Brixham-FHE Verification, section 1.5)
    state = case.rings[ring]
    command_end = state["base"] + 64 * (job.index % state["size"]) + 56
    if cls in ("slot", "malformed", "galois"):
        events = [("watch", command_end)]
    elif cls == "bus":
        events = [("watch", a_addr + 64)]
    elif cls == "crc":
        events = [("watch", a_addr + a_len - 8)]
    elif cls == "range":
        events = [("watch", a_addr + 64 + 8 * RANGE_WORD)]
    elif cls == "ecc":
        events = []
    else:
        # Keys are shared, and a watch sees only the first read of a byte,
        # so the headers of A and B give the events
        events = [("watch", address + 56) for address in (a_addr, b_addr)
                  if address]
    job.events = [("%s_%s_%d_%d" % (cls, op, ring, k), command, address)
                  for k, (command, address) in enumerate(events)]
    return job, windows


# ----------------------------------------------------------------------------
# Every malformed class with every operation
# ----------------------------------------------------------------------------
def case_class_ops(case):
    """Every malformed class raised once by each operation that can raise it.

    The slot holds two limbs and t = 257, so a multiply of two limbs keeps
    its budget and reaches the body checks, while a multiply of one limb
    ends with NOISE. The jobs that end in the command check, the headers or
    the bodies are posted together on four rings. An ECC job runs alone,
    because its flip lands in the next read of its program's first
    scratchpad reader.
    """
    ps = base.new_params(case, 4096, limbs=CLASS_L, t=CLASS_T)
    sk = base.start(case, ps, rings=(0, 1, 2, 3))
    keys = Keys(case, ps, sk)
    counts = {}

    # Command, header and body classes together
    plan = [(op, cls) for cls in CLASSES for op in OPS]
    plan.append(("rotate", "galois"))
    jobs = []
    windows = []
    for k, (op, cls) in enumerate(plan):
        job, win = class_job(case, ps, sk, keys, op, cls, k % 4, 0x200 + k)
        jobs.append(job)
        windows += win
        counts[job.status] = counts.get(job.status, 0) + 1
    for lo, hi, kind, direction in windows:
        case.line("error_window", "%x" % lo, "%x" % hi, kind, direction)
    for job in jobs:
        base.watch_events(case, job)
    for ring in range(4):
        case.doorbell(ring)
    for job in jobs:
        case.finish(job)
        base.bound_events(case, job)
    case.line("error_clear")

    # Uncorrectable scratchpad error, one operation at a time
    lane = case.cfg["lanes"] // 2 + 3
    case.read(corners.REG_ECC_ULOG, 0)
    for k, op in enumerate(OPS):
        job, _ = class_job(case, ps, sk, keys, op, "ecc", 0, 0x300 + k)
        counts["ecc"] = counts.get("ecc", 0) + 1
        name = "ecc_%s" % op
        case.doorbell(0)
        case.line("spad_read_flip", name, FIRST_READER[op], lane, job.timeout,
                  *ECC_BITS)
        case.finish(job)
        case.line("bound", name, "%x" % job.cpl, 20000)
        case.line("expect_log", "%x" % corners.REG_ECC_ULOG, name)
        case.write(corners.REG_ECC_ULOG, corners.LOG_VALID)

    # ERR is counted after the write response of the completion
    case.cycles(case.max_latency + 200)
    for status, count in sorted(counts.items()):
        case.read(err_count(status), count)

    # A good job afterwards must be exact
    good, _ = base.run_linear(case, ps, sk, "add", 1, tag=0x3FF)
    case.doorbell(0)
    case.finish(good)


# ----------------------------------------------------------------------------
# Watchdog expiry
# ----------------------------------------------------------------------------
def case_watchdog(case):
    """Jobs aborted by the WATCHDOG limit, then a job under the reset limit.

    A limit of 0 ends the add as its compute starts. The rotation runs
    alone, so its compute starts once operand A is in, and the completion
    must follow the last beat of A within the limit and the abort bound.
    """
    ps = base.new_params(case, 4096, limbs=1)
    sk = base.start(case, ps)
    case.read(REG_WATCHDOG, WATCHDOG_RESET)

    case.write(REG_WATCHDOG, 0)
    case.read(REG_WATCHDOG, 0)
    a_addr, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, 1))
    b_addr, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, 1))
    r_addr = case.put_result(1, ps.n)
    first = case.job(0, "add", 0, 0xD0, a=a_addr, b=b_addr, result=r_addr,
                     status="watchdog",
                     timeout=case.timeout_for(6 * ps.n))
    case.expect_zero_header(first)
    case.doorbell(0)
    case.finish(first)

    case.write(REG_WATCHDOG, WATCHDOG_LIMIT)
    g = 2 * ps.n - 1
    glk = fhe.galois_key(ps, sk, g, 1, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    a_addr, a_len = case.put_ct(ps, base.fresh_ct(case, ps, sk, 1))
    r_addr = case.put_result(1, ps.n)
    second = case.job(0, "rotate", 0, 0xD1, a=a_addr, key=key_addr,
                      result=r_addr, galois=g, status="watchdog",
                      timeout=case.timeout_for(6 * ps.n, corners.KEY_EXTRA))
    case.expect_zero_header(second)
    base.wb_watch(case, "expired", r_addr, 1, ps.n, second.cpl)
    case.line("watch", "operand_end", "%x" % (a_addr + a_len - 8))
    case.doorbell(0)
    case.finish(second)
    case.line("bound", "operand_end", "%x" % second.cpl,
              WATCHDOG_LIMIT + 20000)
    case.line("wb_expect", "expired", 0)
    case.cycles(case.max_latency + 200)
    case.read(err_count("watchdog"), 2)

    case.write(REG_WATCHDOG, WATCHDOG_RESET)
    again, _ = corners.rotate_job(case, ps, base.fresh_ct(case, ps, sk, 1), g,
                                  glk, key_addr, 0xD2)
    case.doorbell(0)
    case.finish(again)
    case.read(err_count("watchdog"), 2)


# ----------------------------------------------------------------------------
# Both in-flight indices busy with barrier jobs behind them
# ----------------------------------------------------------------------------
def case_barrier_both_busy(case):
    """Three adds posted together, the second and third with BARRIER set.

    The first add holds index 0 and the second waits for it in index 1,
    so the third is accepted with both indices busy and waits for one.
    Each barrier job reads nothing before every older job has written its
    result.
    """
    limbs = 2
    ps = base.new_params(case, 4096, limbs=limbs)
    sk = base.start(case, ps)
    jobs = []
    for k in range(3):
        result = case.put_result(limbs, ps.n)
        job, _ = base.linear_into(case, ps, sk, ("add", "sub", "add")[k],
                                  limbs, result, tag=0xB0 + k,
                                  barrier=1 if k else 0)
        job.timeout *= 3
        jobs.append(job)
    for k, job in enumerate(jobs):
        words = case.rings[0]["commands"][job.index]
        case.line("watch", "a_%d" % k, "%x" % words[D["BXM_CMD_WORD_A"]])
        case.line("watch", "b_end_%d" % k,
                  "%x" % (words[D["BXM_CMD_WORD_B"]] + 64 + 16 * limbs * ps.n
                          - 8))
    case.doorbell(0)
    both = (1 << D["BXM_STATUS_JOB0"]) | (1 << D["BXM_STATUS_JOB1"])
    case.poll(base.REG_STATUS, both, both, 50_000)
    for job in jobs:
        case.finish(job)
    case.line("order", "b_end_0", "a_1")
    case.line("order", "b_end_0", "a_2")
    case.line("order", "b_end_1", "a_2")


# ----------------------------------------------------------------------------
# Resets during write-back
# ----------------------------------------------------------------------------
def case_reset_write_back(case, soft):
    """Reset of either kind while body writes of a result are unanswered.

    The result buffer starts with a valid header of an older ciphertext, so
    the header must read zero after the killed write-back, as for an abort
    during write-back. The same add then runs again into the same buffer
    and must be exact.
    """
    n = 4096
    limbs = min(2, case.cfg["lmax"])
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps)
    old_ct = base.fresh_ct(case, ps, sk, limbs)
    r_addr = case.put_result(limbs, n)
    case.mem.put(r_addr, images.header(D["BXM_OBJ_CT"], ps.psid, ps.logn,
                                       limbs, old_ct.level, old_ct.body(),
                                       old_ct.est))
    case.mem.put(r_addr + 64, old_ct.body())
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_ct = base.fresh_ct(case, ps, sk, limbs)
    b_addr, _ = case.put_ct(ps, b_ct)
    res = fhe.op_add(ps, a_ct, b_ct)
    res.est, ok = fhe.estimate(ps, "add", limbs, a_ct.est, b_ct.est)
    assert ok
    killed = case.job(0, "add", 0, 0xE1, a=a_addr, b=b_addr, result=r_addr,
                      est=res.est, timeout=case.timeout_for(6 * limbs * n))
    base.wb_watch(case, "killed", r_addr, limbs, n, killed.cpl)
    case.doorbell(0)
    case.line("wait_wb_body", "killed", killed.timeout)

    # Ring 2 base written and ID read in the first cycle after the reset
    access = corners.first_access(case, 2, base.REG_ID, D["BXM_ID_VALUE"],
                                  0xFFFFFFFF)
    if soft:
        case.line("soft_reset_then_write", 200_000, *access)
        case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, 1000)
    else:
        case.line("reset_then_write", 10, *access)
    corners.expect_cleared_reset_state(case)
    corners.expect_untouched(case, killed, "killed")

    corners.ring_after_access(case, 2, cq_set=1)
    case.load_slot(0, ps)
    case.enable()
    again = case.job(2, "add", 0, 0xE2, a=a_addr, b=b_addr, result=r_addr,
                     est=res.est, timeout=killed.timeout)
    case.expect_result(again, ps, res)
    base.wb_watch(case, "again", r_addr, limbs, n, again.cpl)
    case.doorbell(2)
    case.finish(again)
    case.line("wb_expect", "again", 1)


# ----------------------------------------------------------------------------
# Registry
# ----------------------------------------------------------------------------
GENERATORS = {
    "mal_class_ops": case_class_ops,
    "watchdog_expiry": case_watchdog,
    "barrier_both_busy": case_barrier_both_busy,
    "reset_write_back": lambda case: case_reset_write_back(case, False),
    "soft_reset_write_back": lambda case: case_reset_write_back(case, True),
}


def names(build):
    return list(GENERATORS)
