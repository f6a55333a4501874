# ============================================================================
# stream.py : ring wrap, long streams and rejected-command cases
# ============================================================================
import os

import numpy as np

from . import defs, fhe, images, params
from .cases import (Case, D, Job, LOAD, OPCODE, REG_STATUS, SLOT_BUSY,
                    SLOT_RESULT_LOW, ST, bound_events, fresh_ct,
                    malformed_job, message, result_end, ring_reg,
                    run_linear, watch_events, wb_watch)
from .images import Memory

# ----------------------------------------------------------------------------
# Layout and settings
# ----------------------------------------------------------------------------
WRAP_RING_MEM = 0x4000_0000
WRAP_RING_STRIDE = 0x20_0000              # room for 32,768 commands
WRAP_CQ_MEM = 0x4100_0000
WRAP_CQ_STRIDE = 0x8_0000                 # room for 32,768 completions
WINDOW_MEM = 0x1000_0000
WINDOW_BYTES = 0x100_0000
WINDOWS = 4
PERM_LIMIT = WINDOW_MEM

STREAM_T = 257
STREAM_N = 4096
STREAM_L = 2
STREAM_RING_LOG2 = 6
STEP_JOBS = 16
STREAM_WAIT = 4_000_000
ECC_BANK = 5
ECC_BITS = (3, 17)
ECC_DELAY = 2500

SIZE_LOG2_MAX = 15
FILLER_CHUNK = 256


# ----------------------------------------------------------------------------
# Case with wrapping rings and memory loads between jobs
# ----------------------------------------------------------------------------
class WrapCase(Case):
    """Rings may wrap, and memory written after the start goes to load files."""

    def __init__(self, name, build, seed):
        super().__init__(name, build, seed)
        self.initial = self.mem
        self.loads = {}

    def wrap_rings(self, rings, size_log2, irq=False):
        for ring in rings:
            base = WRAP_RING_MEM + WRAP_RING_STRIDE * ring
            cq = WRAP_CQ_MEM + WRAP_CQ_STRIDE * ring
            size = 1 << size_log2
            self.mem.put(cq, np.zeros(2 * size, dtype=np.uint64))
            self.write(ring_reg(ring, "BASE_LO"), base & 0xFFFFFFFF)
            self.write(ring_reg(ring, "BASE_HI"), base >> 32)
            self.write(ring_reg(ring, "SIZE_LOG2"), size_log2)
            self.write(ring_reg(ring, "CQ_LO"), cq & 0xFFFFFFFF)
            self.write(ring_reg(ring, "CQ_HI"), cq >> 32)
            self.write(ring_reg(ring, "INT_ENABLE"), 1 if irq else 0)
            self.rings[ring] = {"base": base, "cq": cq, "size": size,
                                "count": 0, "posted": 0, "commands": []}

    # The host reads completion k before it writes command k + size
    def submit(self, ring, words):
        state = self.rings[ring]
        index = state["count"]
        entry = index % state["size"]
        if words is not None:
            self.mem.put(state["base"] + 64 * entry, words)
        self.last_words = words
        state["count"] += 1
        return index, state["cq"] + 16 * entry

    def job(self, ring, *args, **kw):
        job = super().job(ring, *args, **kw)
        job.phase = 1 - (job.index // self.rings[ring]["size"]) % 2
        return job

    def open_load(self):
        self.mem = Memory()

    def close_load(self, label):
        name = "load_%s.hex" % label
        self.loads[name] = self.mem
        self.mem = self.initial
        self.line("load", name)

    def write_folder(self, out):
        assert self.mem is self.initial
        super().write_folder(out)
        comment = "%s build=%s seed=%d" % (self.name, self.build, self.seed)
        for name, memory in self.loads.items():
            memory.write(os.path.join(out, name), comment)


def expect_cpl_line(case, job):
    case.line("wait_cpl", "%x" % job.cpl, job.phase, "%d" % job.timeout)
    case.line("expect_cpl", "%x" % job.cpl, "%x" % job.tag,
              "%x" % ST[job.status], "%x" % job.noise)


def finish_all(case, jobs):
    for job in jobs:
        case.finish(job)
        bound_events(case, job)


def command_event(case, job, label):
    state = case.rings[job.ring]
    end = state["base"] + 64 * (job.index % state["size"]) + 56
    job.events = [("%s_%d_%d" % (label, job.ring, job.index), "watch", end)]


def rejected(case, ring, kind, tag):
    """A command rejected at dispatch, with its fetch beat as the event."""
    if kind == "slot":
        job = case.job(ring, "add", 7, tag, status="slot")
    elif kind == "opcode":
        job = case.job(ring, "add", 0, tag, opcode=0x0F, status="malformed")
    elif kind == "reserved":
        job = case.job(ring, "add", 0, tag, reserved={6: 1},
                       status="malformed")
    else:
        raise ValueError(kind)
    command_event(case, job, kind)
    return job


# ----------------------------------------------------------------------------
# Ring wrap
# ----------------------------------------------------------------------------
WRAP_KINDS = ("cmd_opcode", "slot", "range", "crc", "galois_even", "noise",
              "cmd_reserved", "param_psid", "limbs_high", "bus_read_slverr",
              "cmd_align", "range_last")


def sized_one_ring_idle(case, ring):
    """SIZE_LOG2 = 0 keeps a ring idle whatever TAIL is written."""
    base = WRAP_RING_MEM + WRAP_RING_STRIDE * ring
    cq = WRAP_CQ_MEM + WRAP_CQ_STRIDE * ring
    case.mem.put(base, images.command(OPCODE["add"], 7, 0x99))
    case.mem.put(cq, np.zeros(2, dtype=np.uint64))
    case.write(ring_reg(ring, "BASE_LO"), base & 0xFFFFFFFF)
    case.write(ring_reg(ring, "BASE_HI"), base >> 32)
    case.write(ring_reg(ring, "CQ_LO"), cq & 0xFFFFFFFF)
    case.write(ring_reg(ring, "CQ_HI"), cq >> 32)
    case.write(ring_reg(ring, "TAIL"), 1)
    case.cycles(2000)
    case.read(ring_reg(ring, "TAIL"), 0, 0xFFFF)
    case.read(ring_reg(ring, "HEAD"), 0, 0xFFFF)
    memory = Memory()
    memory.put(cq, np.zeros(2, dtype=np.uint64))
    name = "expect_%s_idle_%d.hex" % (case.name, ring)
    case.expects[name] = memory
    case.line("expect_mem", name)


def case_ring_wrap_min(case):
    n = 4096
    ps = wrap_params(case, n)
    case.line("latency", 200, 200)
    case.line("reorder", 1)
    case.load_slot(0, ps)
    case.enable()
    sized_one_ring_idle(case, 3)
    case.wrap_rings(range(4), 1)
    sk = fhe.SecretKey(ps, case.rng)

    # Four passes over two entries, malformed on entry 0 after the first.
    # Each step ends with its completions read, so the next may rewrite.
    limbs = min(2, case.cfg["lmax"])
    kinds = iter(WRAP_KINDS)
    for k in range(8):
        if k >= 2:
            case.open_load()
        step = []
        windows = []
        for ring in range(4):
            tag = (ring << 8) | k
            if k % 2 == 0 and k > 0:
                job, win = malformed_job(case, ps, sk, next(kinds), ring=ring,
                                         tag=tag, limbs=limbs)
                windows += win
            else:
                op = ("add", "sub", "ptadd", "add")[(ring + k) % 4]
                job, _ = run_linear(case, ps, sk, op, 1 + (ring + k) % limbs,
                                    ring=ring, tag=tag)
            step.append(job)
        if k >= 2:
            case.close_load("pass%d_entry%d" % (k // 2, k % 2))
        for lo, hi, kind_name, direction in windows:
            case.line("error_window", "%x" % lo, "%x" % hi, kind_name,
                      direction)
        for job in step:
            watch_events(case, job)
        for ring in range(4):
            case.write(ring_reg(ring, "TAIL"), (k + 1) % 2)
        finish_all(case, step)


def wrap_params(case, n):
    return params.ParamSet(n, min(2, case.cfg["lmax"]), 65537,
                           psid=1 + case.seed % 200, seed=case.seed)


def case_ring_wrap_max(case):
    """Every ring at 32,768 entries, wrapped twice, mostly rejected commands."""
    n = 4096
    ps = wrap_params(case, n)
    size = 1 << SIZE_LOG2_MAX
    total = 2 * size + FILLER_CHUNK
    case.line("max_cycles", 200_000_000)
    case.line("latency", 4, 16)
    case.line("reorder", 1)
    case.wrap_rings(range(4), SIZE_LOG2_MAX)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)

    # Valid jobs around each wrap, a malformed job on each wrap entry
    valid_at = {size - 2, size - 1, size + 1, 2 * size - 1, 2 * size + 1}
    malformed_at = {size: "range", 2 * size: "cmd_opcode"}
    chunks = total // FILLER_CHUNK
    pending = []
    for chunk in range(chunks):
        first = chunk * FILLER_CHUNK
        reused = first >= size
        if reused:
            case.open_load()
        jobs = []
        for ring in range(4):
            for k in range(first, first + FILLER_CHUNK):
                tag = k & 0xFFFF
                if k in valid_at:
                    job, _ = run_linear(case, ps, sk, ("add", "sub")[k % 2], 1,
                                        ring=ring, tag=tag)
                elif k in malformed_at:
                    job, _ = malformed_job(case, ps, sk, malformed_at[k],
                                           ring=ring, tag=tag, limbs=1)
                else:
                    kind = ("slot", "opcode")[(k + ring) % 2]
                    job = rejected(case, ring, kind, tag)
                    job.events = []
                job.timeout = 2_000_000
                jobs.append(job)
        if reused:
            case.close_load("chunk%d" % chunk)
        for job in jobs:
            watch_events(case, job)
        for ring in range(4):
            case.write(ring_reg(ring, "TAIL"),
                       case.rings[ring]["count"] % size)
        finish_fast(case, pending)
        pending = jobs
    finish_fast(case, pending)


def finish_fast(case, jobs):
    for job in jobs:
        if job.expect or getattr(job, "events", None):
            case.finish(job)
            bound_events(case, job)
        else:
            expect_cpl_line(case, job)


# ----------------------------------------------------------------------------
# Long stream: every operation and every class, memory reused by windows
# ----------------------------------------------------------------------------
VALID_SHARE = {"add": 360, "sub": 310, "ptadd": 290, "ptmul": 150,
               "moddrop": 150, "rotate": 75, "ctmul": 65}
CLASS_KINDS = {
    "range": ("range", "range_last", "range_pt", "range_key"),
    "param": ("param_psid", "param_logn", "param_level", "param_limbs_mix",
              "param_type"),
    "slot": ("slot",),
    "crc": ("crc", "crc_key"),
    "bus": ("bus_read_slverr", "bus_read_decerr_last", "bus_write_slverr",
            "bus_write_decerr_last"),
    "limbs": ("limbs_zero", "limbs_high", "limbs_pt", "limbs_moddrop"),
    "galois": ("galois_even", "galois_range", "galois_key"),
    "noise": ("noise", "noise_edge"),
    "malformed": ("cmd_opcode", "cmd_reserved", "cmd_word5", "cmd_align",
                  "cmd_high", "cmd_unused_key", "cmd_galois",
                  "cmd_key_overlap", "cmd_key_overlap_hdr"),
}


def stream_plan(case, total):
    """Job kinds in posting order: 30% malformed, the rest by fixed shares."""
    malformed = total * 3 // 10
    valid = total - malformed
    scale = valid / sum(VALID_SHARE.values())
    plan = []
    for op, share in VALID_SHARE.items():
        plan += [("valid", op)] * max(1, round(share * scale))
    while len(plan) > valid:
        plan.remove(("valid", "add"))
    while len(plan) < valid:
        plan.append(("valid", "add"))
    ecc = max(2, malformed // 50)
    plan += [("ecc", "ecc")] * ecc
    classes = list(CLASS_KINDS)
    for k in range(malformed - ecc):
        kinds = CLASS_KINDS[classes[k % len(classes)]]
        plan.append(("malformed", kinds[(k // len(classes)) % len(kinds)]))
    order = case.rng.permutation(len(plan))
    return [plan[k] for k in order]


class Pool:
    """Operands shared by the valid jobs, loaded once at the start."""

    def __init__(self, case, ps, sk):
        self.cts = {}
        for limbs in (1, 2):
            self.cts[limbs] = []
            for _ in range(6):
                ct = fresh_ct(case, ps, sk, limbs)
                address, _ = case.put_ct(ps, ct)
                self.cts[limbs].append((ct, address))
        self.pts = []
        for _ in range(4):
            pt = fhe.Plaintext(message(case, ps))
            address, _ = case.put_pt(ps, pt)
            self.pts.append((pt, address))
        rlk = fhe.relin_key(ps, sk, 2, case.rng)
        self.rlk = (rlk, case.put_key(ps, rlk)[0])

    def pick(self, case, items, count=1):
        chosen = case.rng.choice(len(items), count, replace=False)
        return [items[k] for k in chosen]


def valid_job(case, ps, sk, pool, op, ring, tag):
    limbs = 2 if op in ("ptmul", "moddrop", "ctmul") else int(
        case.rng.integers(1, 3))
    (a_ct, a_addr), = pool.pick(case, pool.cts[limbs])
    b_addr = key_addr = galois = 0
    if op in ("add", "sub", "ctmul"):
        others = [item for item in pool.cts[limbs] if item[1] != a_addr]
        (b_ct, b_addr), = pool.pick(case, others)
        if op == "ctmul":
            rlk, key_addr = pool.rlk
            res = fhe.op_ctmul(ps, a_ct, b_ct, rlk)
        else:
            res = (fhe.op_add if op == "add" else fhe.op_sub)(ps, a_ct, b_ct)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est, b_ct.est)
    elif op in ("ptadd", "ptmul"):
        (pt, b_addr), = pool.pick(case, pool.pts)
        res = (fhe.op_ptadd if op == "ptadd" else fhe.op_ptmul)(ps, a_ct, pt)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    elif op == "moddrop":
        res = fhe.op_moddrop(ps, a_ct)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    elif op == "rotate":
        galois = int(case.rng.integers(0, ps.n)) * 2 + 1
        glk = fhe.galois_key(ps, sk, galois, limbs, case.rng)
        key_addr, _ = case.put_key(ps, glk)
        res = fhe.op_rotate(ps, a_ct, galois, glk)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    else:
        raise ValueError(op)
    res.est = est
    r_addr = case.put_result(res.limbs, ps.n)
    job = case.job(ring, op, 0, tag, a=a_addr, b=b_addr, key=key_addr,
                   result=r_addr, galois=galois,
                   status="ok" if ok else "noise", est=est,
                   timeout=STREAM_WAIT)
    if ok:
        case.expect_result(job, ps, res)
    return job


def case_long_stream(case, total):
    ps = params.ParamSet(STREAM_N, STREAM_L, STREAM_T,
                         psid=1 + case.seed % 200, seed=case.seed)
    case.line("max_cycles", 400_000 * total)
    case.line("latency", 200, 300)
    case.line("reorder", 1)
    case.line("backpressure", 10)
    case.wrap_rings(range(4), STREAM_RING_LOG2)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    pool = Pool(case, ps, sk)
    perm_next = case.next_obj

    # Steps of up to STEP_JOBS jobs, an ECC job alone in its own step
    plan = stream_plan(case, total)
    steps = []
    current = []
    for k, item in enumerate(plan):
        if item[0] == "ecc":
            if current:
                steps.append(current)
            steps.append([(k, item)])
            current = []
            continue
        current.append((k, item))
        if len(current) == STEP_JOBS:
            steps.append(current)
            current = []
    if current:
        steps.append(current)

    posted = []
    for number, step in enumerate(steps):
        solo = step[0][1][0] == "ecc"
        if solo:
            while posted:
                finish_all(case, posted.pop(0))
        elif len(posted) == WINDOWS:
            finish_all(case, posted.pop(0))

        # Objects of this step in its window, bus-error objects kept apart
        window = WINDOW_MEM + WINDOW_BYTES * (number % WINDOWS)
        window_next = window
        case.open_load()
        jobs = []
        windows = []
        for k, (kind, name) in step:
            ring = k % 4
            tag = k & 0xFFFF
            keep = name.startswith("bus_")
            case.next_obj = perm_next if keep else window_next
            if kind == "valid":
                job = valid_job(case, ps, sk, pool, name, ring, tag)
            else:
                limbs = 2 if kind == "ecc" else int(case.rng.integers(1, 3))
                job, win = malformed_job(case, ps, sk, name, ring=ring,
                                         tag=tag, limbs=limbs)
                job.timeout = STREAM_WAIT
                windows += win
                if kind == "ecc":
                    # The add reads rows while the bodies still arrive, so
                    # the abort can cut the last body beats off. The first
                    # beat of A comes before the flip and bounds it instead.
                    label, command, a_end = job.events[0]
                    first = a_end + 8 - 8 * 2 * limbs * ps.n
                    job.events = [(label, command, first)]
            if keep:
                perm_next = case.next_obj
                assert perm_next < PERM_LIMIT
            else:
                window_next = case.next_obj
                assert window_next <= window + WINDOW_BYTES
            jobs.append(job)
        case.close_load("step%d" % number)
        for lo, hi, kind_name, direction in windows:
            case.line("error_window", "%x" % lo, "%x" % hi, kind_name,
                      direction)
        for job in jobs:
            watch_events(case, job)
        for ring in sorted({job.ring for job in jobs}):
            state = case.rings[ring]
            case.write(ring_reg(ring, "TAIL"), state["count"] % state["size"])
        if solo:
            # Every word of one bank, so the job's rows are hit wherever its
            # region lies. Rows it writes later get fresh check bits.
            case.cycles(ECC_DELAY)
            for bit in ECC_BITS:
                case.line("ecc_flip_span", ECC_BANK, 0, case.cfg["spad_depth"],
                          bit)
            finish_all(case, jobs)
        else:
            posted.append(jobs)
    while posted:
        finish_all(case, posted.pop(0))


# ----------------------------------------------------------------------------
# Rejected commands next to other work
# ----------------------------------------------------------------------------
def long_pair(case, ps, sk, ring):
    """Two jobs at the build's largest N and L, so both in-flight indices fill."""
    first, _ = run_linear(case, ps, sk, "add", ps.L, ring=ring, tag=0xA1)
    second, _ = run_linear(case, ps, sk, "sub", ps.L, ring=ring, tag=0xA2)
    return [first, second]


def both_busy(case):
    both = (1 << D["BXM_STATUS_JOB0"]) | (1 << D["BXM_STATUS_JOB1"])
    case.poll(REG_STATUS, both, both, 50_000)


def case_reject_behind_wait(case):
    n = 1 << case.cfg["logn_max"]
    ps = params.ParamSet(n, case.cfg["lmax"], 65537,
                         psid=1 + case.seed % 200, seed=case.seed)
    case.line("latency", 200, 200)
    case.wrap_rings((0, 1), 6)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    busy = long_pair(case, ps, sk, 1)

    # A valid job that must wait for an index, then rejected ones behind it
    waiting, _ = run_linear(case, ps, sk, "add", 1, ring=0, tag=0xB1)
    behind = [rejected(case, 0, kind, 0xB2 + k)
              for k, kind in enumerate(("opcode", "slot", "reserved"))]
    after, _ = run_linear(case, ps, sk, "ptadd", 1, ring=0, tag=0xB5)

    # The waiting add gets an in-flight index only when the first job of the
    # long pair ends, so its wait also covers that job. The add's own figure
    # alone is too short on the large build, where the pair runs longest.
    waiting.timeout += busy[0].timeout

    # Fetched only once the first waiting command has an index
    last = rejected(case, 0, "opcode", 0xB6)
    for job in behind + [last]:
        watch_events(case, job)
    case.doorbell(1)
    both_busy(case)
    case.doorbell(0)
    finish_all(case, behind)
    finish_all(case, [waiting, after, last] + busy)
    case.line("cpl_order", *["%x" % job.cpl for job in behind])


def case_reject_two_rings(case):
    n = 1 << case.cfg["logn_max"]
    ps = params.ParamSet(n, case.cfg["lmax"], 65537,
                         psid=1 + case.seed % 200, seed=case.seed)
    case.line("latency", 200, 200)
    case.wrap_rings(range(4), 2)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)

    # Round one with both indices held by jobs of ring 3, round two idle
    busy = long_pair(case, ps, sk, 3)
    case.doorbell(3)
    both_busy(case)
    for round_number, kinds in enumerate((("slot", "opcode", "reserved"),
                                          ("opcode", "reserved", "slot"))):
        pair = [rejected(case, ring, kinds[ring], 0xC0 + 4 * round_number + ring)
                for ring in range(3)]
        for job in pair:
            watch_events(case, job)
        for ring in range(3):
            case.doorbell(ring)
        finish_all(case, pair)
        case.line("cpl_order", *["%x" % job.cpl for job in pair])
        if round_number == 0:
            finish_all(case, busy)

    # Each ring goes on with a valid job at its next index
    tail = [run_linear(case, ps, sk, "add", 1, ring=ring, tag=0xD0 + ring)[0]
            for ring in range(3)]
    for ring in range(3):
        case.doorbell(ring)
    finish_all(case, tail)


def case_reject_near_completion(case):
    n = 4096
    ps = params.ParamSet(n, min(2, case.cfg["lmax"]), 65537,
                         psid=1 + case.seed % 200, seed=case.seed)

    # Fetches are one at a time, so a short latency keeps the rejected
    # completions as dense as the doorbells
    case.line("latency", 4, 16)
    case.line("reorder", 1)
    case.wrap_rings(range(4), 10)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)

    # Jobs on rings 0, 2 and 3 and a train of rejected commands on ring 1
    # that spans their completions, one doorbell per command
    limbs = min(2, case.cfg["lmax"])
    jobs = [run_linear(case, ps, sk, op, limbs, ring=ring, tag=0xE0 + ring)[0]
            for ring, op in ((0, "add"), (2, "sub"), (3, "ptadd"))]
    # The jobs take longer on 16 lanes, so the train is longer there
    length = 700 if case.cfg["lanes"] == 64 else 800
    train = [rejected(case, 1, ("slot", "opcode")[k % 2], 0x1000 + k)
             for k in range(length)]
    for job in jobs:
        case.doorbell(job.ring)
    for posted, other in enumerate(train):
        case.write(ring_reg(1, "TAIL"), posted + 1)
        case.cycles(24)
    for job in jobs:
        case.finish(job)
    for other in train:
        expect_cpl_line(case, other)
    for job in jobs:
        case.line("cpl_near", "%x" % job.cpl, 48,
                  *["%x" % other.cpl for other in train])

    # Rejected commands of one ring complete in fetch order
    for first in range(0, len(train), 50):
        chain = train[max(first - 1, 0):first + 50]
        case.line("cpl_order", *["%x" % other.cpl for other in chain])


def case_reject_beside_job(case):
    """One rejected command next to one job, at short random latency."""
    n = 4096
    ps = params.ParamSet(n, min(2, case.cfg["lmax"]), 65537,
                         psid=1 + case.seed % 200, seed=case.seed)
    case.line("latency", 4, 16)
    case.wrap_rings((0, 1), 6)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    job, _ = run_linear(case, ps, sk, "add", min(2, case.cfg["lmax"]),
                        ring=0, tag=0xF0)
    other = rejected(case, 1, "opcode", 0xF1)
    watch_events(case, other)
    case.doorbell(0)
    case.cycles(24)
    case.doorbell(1)
    finish_all(case, [other, job])


# ----------------------------------------------------------------------------
# Review cases on the slot and Galois checks
# ----------------------------------------------------------------------------
def case_slot_and_galois(case):
    n = 4096
    ps = wrap_params(case, n)
    case.line("latency", 200, 200)
    case.wrap_rings((0,), 6)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    limbs = 1

    # Unloaded slot 6 with an even g, with g past 2N, and with a g that
    # is not the key's
    a_addr, _ = case.put_ct(ps, fresh_ct(case, ps, sk, limbs))
    glk = fhe.galois_key(ps, sk, 5, limbs, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    jobs = []
    for k, g in enumerate((4, 2 * n + 1, 7)):
        job = case.job(0, "rotate", 6, 0x60 + k, a=a_addr, key=key_addr,
                       result=case.put_result(limbs, n), galois=g,
                       status="slot")
        case.expect_zero_header(job)
        command_event(case, job, "slot_galois")
        jobs.append(job)

    # The same rotation on a loaded slot reports GALOIS
    control, _ = malformed_job(case, ps, sk, "galois_even", ring=0, tag=0x6F,
                               limbs=limbs)
    jobs.append(control)
    for job in jobs:
        watch_events(case, job)
    case.doorbell(0)
    finish_all(case, jobs)


def case_galois_after_reload(case):
    slot = 2
    n_old = 1 << case.cfg["logn_max"]
    g = 9001
    old_ps = params.ParamSet(n_old, 1, 65537, psid=1 + case.seed % 200,
                             seed=case.seed)
    new_ps = params.ParamSet(4096, 1, 65537, psid=(old_ps.psid + 100) % 256,
                             seed=case.seed + 1)
    case.line("latency", 200, 200)
    case.wrap_rings((0, 1), 6)
    case.load_slot(slot, old_ps)
    case.enable()
    old_sk = fhe.SecretKey(old_ps, case.rng)
    new_sk = fhe.SecretKey(new_ps, case.rng)

    # Rotation by g on the old contents passes the slot check, then runs OK
    a_ct = fresh_ct(case, old_ps, old_sk, 1)
    a_addr, _ = case.put_ct(old_ps, a_ct)
    glk = fhe.galois_key(old_ps, old_sk, g, 1, case.rng)
    key_addr, _ = case.put_key(old_ps, glk)
    res = fhe.op_rotate(old_ps, a_ct, g, glk)
    res.est, ok = fhe.estimate(old_ps, "rotate", 1, a_ct.est)
    assert ok
    old_job = case.job(0, "rotate", slot, 0x71, a=a_addr, key=key_addr,
                       result=case.put_result(1, n_old), galois=g,
                       est=res.est, timeout=3_000_000)
    case.expect_result(old_job, old_ps, res)

    param_addr = case.alloc(64 + 8 * new_ps.image.size)
    case.mem.put(param_addr, images.header(D["BXM_OBJ_PARAM"], new_ps.psid,
                                           new_ps.logn, new_ps.L, 0,
                                           new_ps.image))
    case.mem.put(param_addr + 64, new_ps.image)
    load_end = param_addr + 64 + 8 * (new_ps.image.size - 1)

    # The same g is out of range once the slot holds N = 4,096. The first
    # command waits in its check for the load, so its bound runs from the
    # end of the load, and the next one is fetched after it.
    new_jobs = []
    for k, (gk, status) in enumerate(((g, "galois"), (2 * 4096 + 1, "galois"),
                                      (2 * 4096 - 1, "ok"))):
        b_ct = fresh_ct(case, new_ps, new_sk, 1)
        b_addr, _ = case.put_ct(new_ps, b_ct)
        key = fhe.galois_key(new_ps, new_sk, gk, 1, case.rng)
        k_addr, _ = case.put_key(new_ps, key)
        r_addr = case.put_result(1, 4096)
        est, ok = fhe.estimate(new_ps, "rotate", 1, b_ct.est)
        job = case.job(1, "rotate", slot, 0x72 + k, a=b_addr, key=k_addr,
                       result=r_addr, galois=gk, status=status,
                       est=est if status == "ok" else 0, timeout=3_000_000)
        if status == "ok":
            out = fhe.op_rotate(new_ps, b_ct, gk, key)
            out.est = est
            case.expect_result(job, new_ps, out)
        elif k == 0:
            case.expect_zero_header(job)
            job.events = [("reload_load_end", "watch", load_end)]
        else:
            case.expect_zero_header(job)
            command_event(case, job, "reload")
        new_jobs.append(job)
    case.doorbell(0)
    case.cycles(2000)
    case.write(D["BXM_REG_SLOT_INDEX"], slot)
    case.write(D["BXM_REG_SLOT_ADDR_LO"], param_addr & 0xFFFFFFFF)
    case.write(D["BXM_REG_SLOT_ADDR_HI"], param_addr >> 32)
    case.write(D["BXM_REG_SLOT_CTRL"], 1)
    case.read(D["BXM_REG_SLOT_STATUS"], SLOT_BUSY, SLOT_BUSY)
    for job in new_jobs:
        watch_events(case, job)
    case.doorbell(1)
    case.finish(old_job)
    case.poll(D["BXM_REG_SLOT_STATUS"],
              (LOAD["ok"] << SLOT_RESULT_LOW) | (1 << slot),
              (0xF << SLOT_RESULT_LOW) | SLOT_BUSY | (1 << slot), 3_000_000)
    finish_all(case, new_jobs)


def case_reject_limbs_l1(case):
    """MODDROP and a zero g on a one-limb slot, rejected at the check."""
    n = 4096
    ps = params.ParamSet(n, 1, 65537, psid=1 + case.seed % 200,
                         seed=case.seed)
    case.line("latency", 200, 200)
    case.wrap_rings((0,), 6)
    case.load_slot(1, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    a_addr, _ = case.put_ct(ps, fresh_ct(case, ps, sk, 1))
    glk = fhe.galois_key(ps, sk, 3, 1, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    jobs = []
    drop = case.job(0, "moddrop", 1, 0x81, a=a_addr,
                    result=case.put_result(1, n), status="limbs")
    zero_g = case.job(0, "rotate", 1, 0x82, a=a_addr, key=key_addr,
                      result=case.put_result(1, n), galois=0, status="galois")
    for job in (drop, zero_g):
        case.expect_zero_header(job)
        command_event(case, job, "check")
        jobs.append(job)
    good, _ = run_linear(case, ps, sk, "add", 1, ring=0, slot=1, tag=0x83)
    jobs.append(good)
    for job in jobs:
        watch_events(case, job)
    case.doorbell(0)
    finish_all(case, jobs)


def case_reject_cpl_bus(case):
    """A bus error on a rejected command's completion is its own."""
    n = 1 << case.cfg["logn_max"]
    ps = params.ParamSet(n, case.cfg["lmax"], 65537,
                         psid=1 + case.seed % 200, seed=case.seed)
    case.line("latency", 200, 200)
    case.wrap_rings((0, 1), 3)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    err = [D["BXM_REG_ERR_BASE"] + 4 * ST[name]
           for name in ("slot", "malformed", "bus")]
    for address in err:
        case.write(address, 0)

    # Three rejected commands complete normally first
    early = [rejected(case, 1, "opcode", 0x90 + k) for k in range(3)]
    for job in early:
        watch_events(case, job)
    case.doorbell(1)
    finish_all(case, early)
    case.write(ring_reg(1, "INT_STATUS"), 1)

    # A long job runs while the next completion of ring 1 meets SLVERR.
    # Entry 3 ends a 64-byte line, so entry 4 is clear of the window.
    long_job, _ = run_linear(case, ps, sk, "add", ps.L, ring=0, tag=0x9A)
    lost = rejected(case, 1, "slot", 0x93)
    after = rejected(case, 1, "slot", 0x94)
    case.line("error_window", "%x" % lost.cpl, "%x" % (lost.cpl + 16),
              "slverr", "write")
    case.doorbell(0)
    case.cycles(2000)
    case.write(ring_reg(1, "TAIL"), 4)
    case.poll(err[2], 1, 0xFFFFFFFF, 50_000)
    case.read(ring_reg(1, "INT_STATUS"), 1)
    watch_events(case, after)
    case.write(ring_reg(1, "TAIL"), 5)
    finish_all(case, [after])

    # A counter counts two cycles after the write response, so it may lag
    # the entry that the bench sees in memory
    case.poll(err[0], 1, 0xFFFFFFFF, 1000)
    case.read(err[1], 3)
    case.read(err[2], 1)
    case.line("expect_mem", expect_pending_write(case, long_job))
    case.finish(long_job)
    case.read(err[2], 1)


def expect_pending_write(case, job):
    memory = Memory()
    memory.put(job.cpl, np.zeros(2, dtype=np.uint64))
    name = "expect_%s_%d_%d_pending.hex" % (case.name, job.ring, job.index)
    case.expects[name] = memory
    return name


# ----------------------------------------------------------------------------
# A long job's completion among rejected commands on the other rings
# ----------------------------------------------------------------------------
FLOOD_RING_LOG2 = 7
FLOOD_WAVE = 32
FLOOD_AHEAD = 3
# Enough waves to outlast the multiply, which is shorter on 64 lanes
FLOOD_WAVES = {"large": 7, "small": 14, "reduced": 14}
FLOOD_JOB_EVERY = 8
FLOOD_JOB_WAVES = 1
FLOOD_BUS_RING = 2
FLOOD_BUS_ENTRY = 5
FLOOD_TIMEOUT = 1_000_000
FLOOD_LOAD_SLOT = 1
FLOOD_UNLOADED_SLOT = 7

# Completion of a job at the ports, from the interface specification: other
# control writes between the AW of its result header and the AW of its
# completion, and the cycles from t_H to that AW that are not waits
CPL_WRITES_MAX = 8
CPL_BASE_CYCLES = 128
CPL_WRITE_CYCLES = 8
CPL_BODY_CYCLES = 32

# Rejected at the command check, so they take no in-flight index
CHECK_KINDS = ("slot", "cmd_opcode", "cmd_reserved", "cmd_word5", "cmd_align",
               "cmd_high", "cmd_unused_key", "cmd_galois", "cmd_key_overlap",
               "moddrop_l1", "galois_even", "galois_range", "galois_zero")
CHECK_STATUS = {"slot": "slot", "moddrop_l1": "limbs", "galois_even": "galois",
                "galois_range": "galois", "galois_zero": "galois"}

# Found in the headers, so they take the second in-flight index and end
# before any body read. A job with a body class can keep that index until
# the multiply's compute is over, and fetch then stops behind it.
JOB_KINDS = ("param_psid", "noise", "limbs_high", "galois_key", "param_logn",
             "limbs_zero", "cmd_key_overlap_hdr", "param_level", "limbs_pt",
             "param_type", "limbs_moddrop")


def check_command(kind, n, tag, objects):
    """Command words of one kind that the command check rejects."""
    a, b, key, result = objects
    fields = {"opcode": OPCODE["add"], "slot": 0, "tag": tag, "a": a, "b": b,
              "result": result}
    if kind == "slot":
        fields["slot"] = FLOOD_UNLOADED_SLOT
    elif kind == "cmd_opcode":
        fields["opcode"] = 0x0F
    elif kind == "cmd_reserved":
        fields["reserved"] = {0: 1 << 12}
    elif kind == "cmd_word5":
        fields["reserved"] = {5: 1}
    elif kind == "cmd_align":
        fields["a"] = a + 8
    elif kind == "cmd_high":
        fields["b"] = b + (1 << 40)
    elif kind == "cmd_unused_key":
        fields["key"] = key
    elif kind == "cmd_galois":
        fields["galois"] = 3
    elif kind == "moddrop_l1":
        fields.update(opcode=OPCODE["moddrop"], slot=FLOOD_LOAD_SLOT, b=0)
    else:
        galois = {"cmd_key_overlap": 3, "galois_even": 4,
                  "galois_range": 2 * n + 1, "galois_zero": 0}[kind]
        fields.update(opcode=OPCODE["rotate"], b=0, key=key, galois=galois)
        if kind == "cmd_key_overlap":
            fields["result"] = key + 4096
    return images.command(**fields)


def flood_job(case, ring, words, status, tag, noise=0, expect=None):
    index, cpl = case.submit(ring, words)
    job = Job(ring=ring, index=index, cpl=cpl, tag=tag, status=status,
              noise=noise, result=0, expect=expect, timeout=FLOOD_TIMEOUT,
              phase=1 - (index // case.rings[ring]["size"]) % 2)
    case.jobs.append(job)
    return job


def flood_reject(case, ring, position, n, check_objects):
    """One command of the check classes, rejected at its check."""
    tag = (ring << 12) | position
    kind = CHECK_KINDS[(position + ring) % len(CHECK_KINDS)]
    words = check_command(kind, n, tag, check_objects)
    job = flood_job(case, ring, words, CHECK_STATUS.get(kind, "malformed"),
                    tag)
    command_event(case, job, kind)
    return job


def flood_wave(case, reject, wave):
    """Commands of rings 1 to 3 for one wave of entries."""
    jobs = []
    if wave >= FLOOD_AHEAD:
        case.open_load()
    for ring in (1, 2, 3):
        for position in range(wave * FLOOD_WAVE, (wave + 1) * FLOOD_WAVE):
            jobs.append(reject(ring, position))
    if wave >= FLOOD_AHEAD:
        case.close_load("wave%d" % wave)
    return jobs


def flood_post(case, jobs):
    """Doorbells of rings 1 to 3 for the jobs of one wave."""
    for job in jobs:
        watch_events(case, job)
    for ring in (1, 2, 3):
        state = case.rings[ring]
        tail = max(job.index for job in jobs if job.ring == ring) + 1
        case.write(ring_reg(ring, "TAIL"), tail % state["size"])
    return jobs


def case_cpl_behind_rejects(case):
    """CTMUL on ring 0 while rings 1 to 3 post only malformed commands."""
    n = STREAM_N
    ps = params.ParamSet(n, STREAM_L, STREAM_T, psid=1 + case.seed % 200,
                         seed=case.seed)
    one_limb = params.ParamSet(n, 1, 65537, psid=(ps.psid + 100) % 256,
                               seed=case.seed + 1)
    size = 1 << FLOOD_RING_LOG2

    # Quick reads keep the fetches dense, writes are slow and stalled
    case.line("latency", 8, 24)
    case.line("write_latency", 400, 800)
    case.line("reorder", 1)
    for channel in ("aw", "w", "b"):
        case.line("stall", channel, 25)
    case.wrap_rings(range(4), FLOOD_RING_LOG2)
    case.load_slot(0, ps)
    case.load_slot(FLOOD_LOAD_SLOT, one_limb)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)

    # The long job
    a_ct = fresh_ct(case, ps, sk, STREAM_L)
    b_ct = fresh_ct(case, ps, sk, STREAM_L)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr, _ = case.put_ct(ps, b_ct)
    rlk = fhe.relin_key(ps, sk, STREAM_L, case.rng)
    key_addr, _ = case.put_key(ps, rlk)
    res = fhe.op_ctmul(ps, a_ct, b_ct, rlk)
    res.est, ok = fhe.estimate(ps, "ctmul", STREAM_L, a_ct.est, b_ct.est)
    assert ok, "multiply out of budget"
    r_addr = case.put_result(STREAM_L, n)
    long_job = case.job(0, "ctmul", 0, 0x0C71, a=a_addr, b=b_addr,
                        key=key_addr, result=r_addr, est=res.est,
                        timeout=FLOOD_TIMEOUT)
    case.expect_result(long_job, ps, res)
    wb_watch(case, "long_job", r_addr, STREAM_L, n, long_job.cpl)

    # Objects named by the commands that the check rejects. None is read.
    check_objects = (case.put_ct(ps, fresh_ct(case, ps, sk, 1))[0],
                     case.put_ct(ps, fresh_ct(case, ps, sk, 1))[0],
                     key_addr, case.put_result(1, n))

    # One of each job kind builds its objects, and later ones reuse them
    templates = {}
    windows = []

    def reject(ring, position):
        tag = (ring << 12) | position
        if ring == FLOOD_BUS_RING and position % size == FLOOD_BUS_ENTRY:
            words = check_command("slot", n, tag, check_objects)
            job = flood_job(case, ring, words, "bus", 0)
            command_event(case, job, "bus_fetch")
            return job
        if (position % FLOOD_JOB_EVERY == FLOOD_JOB_EVERY - 1
                and position < FLOOD_JOB_WAVES * FLOOD_WAVE):
            turn = 3 * (position // FLOOD_JOB_EVERY) + ring - 1
            kind = JOB_KINDS[turn % len(JOB_KINDS)]
            if kind not in templates:
                first, win = malformed_job(case, ps, sk, kind, ring=ring,
                                           tag=tag, limbs=1)
                windows.extend(win)
                first.timeout = FLOOD_TIMEOUT
                first.events = []
                templates[kind] = (list(case.last_words), first)
                return first
            words, first = templates[kind]
            words = list(words)
            words[0] = (words[0] & ~defs.put("CMD_TAG", 0xFFFF)) | defs.put(
                "CMD_TAG", tag)
            return flood_job(case, ring, words, first.status, tag,
                             first.noise, first.expect)
        return flood_reject(case, ring, position, n, check_objects)

    def post(jobs):
        while windows:
            lo, hi, kind_name, direction = windows.pop(0)
            case.line("error_window", "%x" % lo, "%x" % hi, kind_name,
                      direction)
        return flood_post(case, jobs)

    # Rings 1 to 3 never run dry. Each wave is checked before the wave that
    # reuses its entries is posted.
    bus_entry = case.rings[FLOOD_BUS_RING]["base"] + 64 * FLOOD_BUS_ENTRY
    case.line("error_window", "%x" % bus_entry, "%x" % (bus_entry + 64),
              "slverr", "read")
    posted = [flood_wave(case, reject, wave) for wave in range(FLOOD_AHEAD)]
    case.doorbell(0)
    for jobs in posted:
        post(jobs)
    last = {}
    waves = FLOOD_WAVES[case.build]
    for wave in range(waves):
        jobs = posted.pop(0)
        for job in jobs:
            if job.expect:
                case.finish(job)
            else:
                expect_cpl_line(case, job)
            last[job.ring] = job
        for job in jobs:
            bound_events(case, job)

        # The cycle rule holds only while the other job is not aborted, so
        # every job that carries a class ends before the write-back starts
        if wave == FLOOD_JOB_WAVES - 1:
            case.line("wb_idle", "long_job")
        if wave + FLOOD_AHEAD < waves:
            posted.append(post(flood_wave(case, reject, wave + FLOOD_AHEAD)))

    # The job itself, and rejected completions on every ring after it
    case.finish(long_job)
    case.line("wb_expect", "long_job", 1)
    case.line("cpl_after_header", "long_job", CPL_WRITES_MAX, CPL_BASE_CYCLES,
              CPL_WRITE_CYCLES, CPL_BODY_CYCLES)
    for ring in (1, 2, 3):
        case.line("cpl_order", "%x" % long_job.cpl, "%x" % last[ring].cpl)


# ----------------------------------------------------------------------------
# Completion rules at the ports
# ----------------------------------------------------------------------------
# Jobs posted on ring 0 in groups, by the wave at which each group is posted.
# A group of two keeps both in-flight indices busy, so the older job's
# completion can meet the younger job's header and body writes.
RULE_GROUPS = ((0, (("add", 1),)),
               (3, (("sub", 1), ("ptadd", 2))),
               (6, (("add", 2),)),
               (9, (("ptadd", 1), ("add", 2))),
               (12, (("sub", 2), ("add", 1))),
               (15, (("add", 1),)))
RULE_JOBS = tuple(job for _, members in RULE_GROUPS for job in members)
RULE_FINISH_AFTER = 3
RULE_WAVES = 21
RULE_PAUSES = 25

# Pairs of jobs at the build's largest limb count, in quarters of it. The
# younger job's body is written while the older job's header awaits its
# response, and responses of 300 to 1,500 cycles keep four rejected
# completions queued behind that header.
#
# The case reaches 4 of the 8 other control writes that the rule allows.
# The reject queue holds a command until its completion's response, so no
# more than four rejected completions wait at once, and the other job's
# header and completion do not fall between the older job's header and
# completion.
BUSY_PAIRS = ((0, ("add", 4), ("add", 4)),
              (3, ("sub", 4), ("ptadd", 4)),
              (6, ("ptadd", 4), ("add", 4)),
              (9, ("add", 4), ("ptadd", 3)))
BUSY_WAVES = BUSY_PAIRS[-1][0] + RULE_FINISH_AFTER + 1
BUSY_REACH = (4, 8)
BUSY_WRITE_LATENCY = (300, 1500)


def rule_start(case, ps, write_latency, pauses=False):
    """Rings, slots and the objects named by the rejected commands."""
    one_limb = params.ParamSet(ps.n, 1, 65537, psid=(ps.psid + 100) % 256,
                               seed=case.seed + 1)

    # Quick reads keep the fetches dense
    case.line("latency", 8, 24)
    case.line("write_latency", *write_latency)
    case.line("reorder", 1)
    if pauses:
        case.line("backpressure", RULE_PAUSES)
    case.wrap_rings(range(4), FLOOD_RING_LOG2)
    case.load_slot(0, ps)
    case.load_slot(FLOOD_LOAD_SLOT, one_limb)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)

    # None of these is read, and the key is a real one, so that no range
    # rule fires ahead of the intended one
    key_addr, _ = case.put_key(ps, fhe.relin_key(ps, sk, ps.L, case.rng))
    check_objects = (case.put_ct(ps, fresh_ct(case, ps, sk, 1))[0],
                     case.put_ct(ps, fresh_ct(case, ps, sk, 1))[0],
                     key_addr, case.put_result(1, ps.n))

    def reject(ring, position):
        return flood_reject(case, ring, position, ps.n, check_objects)

    return sk, reject


def rule_job(case, ps, sk, op, limbs, name, tag):
    job, _ = run_linear(case, ps, sk, op, limbs, ring=0, tag=tag)
    job.watch = name
    wb_watch(case, name, job.result, limbs, ps.n, job.cpl)
    return job


def rule_check(case, job):
    case.finish(job)
    case.line("wb_expect", job.watch, 1)
    case.line("cpl_after_header", job.watch, CPL_WRITES_MAX, CPL_BASE_CYCLES,
              CPL_WRITE_CYCLES, CPL_BODY_CYCLES)


def rule_flood(case, reject, groups, waves):
    """Rejects on rings 1 to 3 with groups of ring 0 posted among them."""
    open_groups = {}
    posted = [flood_wave(case, reject, wave) for wave in range(FLOOD_AHEAD)]
    for jobs in posted:
        flood_post(case, jobs)
    for wave in range(waves):
        if wave in groups:
            open_groups[wave + RULE_FINISH_AFTER] = groups[wave]()
            case.doorbell(0)
        for job in open_groups.pop(wave, ()):
            rule_check(case, job)
        jobs = posted.pop(0)
        for job in jobs:
            expect_cpl_line(case, job)
        for job in jobs:
            bound_events(case, job)
        if wave + FLOOD_AHEAD < waves:
            wave_jobs = flood_wave(case, reject, wave + FLOOD_AHEAD)
            posted.append(flood_post(case, wave_jobs))
    assert not open_groups and not posted


def rule_params(case, limbs):
    return params.ParamSet(STREAM_N, limbs, STREAM_T,
                           psid=1 + case.seed % 200, seed=case.seed)


def case_cpl_rule(case, pauses, measured):
    """Linear jobs among rejects, with the write channel mostly idle."""
    ps = rule_params(case, STREAM_L)
    sk, reject = rule_start(case, ps, (1, 8), pauses)

    def group(number, members):
        return lambda: [rule_job(case, ps, sk, op, limbs,
                                 "group%d_%d" % (number, k),
                                 0x0A00 | (number << 4) | k)
                        for k, (op, limbs) in enumerate(members)]

    groups = {wave: group(number, members)
              for number, (wave, members) in enumerate(RULE_GROUPS)}
    rule_flood(case, reject, groups, RULE_WAVES)
    case.line("cpl_measured", measured)


def case_cpl_rule_idle(case):
    """Linear jobs, each alone on the bus from its doorbell to its completion."""
    ps = rule_params(case, STREAM_L)
    sk, reject = rule_start(case, ps, (1, 8))

    # A wave of rejects runs to its last completion before each job is
    # posted, and the job completes before the next wave, so no other write
    # can meet the job's write-back
    for number, (op, limbs) in enumerate(RULE_JOBS):
        jobs = flood_post(case, flood_wave(case, reject, number))
        for job in jobs:
            expect_cpl_line(case, job)
        for job in jobs:
            bound_events(case, job)
        job = rule_job(case, ps, sk, op, limbs, "job%d" % number,
                       0x0A00 | number)
        case.doorbell(0)
        rule_check(case, job)
    case.line("cpl_measured", len(RULE_JOBS))


def case_cpl_rule_busy(case):
    """Pairs of jobs among rejects with slow write responses."""
    lmax = case.cfg["lmax"]
    ps = rule_params(case, lmax)
    sk, reject = rule_start(case, ps, BUSY_WRITE_LATENCY)

    def pair(number, members):
        return lambda: [rule_job(case, ps, sk, op, lmax * quarters // 4,
                                 "pair%d_%d" % (number, k),
                                 0x0B00 | (number << 4) | k)
                        for k, (op, quarters) in enumerate(members)]

    groups = {wave: pair(number, members)
              for number, (wave, *members) in enumerate(BUSY_PAIRS)}
    rule_flood(case, reject, groups, BUSY_WAVES)
    case.line("cpl_measured", 0)
    case.line("cpl_reached", *BUSY_REACH)


# Pairs of a one-limb linear job and a PTMUL behind it, among rejects. The
# older result header answers late, so for one header latency of the sweep
# the PTMUL ends its compute while that header awaits its response, and its
# invalidating header queues beside four rejected completions. That is the
# most the reject queue and the other job can have waiting at t_H.
#
# Rejected completions answer after CROWD_CQ cycles to pace the flood, which
# would otherwise run dry during the longest pairs.
CROWD_HEADERS = (2000, 4000, 8000, 16000)
CROWD_STALLS = (0, 50)
CROWD_PAIRS = tuple((header, stall) for stall in CROWD_STALLS
                    for header in CROWD_HEADERS)
CROWD_OPS = ("add", "sub", "ptadd")
CROWD_SPACING = RULE_FINISH_AFTER + 1
CROWD_WAVES = CROWD_SPACING * len(CROWD_PAIRS)
CROWD_CQ = 200
CROWD_REACH = (6, 0)

# Pairs whose younger job writes its body while the older header awaits its
# response. Body writes answer within 8 cycles, so the bursts behind the
# header are answered by t_H and the cycles up to the completion's AW count.
# At most 31 bursts can follow the header, because bxm_dma retires writes in
# order and holds 32.
BODIES_PAIRS = (("add", 2, "add", 1),
                ("sub", 1, "ptadd", 1),
                ("ptadd", 2, "sub", 1))
BODIES_HEADER = 3000
BODIES_SPACING = RULE_FINISH_AFTER + 1
BODIES_REACH = (4, 16, 1)


def latency_window(case, lo, hi, cycles):
    case.line("latency_window", "%x" % lo, "%x" % hi, cycles, cycles)


# The engine may take the result range of a job whose header it has not yet
# read at the slot's full size, and a younger job whose objects fall in it
# waits for the older header's response. Objects placed after the padding
# start their job at once.
def pad_result(case, ps, job):
    case.alloc(max(0, result_end(job.result, ps.L, ps.n) - case.next_obj))


def rule_ptmul(case, ps, sk, limbs, name, tag):
    a_ct = fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    pt = fhe.Plaintext(message(case, ps))
    b_addr, _ = case.put_pt(ps, pt)
    res = fhe.op_ptmul(ps, a_ct, pt)
    res.est, ok = fhe.estimate(ps, "ptmul", limbs, a_ct.est)
    assert ok, "plaintext multiply out of budget"
    r_addr = case.put_result(limbs, ps.n)
    job = case.job(0, "ptmul", 0, tag, a=a_addr, b=b_addr, result=r_addr,
                   est=res.est, timeout=FLOOD_TIMEOUT)
    case.expect_result(job, ps, res)
    job.watch = name
    wb_watch(case, name, r_addr, limbs, ps.n, job.cpl)
    return job


def case_cpl_rule_crowd(case):
    """Pairs whose younger job starts its write-back beside the older header."""
    ps = rule_params(case, STREAM_L)
    sk, reject = rule_start(case, ps, (1, 8))
    for ring in (1, 2, 3):
        cq = case.rings[ring]["cq"]
        latency_window(case, cq, cq + 16 * case.rings[ring]["size"], CROWD_CQ)

    def pair(number, header, stall):
        def post():
            tag = 0x0C00 | (number << 4)
            older = rule_job(case, ps, sk, CROWD_OPS[number % len(CROWD_OPS)],
                             1, "crowd%d_0" % number, tag)
            pad_result(case, ps, older)

            # One limb leaves a PTMUL no budget at t = 257
            younger = rule_ptmul(case, ps, sk, STREAM_L, "crowd%d_1" % number,
                                 tag | 1)
            latency_window(case, older.result, older.result + 64, header)
            case.line("stall", "aw", stall)
            return [older, younger]
        return post

    groups = {CROWD_SPACING * number: pair(number, header, stall)
              for number, (header, stall) in enumerate(CROWD_PAIRS)}
    rule_flood(case, reject, groups, CROWD_WAVES)
    case.line("cpl_measured", 0)
    case.line("cpl_reached", *CROWD_REACH)


def case_cpl_rule_bodies(case):
    """Pairs whose younger body is written while the older header waits."""
    ps = rule_params(case, STREAM_L)
    sk, reject = rule_start(case, ps, (1, 8))

    def pair(number, op, limbs, other_op, other_limbs):
        def post():
            tag = 0x0D00 | (number << 4)
            older = rule_job(case, ps, sk, op, limbs, "bodies%d_0" % number,
                             tag)
            pad_result(case, ps, older)
            younger = rule_job(case, ps, sk, other_op, other_limbs,
                               "bodies%d_1" % number, tag | 1)
            latency_window(case, older.result, older.result + 64,
                           BODIES_HEADER)
            return [older, younger]
        return post

    groups = {BODIES_SPACING * number: pair(number, *members)
              for number, members in enumerate(BODIES_PAIRS)}
    rule_flood(case, reject, groups, BODIES_SPACING * len(BODIES_PAIRS))
    case.line("cpl_measured", len(BODIES_PAIRS))
    case.line("cpl_reached", *BODIES_REACH)


# ----------------------------------------------------------------------------
# Registry
# ----------------------------------------------------------------------------
CASES = {
    "ring_wrap_min": case_ring_wrap_min,
    "ring_wrap_max": case_ring_wrap_max,
    "stream2000": lambda case: case_long_stream(case, 2000),
    "stream_mix": lambda case: case_long_stream(case, 200),
    "reject_behind_wait": case_reject_behind_wait,
    "reject_two_rings": case_reject_two_rings,
    "reject_near_completion": case_reject_near_completion,
    "reject_beside_job": case_reject_beside_job,
    "slot_and_galois": case_slot_and_galois,
    "galois_after_reload": case_galois_after_reload,
    "reject_limbs_l1": case_reject_limbs_l1,
    "reject_cpl_bus": case_reject_cpl_bus,
    "cpl_behind_rejects": case_cpl_behind_rejects,
    "cpl_rule_idle": case_cpl_rule_idle,
    "cpl_rule_overlap": lambda case: case_cpl_rule(case, False, 0),
    "cpl_rule_pause": lambda case: case_cpl_rule(case, True, 1),
    "cpl_rule_busy": case_cpl_rule_busy,
    "cpl_rule_crowd": case_cpl_rule_crowd,
    "cpl_rule_bodies": case_cpl_rule_bodies,
}


def names(build):
    return list(CASES)


def generate(name, build, seed):
    case = WrapCase(name, build, seed)
    CASES[name](case)
    return case
