# ============================================================================
# meets.py : requests that meet on one address or resource
# ============================================================================
import numpy as np

from . import cases as base
from . import corners, fhe, images, params
from .images import Memory
from .stream import command_event, expect_cpl_line, finish_all, rejected

D = base.D
ST = base.ST
ring_reg = base.ring_reg

REG_SLOT_INDEX = D["BXM_REG_SLOT_INDEX"]
REG_SLOT_ADDR_LO = D["BXM_REG_SLOT_ADDR_LO"]
REG_SLOT_ADDR_HI = D["BXM_REG_SLOT_ADDR_HI"]
REG_SLOT_CTRL = D["BXM_REG_SLOT_CTRL"]
REG_SLOT_STATUS = D["BXM_REG_SLOT_STATUS"]
REG_WATCHDOG = D["BXM_REG_WATCHDOG"]
WATCHDOG_RESET = D["BXM_WATCHDOG_RESET"]
STATUS_SRST = 1 << D["BXM_STATUS_SRST"]
STATUS_JOBS = (1 << D["BXM_STATUS_JOB0"]) | (1 << D["BXM_STATUS_JOB1"])
SLOT_MASK = 0xF1FF
REBASE_OFFSET = 0x1_0000
SOFT_RESET_TIMEOUT = 400_000
LOAD_TIMEOUT = 3_000_000
SWEEP_RING_STRIDE = 0x1000
SWEEP_CQ_STRIDE = 0x400
SWEEP_SIZE_LOG2 = 4
VERDICT_BEFORE = 3
VERDICT_AFTER = 8
WATCHDOG_LOW = 1000
WATCHDOG_MARGIN = 500


# ----------------------------------------------------------------------------
# Shared steps
# ----------------------------------------------------------------------------
def err_register(status):
    return D["BXM_REG_ERR_BASE"] + 4 * ST[status]


def disable(case):
    case.write(base.REG_CTRL, 0)


def soft_reset(case):
    case.write(base.REG_CTRL, base.CTRL_SOFT_RESET)
    case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, SOFT_RESET_TIMEOUT)
    case.read(base.REG_STATUS, 0)


def fresh_rings(case, rings, size_log2, cq_set, offset):
    """Sizes rings at new bases, so no command of an earlier pass is reused."""
    for ring in rings:
        ring_base = base.RING_MEM + base.RING_STRIDE * ring + offset
        cq = base.CQ_MEM + base.CQ_SET_STRIDE * cq_set + base.CQ_STRIDE * ring
        size = 1 << size_log2
        case.mem.put(cq, np.zeros(2 * size, dtype=np.uint64))
        case.write(ring_reg(ring, "BASE_LO"), ring_base & 0xFFFFFFFF)
        case.write(ring_reg(ring, "BASE_HI"), ring_base >> 32)
        case.write(ring_reg(ring, "SIZE_LOG2"), size_log2)
        case.write(ring_reg(ring, "CQ_LO"), cq & 0xFFFFFFFF)
        case.write(ring_reg(ring, "CQ_HI"), cq >> 32)
        case.rings[ring] = {"base": ring_base, "cq": cq, "size": size,
                            "count": 0, "posted": 0, "commands": []}


def expect_pending(case, jobs, label):
    """Completion entries that must still be zero."""
    memory = Memory()
    for job in jobs:
        memory.put(job.cpl, np.zeros(2, dtype=np.uint64))
    name = "expect_%s_%s.hex" % (case.name, label)
    case.expects[name] = memory
    case.line("expect_mem", name)


def ct_image(ps, ct):
    head = images.header(D["BXM_OBJ_CT"], ps.psid, ps.logn, ct.limbs,
                         ct.level, ct.body(), ct.est)
    return np.concatenate([np.asarray(head, dtype=np.uint64), ct.body()])


def expect_words(case, address, words, label):
    memory = Memory()
    memory.put(address, words)
    name = "expect_%s_%s.hex" % (case.name, label)
    case.expects[name] = memory
    return name


def round_robin(queues, last):
    """Fetch order of ring queues made ready together, after ring last."""
    queues = [list(queue) for queue in queues]
    order = []
    while any(queues):
        for step in range(1, 5):
            ring = (last + step) % 4
            if queues[ring]:
                order.append(queues[ring].pop(0))
                last = ring
                break
    return order, last


def place_object(case, address, ps, obj_type, limbs, level, body, est=0,
                 galois=0):
    """Puts an object at a chosen address instead of the next free one."""
    head = images.header(obj_type, ps.psid, ps.logn, limbs, level, body, est,
                         galois)
    case.mem.put(address, head)
    case.mem.put(address + 64, np.asarray(body, dtype=np.uint64).ravel())
    return 64 + 8 * np.asarray(body).size


def start_load_at(case, slot, ps):
    """Places a parameter object, starts its load, returns the last word."""
    address = case.alloc(64 + 8 * ps.image.size)
    case.mem.put(address, images.header(D["BXM_OBJ_PARAM"], ps.psid, ps.logn,
                                        ps.L, 0, ps.image))
    case.mem.put(address + 64, ps.image)
    case.write(REG_SLOT_INDEX, slot)
    case.write(REG_SLOT_ADDR_LO, address & 0xFFFFFFFF)
    case.write(REG_SLOT_ADDR_HI, address >> 32)
    case.write(REG_SLOT_CTRL, 1)
    return address, address + 64 + 8 * (ps.image.size - 1)


def poll_loaded(case, loaded, mask_slots, timeout=LOAD_TIMEOUT):
    case.poll(REG_SLOT_STATUS, (base.LOAD["ok"] << base.SLOT_RESULT_LOW) | loaded,
              (0xF << base.SLOT_RESULT_LOW) | base.SLOT_BUSY | mask_slots,
              timeout)


# ----------------------------------------------------------------------------
# Fetch order, doorbells and the enable bit
# ----------------------------------------------------------------------------
def post_disabled(case, queues, label):
    """Rings the doorbells of the queues with ENABLE clear, checks the wait."""
    jobs = [job for queue in queues for job in queue]
    heads = {ring: case.rings[ring]["posted"] for ring in range(4)
             if queues[ring]}
    for job in jobs:
        base.watch_events(case, job)
    for ring in range(4):
        if queues[ring]:
            case.doorbell(ring)
    case.cycles(3000)
    for ring, head in heads.items():
        case.read(ring_reg(ring, "HEAD"), head % case.rings[ring]["size"])
    expect_pending(case, jobs, label)
    case.enable()


def case_fetch_order(case):
    case.line("latency", 200, 200)
    case.setup_rings(range(4), size_log2=4)

    # Round one, all four rings ready as ENABLE is set, ring 0 first
    counts = (3, 2, 3, 1)
    queues = [[] for _ in range(4)]
    tag = 0x300
    for ring in range(4):
        for k in range(counts[ring]):
            if (ring, k) == (0, 1):
                job = case.job(0, "add", 7, 0x3EE, status="bus")
                job.tag = 0
                entry = case.rings[0]["base"] + 64 * job.index
                job.events = [("fetch_error", "watch", entry)]
                case.line("error_window", "%x" % entry, "%x" % (entry + 64),
                          "slverr", "read")
            else:
                job = rejected(case, ring, "slot", tag)
            tag += 1
            queues[ring].append(job)
    order, last = round_robin(queues, 3)
    post_disabled(case, queues, "round1_waiting")
    finish_all(case, order)
    case.line("cpl_order", *["%x" % job.cpl for job in order])
    case.line("error_clear")

    # Round two, rings 0, 1 and 3 ready together, ring 3 first after ring 2
    disable(case)
    queues = [[] for _ in range(4)]
    for ring in (0, 1, 3):
        queues[ring].append(rejected(case, ring, "slot", tag))
        tag += 1
    order, last = round_robin(queues, last)
    assert [job.ring for job in order] == [3, 0, 1]
    post_disabled(case, queues, "round2_waiting")
    finish_all(case, order)
    case.line("cpl_order", *["%x" % job.cpl for job in order])

    # Round three after a software reset, which puts ring 0 first again.
    # Ring 1 was served last, so a kept pointer would start at ring 2.
    soft_reset(case)
    fresh_rings(case, (1, 2, 3), 4, 1, REBASE_OFFSET)
    queues = [[] for _ in range(4)]
    for ring in (1, 2, 3):
        queues[ring].append(rejected(case, ring, "slot", tag))
        tag += 1
    order, _ = round_robin(queues, 3)
    post_disabled(case, queues, "round3_waiting")
    finish_all(case, order)
    case.line("cpl_order", *["%x" % job.cpl for job in order])


def case_doorbell_sweep(case):
    case.line("latency", 200, 200)
    case.setup_rings((0,), size_log2=8)
    case.enable()
    err = err_register("slot")
    case.write(err, 0)

    # The second doorbell of each pair steps one cycle at a time across the
    # first command's fetch, so it meets the read and the HEAD update
    delays = [0, 1, 2, 3, 5, 8, 13, 21, 50, 100, 150] + list(range(185, 246))
    for k, delay in enumerate(delays):
        first = rejected(case, 0, "slot", 0x400 + 2 * k)
        second = rejected(case, 0, "slot", 0x401 + 2 * k)
        base.watch_events(case, first)
        base.watch_events(case, second)
        case.write(ring_reg(0, "TAIL"), first.index + 1)
        if delay:
            case.cycles(delay)
        case.write(ring_reg(0, "TAIL"), second.index + 1)
        finish_all(case, [first, second])
        case.line("cpl_order", "%x" % first.cpl, "%x" % second.cpl)

    total = 2 * len(delays)
    case.poll(err, total, 0xFFFFFFFF, 1000)
    case.read(ring_reg(0, "HEAD"), total % 256)


def case_enable_clear(case):
    ps = base.new_params(case, 4096, limbs=min(2, case.cfg["lmax"]))
    sk = base.start(case, ps, rings=(0, 1))
    limbs = ps.L

    # Two jobs run and one waits for an index as ENABLE is cleared
    running = [base.run_linear(case, ps, sk, op, limbs, ring=0, tag=0x500 + k)[0]
               for k, op in enumerate(("add", "sub", "ptadd"))]
    case.doorbell(0)
    case.poll(base.REG_STATUS, STATUS_JOBS, STATUS_JOBS, 50_000)
    case.poll(ring_reg(0, "HEAD"), 3, 0xFFFF, 50_000)
    case.cycles(200)
    disable(case)

    # Commands posted now stay in their rings until ENABLE is set again
    held = [base.run_linear(case, ps, sk, "add", 1, ring=ring, tag=0x510 + ring)[0]
            for ring in (0, 1)]
    case.doorbell(0)
    case.doorbell(1)
    for job in running:
        case.finish(job)
    case.cycles(3000)
    case.read(ring_reg(0, "HEAD"), 3)
    case.read(ring_reg(1, "HEAD"), 0)
    case.read(base.REG_STATUS, 0, STATUS_JOBS)
    expect_pending(case, held, "held")
    case.enable()
    for job in held:
        case.finish(job)


# ----------------------------------------------------------------------------
# Ranges shared by two jobs
# ----------------------------------------------------------------------------
def linear_job(case, ps, sk, op, limbs, ring, tag, a_ct=None, a_addr=None,
               result=None):
    a_ct = a_ct or base.fresh_ct(case, ps, sk, limbs)
    if a_addr is None:
        a_addr, _ = case.put_ct(ps, a_ct)
    b_ct = base.fresh_ct(case, ps, sk, limbs)
    b_addr, b_len = case.put_ct(ps, b_ct)
    res = (fhe.op_add if op == "add" else fhe.op_sub)(ps, a_ct, b_ct)
    res.est, ok = fhe.estimate(ps, op, limbs, a_ct.est, b_ct.est)
    assert ok
    if result is None:
        result = case.put_result(limbs, ps.n)
    job = case.job(ring, op, 0, tag, a=a_addr, b=b_addr, result=result,
                   est=res.est, timeout=2 * case.timeout_for(6 * limbs * ps.n))
    case.expect_result(job, ps, res)
    job.a_addr, job.b_addr, job.b_len = a_addr, b_addr, b_len
    return job, res


def run_pair(case, older, younger, names=None):
    for name, address in names or ():
        case.line("watch", name, "%x" % address)
    case.doorbell(older.ring)
    case.cycles(20)
    case.doorbell(younger.ring)
    case.finish(older)
    case.finish(younger)
    for name, _ in names or ():
        case.line("bound", name, "%x" % younger.cpl, 20000)


def garbage_header(words):
    """Checks that result words placed under a header fail its magic."""
    assert int(words[0]) & 0xFFFFFFFF != D["BXM_MAGIC"]


def case_overlap_partial(case):
    n = 4096
    limbs = min(2, case.cfg["lmax"])
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps, rings=(0, 1))
    body_bytes = 16 * limbs * n

    # Operand header of the younger job in the last 64 bytes of the older
    # job's result body. Read after the older job, it holds result words.
    older, res = linear_job(case, ps, sk, "add", limbs, 0, 0x601)
    end = older.result + 64 + body_bytes
    case.alloc(64 + body_bytes)
    stale = base.fresh_ct(case, ps, sk, limbs)
    place_object(case, end - 64, ps, D["BXM_OBJ_CT"], limbs, stale.level,
                 stale.body(), stale.est)
    garbage_header(res.body()[-8:])
    b_addr, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, limbs))
    younger = case.job(1, "add", 0, 0x602, a=end - 64, b=b_addr,
                       result=case.put_result(limbs, n), status="param",
                       timeout=older.timeout)
    case.expect_zero_header(younger)
    run_pair(case, older, younger, (("operand_a_header", end - 8),
                                    ("operand_b_header", b_addr + 56)))

    # Key header of a younger rotation in the last 64 bytes of the older
    # job's result body
    older, res = linear_job(case, ps, sk, "add", limbs, 0, 0x603)
    end = older.result + 64 + body_bytes
    g = 2 * n - 1
    glk = fhe.galois_key(ps, sk, g, 1, case.rng)
    case.alloc(64 + 8 * glk.body().size)
    place_object(case, end - 64, ps, D["BXM_OBJ_GLK"], 1, glk.level,
                 glk.body(), galois=g)
    garbage_header(res.body()[-8:])
    a_addr, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, 1))
    younger = case.job(1, "rotate", 0, 0x604, a=a_addr, key=end - 64,
                       result=case.put_result(1, n), galois=g, status="param",
                       timeout=older.timeout)
    case.expect_zero_header(younger)
    run_pair(case, older, younger, (("key_operand_header", a_addr + 56),
                                    ("key_header", end - 8)))

    # Result of a younger one-limb add inside the older job's result body,
    # so memory ends with the younger result over the tail of the older one
    older, res = linear_job(case, ps, sk, "add", limbs, 0, 0x605)
    inner = older.result + 64 + body_bytes - 4096
    case.alloc(64 + 16 * n)
    younger, inner_res = linear_job(case, ps, sk, "sub", 1, 1, 0x606,
                                    result=inner)
    kept = ct_image(ps, res)[:(inner - older.result) // 8]
    older.expect = expect_words(case, older.result, kept, "older_kept")
    run_pair(case, older, younger)


def case_overlap_result_operands(case):
    n = 4096
    limbs = min(2, case.cfg["lmax"])
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps)
    body_bytes = 16 * limbs * n

    # Result header inside the body of A, the result running on into B
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    result = a_addr + 64 + 8 * n
    assert result + 64 + body_bytes > a_addr + 4096 * ((64 + body_bytes) // 4096 + 1)
    job, _ = linear_job(case, ps, sk, "add", limbs, 0, 0x701, a_ct=a_ct,
                        a_addr=a_addr, result=result)
    case.doorbell(0)
    case.finish(job)

    # Result starting two lines ahead of A, over its header and body
    case.alloc(4096)
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    job, _ = linear_job(case, ps, sk, "sub", limbs, 0, 0x702, a_ct=a_ct,
                        a_addr=a_addr, result=a_addr - 128)
    case.doorbell(0)
    case.finish(job)

    # Result exactly over B
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_ct = base.fresh_ct(case, ps, sk, limbs)
    b_addr, _ = case.put_ct(ps, b_ct)
    res = fhe.op_add(ps, a_ct, b_ct)
    res.est, _ = fhe.estimate(ps, "add", limbs, a_ct.est, b_ct.est)
    job = case.job(0, "add", 0, 0x703, a=a_addr, b=b_addr, result=b_addr,
                   est=res.est, timeout=case.timeout_for(6 * limbs * n))
    case.expect_result(job, ps, res)
    case.doorbell(0)
    case.finish(job)


# ----------------------------------------------------------------------------
# Rejected commands beside jobs
# ----------------------------------------------------------------------------
def case_reject_overlap_barrier(case):
    n = 1 << case.cfg["logn_max"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps, rings=(0, 1))
    a_ct = base.fresh_ct(case, ps, sk, ps.L)
    long_job, _ = linear_job(case, ps, sk, "add", ps.L, 0, 0x801, a_ct=a_ct)

    # Rejected commands with BARRIER set that name the running job's
    # operands and result, then a valid job that writes what they name
    late_result = case.put_result(1, n)
    slot_reject = case.job(1, "add", 7, 0x802, a=long_job.result,
                           b=long_job.b_addr, result=long_job.a_addr,
                           barrier=1, status="slot")
    opcode_reject = case.job(1, "add", 0, 0x803, a=long_job.a_addr,
                             b=late_result, result=long_job.result,
                             barrier=1, opcode=0x0F, status="malformed")
    for job in (slot_reject, opcode_reject):
        command_event(case, job, "barrier_reject")
        base.watch_events(case, job)
    after, _ = linear_job(case, ps, sk, "add", 1, 1, 0x804,
                          result=late_result)

    case.doorbell(0)
    case.cycles(3000)
    case.doorbell(1)
    finish_all(case, [slot_reject, opcode_reject])
    expect_pending(case, [long_job], "long_pending")
    case.finish(long_job)
    case.finish(after)
    case.line("expect_mem", expect_words(case, long_job.a_addr,
                                         ct_image(ps, a_ct), "a_untouched"))
    case.line("cpl_order", "%x" % slot_reject.cpl, "%x" % opcode_reject.cpl,
              "%x" % long_job.cpl)


# ----------------------------------------------------------------------------
# Slot loads that meet commands, jobs and other loads
# ----------------------------------------------------------------------------
def case_reload_queued(case):
    slot = 3
    n = 4096
    old_ps = base.new_params(case, n, limbs=min(4, case.cfg["lmax"]))
    sk = base.start(case, old_ps, slot=slot, rings=(0, 1))
    new_ps = params.ParamSet(n, min(2, case.cfg["lmax"]), base.T_DEFAULT,
                             psid=(old_ps.psid + 100) % 256,
                             seed=case.seed + 1)
    new_sk = fhe.SecretKey(new_ps, case.rng)

    # Two running jobs and one accepted job waiting for an index, all on
    # the old contents
    old_jobs = [base.run_linear(case, old_ps, sk, op, limbs, ring=0, slot=slot,
                                tag=0x900 + k)[0]
                for k, (op, limbs) in enumerate((("add", old_ps.L),
                                                 ("sub", old_ps.L),
                                                 ("add", 1)))]
    for job in old_jobs:
        job.timeout *= 3
    new_job, _ = base.run_linear(case, new_ps, new_sk, "add", new_ps.L, ring=1,
                                 slot=slot, tag=0x910)
    behind = rejected(case, 1, "slot", 0x911)
    base.watch_events(case, behind)

    case.doorbell(0)
    case.poll(base.REG_STATUS, STATUS_JOBS, STATUS_JOBS, 50_000)
    case.poll(ring_reg(0, "HEAD"), 3, 0xFFFF, 50_000)
    case.cycles(200)
    _, load_end = start_load_at(case, slot, new_ps)
    case.line("watch", "load_end", "%x" % load_end)
    case.read(REG_SLOT_STATUS, base.SLOT_BUSY, base.SLOT_BUSY)
    case.doorbell(1)
    for job in old_jobs:
        case.finish(job)
    poll_loaded(case, 1 << slot, 1 << slot)
    case.finish(new_job)
    finish_all(case, [behind])
    case.line("order", "load_end", behind.events[0][0])


def case_load_other_slot(case):
    n = 4096
    ps = base.new_params(case, n)
    sk = base.start(case, ps, rings=(0,))
    other_ps = params.ParamSet(n, min(2, case.cfg["lmax"]), base.T_DEFAULT,
                               psid=(ps.psid + 50) % 256, seed=case.seed + 2)
    other_sk = fhe.SecretKey(other_ps, case.rng)
    limbs = ps.L

    # A plaintext multiply on slot 0 in its transforms while slot 3 loads
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    a_addr, a_len = case.put_ct(ps, a_ct)
    pt = fhe.Plaintext(base.message(case, ps))
    b_addr, b_len = case.put_pt(ps, pt)
    res = fhe.op_ptmul(ps, a_ct, pt)
    res.est, ok = fhe.estimate(ps, "ptmul", limbs, a_ct.est)
    assert ok
    job = case.job(0, "ptmul", 0, 0xA01, a=a_addr, b=b_addr,
                   result=case.put_result(limbs, n), est=res.est,
                   timeout=case.timeout_for(6 * limbs * n, 400_000))
    case.expect_result(job, ps, res)
    case.line("watch", "a_last", "%x" % (a_addr + a_len - 8))
    case.line("watch", "pt_last", "%x" % (b_addr + b_len - 8))
    case.doorbell(0)
    case.line("wait_watch", "a_last", 400_000)
    case.line("wait_watch", "pt_last", 400_000)
    start_load_at(case, 3, other_ps)
    poll_loaded(case, 0x09, 0x09, 20_000)
    expect_pending(case, [job], "ptmul_pending")
    case.finish(job)

    other, _ = base.run_linear(case, other_ps, other_sk, "add", other_ps.L,
                               ring=0, slot=3, tag=0xA02)
    case.doorbell(0)
    case.finish(other)


def case_load_during_load(case):
    n = 4096
    first_ps = base.new_params(case, n, limbs=min(2, case.cfg["lmax"]))
    second_ps = params.ParamSet(n, 1, base.T_DEFAULT,
                                psid=(first_ps.psid + 70) % 256,
                                seed=case.seed + 3)
    case.line("latency", 1000, 1000)
    case.setup_rings((0,))
    case.enable()
    first_sk = fhe.SecretKey(first_ps, case.rng)
    second_sk = fhe.SecretKey(second_ps, case.rng)

    # A second start, slot index and address written while slot 3 loads
    start_load_at(case, 3, first_ps)
    case.read(REG_SLOT_STATUS, base.SLOT_BUSY, base.SLOT_BUSY)
    second_addr = case.alloc(64 + 8 * second_ps.image.size)
    case.mem.put(second_addr, images.header(D["BXM_OBJ_PARAM"], second_ps.psid,
                                            second_ps.logn, second_ps.L, 0,
                                            second_ps.image))
    case.mem.put(second_addr + 64, second_ps.image)
    case.write(REG_SLOT_INDEX, 4)
    case.write(REG_SLOT_ADDR_LO, second_addr & 0xFFFFFFFF)
    case.write(REG_SLOT_ADDR_HI, second_addr >> 32)
    case.write(REG_SLOT_CTRL, 1)
    case.read(REG_SLOT_STATUS, base.SLOT_BUSY, base.SLOT_BUSY)
    case.read(REG_SLOT_INDEX, 4)
    case.read(REG_SLOT_ADDR_LO, second_addr & 0xFFFFFFC0)

    # Slot 4 has no load under way, so a command on it is rejected at once
    a_addr, _ = case.put_ct(second_ps, base.fresh_ct(case, second_ps,
                                                     second_sk, 1))
    b_addr, _ = case.put_ct(second_ps, base.fresh_ct(case, second_ps,
                                                     second_sk, 1))
    early = case.job(0, "add", 4, 0xB01, a=a_addr, b=b_addr,
                     result=case.put_result(1, n), status="slot")
    case.expect_zero_header(early)
    command_event(case, early, "slot4")
    base.watch_events(case, early)
    case.doorbell(0)
    finish_all(case, [early])
    case.read(REG_SLOT_STATUS, base.SLOT_BUSY, base.SLOT_BUSY)
    poll_loaded(case, 0x08, 0x18)

    # The next start takes slot 4 and the address written during the load
    case.write(REG_SLOT_CTRL, 1)
    poll_loaded(case, 0x18, 0x18)
    case.line("latency", 200, 200)
    jobs = [base.run_linear(case, first_ps, first_sk, "add", first_ps.L,
                            ring=0, slot=3, tag=0xB02)[0],
            base.run_linear(case, second_ps, second_sk, "add", 1, ring=0,
                            slot=4, tag=0xB03)[0]]
    case.doorbell(0)
    for job in jobs:
        case.finish(job)


def case_two_accepted(case):
    n = 1 << case.cfg["logn_max"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps)

    # A short add and a long plaintext multiply take both indices, two adds
    # are accepted behind them, and a rejected command follows. It can be
    # fetched only once the first waiting add has an index, that is after
    # the short add has ended.
    short, _ = base.run_linear(case, ps, sk, "add", 1, tag=0x1101)
    a_ct = base.fresh_ct(case, ps, sk, ps.L)
    a_addr, _ = case.put_ct(ps, a_ct)
    pt = fhe.Plaintext(base.message(case, ps))
    b_addr, _ = case.put_pt(ps, pt)
    res = fhe.op_ptmul(ps, a_ct, pt)
    res.est, ok = fhe.estimate(ps, "ptmul", ps.L, a_ct.est)
    assert ok
    long_job = case.job(0, "ptmul", 0, 0x1102, a=a_addr, b=b_addr,
                        result=case.put_result(ps.L, n), est=res.est,
                        timeout=case.timeout_for(6 * ps.L * n, 400_000))
    case.expect_result(long_job, ps, res)
    waiting = [base.run_linear(case, ps, sk, "add", 1, tag=0x1103 + k)[0]
               for k in range(2)]
    for job in waiting:
        job.timeout = long_job.timeout
    behind = rejected(case, 0, "slot", 0x1105)
    base.watch_events(case, behind)
    case.doorbell(0)
    finish_all(case, [short, behind, long_job] + waiting)
    case.line("cpl_order", "%x" % short.cpl, "%x" % behind.cpl)


def shared_job(case, ps, op, ring, tag, a_ct, b_obj=None, b_addr=0,
               key=None, key_addr=0, g=0):
    """PTMUL, CTMUL or rotation that reads a shared plaintext or key."""
    limbs = a_ct.limbs
    a_addr, _ = case.put_ct(ps, a_ct)
    if op == "ptmul":
        res = fhe.op_ptmul(ps, a_ct, b_obj)
        res.est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    elif op == "ctmul":
        res = fhe.op_ctmul(ps, a_ct, b_obj, key)
        res.est, ok = fhe.estimate(ps, op, limbs, a_ct.est, b_obj.est)
    else:
        res = fhe.op_rotate(ps, a_ct, g, key)
        res.est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    assert ok
    job = case.job(ring, op, 0, tag, a=a_addr, b=b_addr, key=key_addr,
                   result=case.put_result(limbs, ps.n), galois=g, est=res.est,
                   timeout=case.timeout_for(6 * limbs * ps.n, 2_000_000))
    case.expect_result(job, ps, res)
    return job


def case_shared_objects(case):
    n = 4096
    limbs = min(2, case.cfg["lmax"])
    ps = base.new_params(case, n, limbs=limbs, t=257)
    sk = base.start(case, ps, rings=(0, 1))
    g = 2 * n - 1
    glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
    glk_addr, _ = case.put_key(ps, glk)
    rlk = fhe.relin_key(ps, sk, limbs, case.rng)
    rlk_addr, _ = case.put_key(ps, rlk)
    pt = fhe.Plaintext(base.message(case, ps))
    pt_addr, _ = case.put_pt(ps, pt)
    shared_b = base.fresh_ct(case, ps, sk, limbs)
    shared_b_addr, _ = case.put_ct(ps, shared_b)

    # Each pair reads one key, plaintext or operand B, the second job on
    # the other ring posted while the first runs
    shares = (("rotate", {"key": glk, "key_addr": glk_addr, "g": g}),
              ("ptmul", {"b_obj": pt, "b_addr": pt_addr}),
              ("ctmul", {"b_obj": shared_b, "b_addr": shared_b_addr,
                         "key": rlk, "key_addr": rlk_addr}))
    for k, (op, objects) in enumerate(shares):
        pair = [shared_job(case, ps, op, ring, 0x1300 + 0x10 * k + ring,
                           base.fresh_ct(case, ps, sk, limbs), **objects)
                for ring in (0, 1)]
        case.doorbell(0)
        case.cycles(20)
        case.doorbell(1)
        case.poll(base.REG_STATUS, STATUS_JOBS, STATUS_JOBS, 50_000)
        for job in pair:
            case.finish(job)


def case_body_stream_order(case):
    n = 4096
    ps = base.new_params(case, n)
    sk = base.start(case, ps, rings=(0, 1))

    # In-order responses at a fixed latency, so the R beats of the watched
    # words follow the order of their AR requests
    older, _ = linear_job(case, ps, sk, "add", ps.L, 0, 0x1401)
    older_a_end = older.a_addr + 64 + 16 * ps.L * n - 8
    older_b_end = older.b_addr + older.b_len - 8
    younger, _ = linear_job(case, ps, sk, "sub", 1, 1, 0x1402)
    for name, address in (("older_a_last", older_a_end),
                          ("older_b_last", older_b_end),
                          ("younger_a_first", younger.a_addr + 64),
                          ("younger_b_first", younger.b_addr + 64)):
        case.line("watch", name, "%x" % address)
    case.doorbell(0)
    case.cycles(20)
    case.doorbell(1)
    case.finish(older)
    case.finish(younger)
    for first in ("older_a_last", "older_b_last"):
        for second in ("younger_a_first", "younger_b_first"):
            case.line("order", first, second)


def case_reload_limbs(case):
    slot = 2
    n = 4096
    old_ps = base.new_params(case, n, limbs=2)
    case.line("latency", 200, 200)
    case.setup_rings((0, 1))
    case.load_slot(slot, old_ps)
    case.enable()
    new_ps = params.ParamSet(n, 1, base.T_DEFAULT,
                             psid=(old_ps.psid + 90) % 256, seed=case.seed + 4)
    old_sk = fhe.SecretKey(old_ps, case.rng)
    new_sk = fhe.SecretKey(new_ps, case.rng)

    # A modulus drop that is legal on the old two limbs waits for the load
    # and meets L = 1, then a stream of adds on both rings runs on the new
    # contents without holding the load off
    a_addr, _ = case.put_ct(old_ps, base.fresh_ct(case, old_ps, old_sk, 2))
    _, load_end = start_load_at(case, slot, new_ps)
    case.line("watch", "load_end", "%x" % load_end)
    drop = case.job(0, "moddrop", slot, 0xE01, a=a_addr,
                    result=case.put_result(1, n), status="limbs")
    case.expect_zero_header(drop)
    drop.events = [("load_end", "watch", load_end)]
    adds = [base.run_linear(case, new_ps, new_sk, "add", 1, ring=k % 2,
                            slot=slot, tag=0xE02 + k)[0] for k in range(10)]
    case.doorbell(0)
    case.doorbell(1)
    poll_loaded(case, 1 << slot, 1 << slot, 20_000)
    finish_all(case, [drop] + adds)


def case_start_sweep(case):
    n = 4096
    ps = base.new_params(case, n, limbs=1)
    sk = base.start(case, ps)

    # The slot is reloaded with its own image, so a command checked on
    # either side of the start write must give the same exact result
    for k, delay in enumerate(range(180, 242, 2)):
        job, _ = base.run_linear(case, ps, sk, "add", 1, tag=0xF00 + k)
        case.doorbell(0)
        case.cycles(delay)
        start_load_at(case, 0, ps)
        case.finish(job)
        poll_loaded(case, 1, 1, 100_000)


# ----------------------------------------------------------------------------
# Software reset and ring registers under traffic
# ----------------------------------------------------------------------------
def case_soft_reset_queue(case):
    n = 1 << case.cfg["logn_max"]
    ps = base.new_params(case, n)
    sk = base.start(case, ps, rings=(0, 1))

    # Two running jobs and an accepted one waiting for an index
    jobs = [base.run_linear(case, ps, sk, op, limbs, ring=0, tag=0xC00 + k)[0]
            for k, (op, limbs) in enumerate((("add", ps.L), ("sub", ps.L),
                                             ("add", 1)))]
    case.doorbell(0)
    case.poll(base.REG_STATUS, STATUS_JOBS, STATUS_JOBS, 50_000)
    case.poll(ring_reg(0, "HEAD"), 3, 0xFFFF, 50_000)
    case.cycles(200)

    # Rejected commands whose completion writes are slow to answer
    case.line("write_latency", 3000, 3000)
    rejects = [rejected(case, 1, "slot", 0xC10 + k) for k in range(3)]
    case.doorbell(1)
    case.poll(ring_reg(1, "HEAD"), 3, 0xFFFF, 50_000)
    case.cycles(200)

    # Register writes and a load start while the reset drains
    case.write(base.REG_CTRL, base.CTRL_SOFT_RESET)
    case.read(base.REG_STATUS, STATUS_SRST, STATUS_SRST)
    case.write(REG_WATCHDOG, 0x1234)
    case.write(ring_reg(2, "INT_ENABLE"), 1)
    case.write(ring_reg(2, "BASE_LO"), 0x0055_0000)
    case.write(REG_SLOT_INDEX, 5)
    case.write(REG_SLOT_ADDR_LO, 0x0077_0000)
    case.write(REG_SLOT_CTRL, 1)
    case.read(base.REG_STATUS, STATUS_SRST, STATUS_SRST)
    case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, SOFT_RESET_TIMEOUT)
    case.read(base.REG_STATUS, 0)
    case.read(REG_WATCHDOG, WATCHDOG_RESET)
    case.read(ring_reg(2, "INT_ENABLE"), 0)
    case.read(ring_reg(2, "BASE_LO"), 0)
    case.read(REG_SLOT_INDEX, 0)
    case.read(REG_SLOT_ADDR_LO, 0)
    case.read(REG_SLOT_STATUS, 0, SLOT_MASK)
    case.read(ring_reg(0, "HEAD"), 0)
    case.read(ring_reg(1, "HEAD"), 0)

    # Verdicts that were in have their completions, the jobs none
    for job in rejects:
        job.timeout = 1000
        expect_cpl_line(case, job)
    memory = Memory()
    for job in jobs:
        memory.put(job.cpl, np.zeros(2, dtype=np.uint64))
        memory.put(job.result, np.zeros(8, dtype=np.uint64))
    name = "expect_%s_killed.hex" % case.name
    case.expects[name] = memory
    case.line("expect_mem", name)

    # The engine runs again once set up
    case.line("write_latency", 200, 200)
    case.setup_rings((2,))
    case.load_slot(0, ps)
    case.enable()
    job, _ = base.run_linear(case, ps, sk, "add", 1, ring=2, tag=0xC20)
    case.doorbell(2)
    case.finish(job)


def case_ring_rebase(case):
    n = 4096
    ps = base.new_params(case, n, limbs=min(2, case.cfg["lmax"]))
    sk = base.start(case, ps, rings=(0, 1, 2))
    limbs = ps.L

    kept = [base.run_linear(case, ps, sk, ("add", "sub")[k % 2], 1 + k % limbs,
                            ring=0, tag=0xD00 + k)[0] for k in range(4)]
    for ring in (1, 2):
        for k in range(6):
            base.run_linear(case, ps, sk, ("add", "ptadd")[k % 2], 1,
                            ring=ring, tag=0xD10 + 0x10 * ring + k)
    for ring in (0, 1, 2):
        case.doorbell(ring)
    case.cycles(3000)

    # Ring 1 moves to empty memory and ring 2 shrinks while both hold
    # pending commands. Where those go is undefined, so only ring 0 and
    # the end of all traffic are checked.
    new_base = base.RING_MEM + base.RING_STRIDE * 1 + REBASE_OFFSET
    new_cq = base.CQ_MEM + base.CQ_SET_STRIDE * 2 + base.CQ_STRIDE * 1
    case.write(ring_reg(1, "BASE_LO"), new_base & 0xFFFFFFFF)
    case.write(ring_reg(1, "CQ_LO"), new_cq & 0xFFFFFFFF)
    case.write(ring_reg(2, "SIZE_LOG2"), 2)
    for job in kept:
        job.timeout *= 8
        case.finish(job)
    case.poll(base.REG_STATUS, 0, STATUS_JOBS, 2_000_000)

    more = [base.run_linear(case, ps, sk, "add", limbs, ring=0,
                            tag=0xD08 + k)[0] for k in range(2)]
    case.doorbell(0)
    for job in more:
        case.finish(job)


def case_write_read_same_cycle(case):
    n = 4096
    ps = base.new_params(case, n, limbs=1)
    sk = base.start(case, ps, rings=(0,))
    for k in range(2):
        base.run_linear(case, ps, sk, "add", 1, tag=0x1200 + k)
    case.doorbell(0)
    case.cycles(1500)

    # The write and the read of one register meet in the first cycle after
    # each reset, each reset with jobs in flight, and the read returns the
    # written value
    ring_base = base.RING_MEM + base.RING_STRIDE * 2
    case.line("soft_reset_then_write", 200_000,
              "%x" % ring_reg(2, "BASE_LO"), "%x" % (ring_base & 0xFFFFFFFF),
              "%x" % ring_reg(2, "BASE_LO"), "%x" % (ring_base & 0xFFFFFFFF),
              "ffffffff")
    case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, 1000)
    case.read(ring_reg(2, "BASE_LO"), ring_base & 0xFFFFFFFF)

    case.cq_set = 1
    case.setup_rings((2,))
    case.load_slot(0, ps)
    case.enable()
    for k in range(2):
        base.run_linear(case, ps, sk, "add", 1, ring=2, tag=0x1202 + k)
    case.doorbell(2)
    case.cycles(1500)
    case.line("reset_then_write", 10, "%x" % REG_WATCHDOG, "1234567",
              "%x" % REG_WATCHDOG, "1234567", "ffffffff")
    case.read(REG_WATCHDOG, 0x1234567)

    case.cq_set = 2
    case.setup_rings((3,))
    case.load_slot(0, ps)
    case.enable()
    job, _ = base.run_linear(case, ps, sk, "add", 1, ring=3, tag=0x1210)
    case.doorbell(3)
    case.finish(job)


def sweep_ring(case, index):
    """Ring 0 at its own base and completion queue for sweep step index."""
    ring_base = base.RING_MEM + SWEEP_RING_STRIDE * index
    cq = base.CQ_MEM + base.CQ_SET_STRIDE + SWEEP_CQ_STRIDE * index
    size = 1 << SWEEP_SIZE_LOG2
    case.mem.put(cq, np.zeros(2 * size, dtype=np.uint64))
    case.write(ring_reg(0, "BASE_LO"), ring_base & 0xFFFFFFFF)
    case.write(ring_reg(0, "BASE_HI"), ring_base >> 32)
    case.write(ring_reg(0, "SIZE_LOG2"), SWEEP_SIZE_LOG2)
    case.write(ring_reg(0, "CQ_LO"), cq & 0xFFFFFFFF)
    case.write(ring_reg(0, "CQ_HI"), cq >> 32)
    case.rings[0] = {"base": ring_base, "cq": cq, "size": size, "count": 0,
                     "posted": 0, "commands": []}
    return ring_base


def case_soft_reset_verdict(case):
    """Software resets swept across the check of a rejected rotation.

    Each step posts a ROTATE with g = 4 on the loaded slot, rejected with
    GALOIS at its check, and an add behind it, then requests a software
    reset at a cycle placed against the doorbell or against the last beat
    of the rotation. The add never gets a completion. The rotation's
    entry is judged by the bench from the request and beat cycles.
    """
    n = 4096
    limbs = min(2, case.cfg["lmax"])
    ps = base.new_params(case, n, limbs=limbs)
    case.line("latency", 200, 200)
    sk = fhe.SecretKey(ps, case.rng)
    g = 2 * n - 1
    glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    rotate_a, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, limbs))
    add_a, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, 1))
    add_b, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, 1))

    # Early steps from the doorbell, the rest from the rotation's last beat
    steps = [("doorbell", delay) for delay in (0, 120, 180)]
    steps += [("doorbell", delay) for delay in range(196, 222, 2)]
    steps += [("beat", delay) for delay in list(range(0, 12)) + [20, 40, 80]]
    for index, (anchor, delay) in enumerate(steps):
        ring_base = sweep_ring(case, index)
        case.load_slot(0, ps)
        case.enable()
        tag = 0x1500 + 2 * index
        rotation = case.job(0, "rotate", 0, tag, a=rotate_a, key=key_addr,
                            result=case.put_result(limbs, n), galois=4,
                            status="galois")
        add = case.job(0, "add", 0, tag + 1, a=add_a, b=add_b,
                       result=case.put_result(1, n))
        beat = "verdict_beat_%d" % index
        case.line("watch", beat, "%x" % (ring_base + 56))
        case.doorbell(0)
        if anchor == "beat":
            case.line("wait_watch", beat, 5000)
        if delay:
            case.cycles(delay)
        next_base = base.RING_MEM + SWEEP_RING_STRIDE * (index + 1)
        case.line("soft_reset_then_write", SOFT_RESET_TIMEOUT,
                  "%x" % ring_reg(0, "BASE_LO"), "%x" % next_base)
        case.line("srst_cpl", beat, "%x" % rotation.cpl, "%x" % tag,
                  "%x" % ST["galois"], 0, VERDICT_BEFORE, VERDICT_AFTER)
        case.line("expect_soft_clears", index + 1)

        # Neither command writes its result, and the add has no entry
        memory = Memory()
        memory.put(add.cpl, np.zeros(2, dtype=np.uint64))
        for job in (rotation, add):
            memory.put(job.result, np.zeros(8, dtype=np.uint64))
        name = "expect_%s_step%d.hex" % (case.name, index)
        case.expects[name] = memory
        case.line("expect_mem", name)
    case.line("srst_cpl_count", 3, 5, 3)

    # A rotation and an add on fresh set-up are exact
    sweep_ring(case, len(steps))
    case.load_slot(0, ps)
    case.enable()
    rotation, _ = corners.rotate_job(case, ps,
                                     base.fresh_ct(case, ps, sk, limbs), g,
                                     glk, key_addr, 0x15F0)
    add, _ = base.run_linear(case, ps, sk, "add", limbs, tag=0x15F1)
    case.doorbell(0)
    case.finish(rotation)
    case.finish(add)


def ctmul_operands(case, ps, sk, limbs):
    a_addr, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, limbs))
    b_addr, _ = case.put_ct(ps, base.fresh_ct(case, ps, sk, limbs))
    return a_addr, b_addr


def case_watchdog_write(case):
    """WATCHDOG lowered while a CTMUL computes and raised during a rotation.

    The key streams during compute, so its middle word arrives at least
    half the key's beats after the first compute micro-op. A limit of
    1,000 written then is below the elapsed count and the job must end
    with WATCHDOG. In the second run the limit starts at the key's beat
    count, which the key stream alone exceeds. It is raised to its reset
    value once every operand beat is in, so compute has started, and
    before that many cycles have passed since the header of A, ahead of
    which compute cannot start.
    """
    n = 4096
    limbs = 2
    ps = base.new_params(case, n, limbs=limbs, t=257)
    sk = base.start(case, ps)
    rlk = fhe.relin_key(ps, sk, limbs, case.rng)
    key_addr, key_len = case.put_key(ps, rlk)
    timeout = case.timeout_for(6 * limbs * n, 2_000_000)

    # Lowered below the elapsed count at the key's middle word
    a_addr, b_addr = ctmul_operands(case, ps, sk, limbs)
    lowered = case.job(0, "ctmul", 0, 0x1601, a=a_addr, b=b_addr,
                       key=key_addr, result=case.put_result(limbs, n),
                       status="watchdog", timeout=20_000)
    case.expect_zero_header(lowered)
    middle = key_addr + 64 + (key_len - 64) // 2
    case.line("watch", "watchdog_key_middle", "%x" % middle)
    case.doorbell(0)
    case.line("wait_watch", "watchdog_key_middle", timeout)
    case.write(REG_WATCHDOG, WATCHDOG_LOW)
    case.finish(lowered)
    case.cycles(case.max_latency + 200)
    case.read(err_register("watchdog"), 1)

    # Raised before the small limit can expire. A rotation reads one
    # operand against a key of three times its beats, which leaves room
    # between the end of ingest and the key's beat count on both builds.
    g = 2 * n - 1
    glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
    glk_addr, glk_len = case.put_key(ps, glk)
    glk_beats = (glk_len - 64) // (8 * case.words_per_beat)
    a_ct = base.fresh_ct(case, ps, sk, limbs)
    a_addr, a_len = case.put_ct(ps, a_ct)
    raised, _ = corners.rotate_job(case, ps, a_ct, g, glk, glk_addr, 0x1602,
                                   a_addr=a_addr)
    case.line("watch", "watchdog_a_header", "%x" % (a_addr + 56))
    case.line("watch_span", "watchdog_a_body", "%x" % (a_addr + 64),
              "%x" % (a_addr + a_len))
    case.write(REG_WATCHDOG, glk_beats)
    case.doorbell(0)
    case.line("wait_span", "watchdog_a_body", timeout)
    case.line("within", "watchdog_a_header", glk_beats - WATCHDOG_MARGIN)
    case.write(REG_WATCHDOG, WATCHDOG_RESET)
    case.finish(raised)

    # The reset limit applies to the next job
    case.read(REG_WATCHDOG, WATCHDOG_RESET)
    job, _ = base.run_linear(case, ps, sk, "add", limbs, tag=0x1603)
    case.doorbell(0)
    case.finish(job)


# ----------------------------------------------------------------------------
# Registry
# ----------------------------------------------------------------------------
GENERATORS = {
    "meet_fetch_order": case_fetch_order,
    "meet_doorbell_sweep": case_doorbell_sweep,
    "meet_enable_clear": case_enable_clear,
    "meet_overlap_partial": case_overlap_partial,
    "meet_result_in_operands": case_overlap_result_operands,
    "meet_reject_overlap_barrier": case_reject_overlap_barrier,
    "meet_reload_queued": case_reload_queued,
    "meet_load_other_slot": case_load_other_slot,
    "meet_load_during_load": case_load_during_load,
    "meet_reload_limbs": case_reload_limbs,
    "meet_body_stream_order": case_body_stream_order,
    "meet_shared_objects": case_shared_objects,
    "meet_two_accepted": case_two_accepted,
    "meet_start_sweep": case_start_sweep,
    "meet_soft_reset_queue": case_soft_reset_queue,
    "meet_ring_rebase": case_ring_rebase,
    "meet_write_read_same_cycle": case_write_read_same_cycle,
    "meet_soft_reset_verdict": case_soft_reset_verdict,
    "meet_watchdog_write": case_watchdog_write,
}


def names(build):
    return list(GENERATORS)
