# ============================================================================
# cases.py : top-level test-case writer
# ============================================================================
import argparse
import os
import re
import sys

import numpy as np

from . import crc, defs, fhe, images, noise, ntmath, params
from .images import Memory

D = defs.D

BUILDS = {
    "large": {"lanes": 64, "axi_dw": 512, "logn_max": 14, "lmax": 8,
              "spad_depth": D["BXM_SPAD_DEPTH"]},
    "small": {"lanes": 16, "axi_dw": 256, "logn_max": 13, "lmax": 4,
              "spad_depth": D["BXM_SPAD_DEPTH"]},
    "reduced": {"lanes": 16, "axi_dw": 256, "logn_max": 12, "lmax": 2,
                "spad_depth": 12288},
}

ST = {name[len("BXM_ST_"):].lower(): value for name, value in D.items()
      if name.startswith("BXM_ST_") and name != "BXM_ST_COUNT"}
OPCODE = {"add": D["BXM_OP_ADD"], "sub": D["BXM_OP_SUB"],
          "ptadd": D["BXM_OP_PTADD"], "ptmul": D["BXM_OP_PTMUL"],
          "ctmul": D["BXM_OP_CTMUL"], "rotate": D["BXM_OP_ROTATE"],
          "moddrop": D["BXM_OP_MODDROP"]}
LOAD = {name[len("BXM_LOAD_"):].lower(): value for name, value in D.items()
        if name.startswith("BXM_LOAD_")}

T_DEFAULT = 65537
DISORDER_BACKPRESSURE = 20
RING_MEM = 0x0010_0000
RING_STRIDE = 0x0004_0000
CQ_MEM = 0x0020_0000
CQ_SET_STRIDE = 0x0008_0000
CQ_STRIDE = 0x0001_0000
OBJ_MEM = 0x0100_0000
SLOT_TIMEOUT = 100_000

REG_CTRL = D["BXM_REG_CTRL"]
REG_STATUS = D["BXM_REG_STATUS"]
REG_ID = D["BXM_REG_ID"]
CTRL_ENABLE = 1 << D["BXM_CTRL_ENABLE"]
CTRL_SOFT_RESET = 1 << D["BXM_CTRL_SOFT_RESET"]
SLOT_BUSY = 1 << D["BXM_SLOTST_BUSY"]
SLOT_RESULT_LOW = D["BXM_SLOTST_RESULT"][1]


def ring_reg(ring, offset_name):
    return D["BXM_REG_RING_BASE"] + D["BXM_REG_RING_STRIDE"] * ring + D[
        "BXM_RING_" + offset_name]


class Job:
    def __init__(self, **fields):
        self.__dict__.update(fields)


class Case:
    """One case folder: memory image, expected images and host script."""

    def __init__(self, name, build, seed):
        self.name = name
        self.build = build
        self.cfg = BUILDS[build]
        self.seed = seed
        self.rng = np.random.default_rng([seed, sum(map(ord, name))])
        self.mem = Memory()
        self.script = []
        self.expects = {}
        self.next_obj = OBJ_MEM
        self.rings = {}
        self.jobs = []
        self.cq_set = 0
        self.words_per_beat = self.cfg["axi_dw"] // 64
        self.max_latency = 200

    # Host actions
    def line(self, *parts):
        self.script.append(" ".join(str(p) for p in parts))

    def write(self, address, data):
        self.line("write", "%x" % address, "%x" % data)

    def read(self, address, data, mask=0xFFFFFFFF):
        self.line("read", "%x" % address, "%x" % data, "%x" % mask)

    def poll(self, address, data, mask, timeout):
        self.line("poll", "%x" % address, "%x" % data, "%x" % mask, "%d" % timeout)

    def cycles(self, count):
        self.line("cycles", "%d" % count)

    def alloc(self, nbytes, align=4096):
        address = self.next_obj
        self.next_obj = (address + nbytes + align - 1) // align * align
        return address

    # Rings
    def setup_rings(self, rings=(0,), size_log2=6, irq=True):
        for ring in rings:
            base = RING_MEM + RING_STRIDE * ring
            cq = CQ_MEM + CQ_SET_STRIDE * self.cq_set + CQ_STRIDE * ring
            size = 1 << size_log2
            self.mem.put(cq, np.zeros(2 * size, dtype=np.uint64))
            self.write(ring_reg(ring, "BASE_LO"), base & 0xFFFFFFFF)
            self.write(ring_reg(ring, "BASE_HI"), base >> 32)
            self.write(ring_reg(ring, "SIZE_LOG2"), size_log2)
            self.write(ring_reg(ring, "CQ_LO"), cq & 0xFFFFFFFF)
            self.write(ring_reg(ring, "CQ_HI"), cq >> 32)
            self.write(ring_reg(ring, "INT_ENABLE"), 1 if irq else 0)
            old = self.rings.get(ring, {})
            self.rings[ring] = {"base": base, "cq": cq, "size": size,
                                "count": 0, "posted": 0,
                                "commands": old.get("commands", [])}

    def enable(self):
        self.write(REG_CTRL, CTRL_ENABLE)

    def submit(self, ring, words):
        state = self.rings[ring]
        index = state["count"]
        assert index < state["size"] - 1, "ring full"
        address = state["base"] + 64 * (index % state["size"])
        if index >= len(state["commands"]):
            self.mem.put(address, words)
            state["commands"].append(words)
        state["count"] += 1
        return index, state["cq"] + 16 * (index % state["size"])

    def doorbell(self, ring):
        state = self.rings[ring]
        self.write(ring_reg(ring, "TAIL"), state["count"] % state["size"])
        state["posted"] = state["count"]

    # Slots
    def load_slot(self, slot, ps, image=None, header_crc=None, result="ok",
                  limbs=None):
        body = ps.image if image is None else image
        address = self.alloc(64 + 8 * body.size)
        head = images.header(D["BXM_OBJ_PARAM"], ps.psid, ps.logn,
                             ps.L if limbs is None else limbs, 0, body,
                             crc_value=header_crc)
        self.mem.put(address, head)
        self.mem.put(address + 64, body)
        self.write(D["BXM_REG_SLOT_INDEX"], slot)
        self.write(D["BXM_REG_SLOT_ADDR_LO"], address & 0xFFFFFFFF)
        self.write(D["BXM_REG_SLOT_ADDR_HI"], address >> 32)
        self.write(D["BXM_REG_SLOT_CTRL"], 1)
        code = LOAD[result]
        loaded = (1 << slot) if result == "ok" else 0
        self.poll(D["BXM_REG_SLOT_STATUS"], (code << SLOT_RESULT_LOW) | loaded,
                  (0xF << SLOT_RESULT_LOW) | SLOT_BUSY | (1 << slot), SLOT_TIMEOUT)
        return address

    # Objects
    def put_object(self, obj_type, ps, limbs, level, body, est=0, galois=0,
                   crc_value=None, length=None, psid=None, logn=None,
                   header_patch=None):
        body = np.asarray(body, dtype=np.uint64).ravel()
        address = self.alloc(64 + 8 * body.size)
        head = images.header(obj_type, ps.psid if psid is None else psid,
                             ps.logn if logn is None else logn, limbs, level,
                             body, est, galois, crc_value, length)
        if header_patch:
            for index, value in header_patch.items():
                head[index] = value
        self.mem.put(address, head)
        self.mem.put(address + 64, body)
        return address, 64 + 8 * body.size

    def put_ct(self, ps, ct, **kw):
        return self.put_object(D["BXM_OBJ_CT"], ps, ct.limbs, ct.level,
                               ct.body(), ct.est, **kw)

    def put_pt(self, ps, pt, **kw):
        kw.setdefault("limbs", 1)
        limbs = kw.pop("limbs")
        return self.put_object(D["BXM_OBJ_PT"], ps, limbs, 0, pt.body(), **kw)

    def put_key(self, ps, key, **kw):
        obj = D["BXM_OBJ_GLK"] if key.galois else D["BXM_OBJ_RLK"]
        galois = kw.pop("galois", key.galois)
        return self.put_object(obj, ps, key.limbs, key.level, key.body(),
                               galois=galois, **kw)

    def put_result(self, limbs, n):
        address = self.alloc(64 + 16 * limbs * n)
        self.mem.put(address, np.zeros(8, dtype=np.uint64))
        return address

    # Jobs
    def job(self, ring, op, slot, tag, a=0, b=0, key=0, result=0, galois=0,
            barrier=0, status="ok", est=0, expect=None, timeout=None,
            reserved=None, opcode=None):
        words = images.command(OPCODE[op] if opcode is None else opcode, slot,
                               tag, a, b, key, result, galois, barrier,
                               reserved)
        index, cpl = self.submit(ring, words)
        noise_field = est if status in ("ok", "noise") else 0
        job = Job(ring=ring, index=index, cpl=cpl, tag=tag, status=status,
                  noise=noise_field, result=result, expect=expect,
                  timeout=timeout or 200_000, phase=1)
        self.jobs.append(job)
        return job

    def expect_result(self, job, ps, ct):
        fhe.check_result(ps, ct)
        head = images.header(D["BXM_OBJ_CT"], ps.psid, ps.logn, ct.limbs,
                             ct.level, ct.body(), ct.est)
        memory = Memory()
        memory.put(job.result, head)
        memory.put(job.result + 64, ct.body())
        name = "expect_%s_%d_%d.hex" % (self.name, job.ring, job.index)
        self.expects[name] = memory
        job.expect = name

    def expect_zero_header(self, job):
        memory = Memory()
        memory.put(job.result, np.zeros(8, dtype=np.uint64))
        name = "expect_%s_%d_%d_hdr.hex" % (self.name, job.ring, job.index)
        self.expects[name] = memory
        job.expect = name

    def finish(self, job, irq=False):
        self.line("wait_cpl", "%x" % job.cpl, job.phase, "%d" % job.timeout)
        self.line("expect_cpl", "%x" % job.cpl, "%x" % job.tag,
                  "%x" % ST[job.status], "%x" % job.noise)
        if job.expect:
            self.line("expect_mem", job.expect)
        if irq:
            self.cycles(self.max_latency + 200)
            bit = 1 << job.ring
            self.line("expect_irq", "%x" % bit, "%x" % bit)
            self.write(ring_reg(job.ring, "INT_STATUS"), 1)
            self.cycles(5)
            self.line("expect_irq", "%x" % bit, "0")

    def timeout_for(self, words, extra=0):
        return 60_000 + 6 * words // self.words_per_beat + extra

    # Output
    def write_folder(self, out):
        os.makedirs(out, exist_ok=True)
        comment = "%s build=%s seed=%d" % (self.name, self.build, self.seed)
        self.mem.write(os.path.join(out, "mem.hex"), comment)
        for name, memory in self.expects.items():
            memory.write(os.path.join(out, name), comment)
        with open(os.path.join(out, "script.txt"), "w") as handle:
            handle.write("# " + comment + "\n")
            handle.write("\n".join(self.script + ["end"]) + "\n")


# ----------------------------------------------------------------------------
# Shared steps
# ----------------------------------------------------------------------------
def new_params(case, n, limbs=None, t=T_DEFAULT, psid=None, **kw):
    limbs = case.cfg["lmax"] if limbs is None else limbs
    psid = 1 + case.seed % 200 if psid is None else psid
    return params.ParamSet(n, limbs, t, psid=psid, seed=case.seed, **kw)


def start(case, ps, slot=0, rings=(0,), size_log2=6, latency=(200, 200)):
    case.line("latency", latency[0], latency[1])
    case.max_latency = latency[1]
    case.setup_rings(rings, size_log2)
    case.load_slot(slot, ps)
    case.enable()
    return fhe.SecretKey(ps, case.rng)


def message(case, ps):
    return case.rng.integers(0, ps.t, ps.n, dtype=np.uint64)


def fresh_ct(case, ps, sk, limbs):
    return fhe.encrypt(ps, sk, message(case, ps), limbs, case.rng)


def run_linear(case, ps, sk, op, limbs, ring=0, slot=0, tag=None,
               a_ct=None, b_obj=None):
    """Builds operands, the job and its expected result for add, sub, ptadd."""
    n = ps.n
    a_ct = a_ct or fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    if op == "ptadd":
        pt = b_obj or fhe.Plaintext(message(case, ps))
        b_addr, _ = case.put_pt(ps, pt)
        res = fhe.op_ptadd(ps, a_ct, pt)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    else:
        b_ct = b_obj or fresh_ct(case, ps, sk, limbs)
        b_addr, _ = case.put_ct(ps, b_ct)
        res = (fhe.op_add if op == "add" else fhe.op_sub)(ps, a_ct, b_ct)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est, b_ct.est)
    res.est = est
    r_addr = case.put_result(limbs, n)
    tag = len(case.jobs) + 1 if tag is None else tag
    job = case.job(ring, op, slot, tag, a=a_addr, b=b_addr, result=r_addr,
                   status="ok" if ok else "noise", est=est,
                   timeout=case.timeout_for(6 * limbs * n))
    if ok:
        case.expect_result(job, ps, res)
    return job, res


# ----------------------------------------------------------------------------
# Operation cases
# ----------------------------------------------------------------------------
def case_op(case, op, n, limbs, galois=None, disorder=None, t=T_DEFAULT):
    ps = new_params(case, n, t=t)
    sk = start(case, ps)
    if disorder:
        case.line("reorder", 1)
    if disorder == "rb":
        case.line("backpressure", DISORDER_BACKPRESSURE)
    if op in ("add", "sub", "ptadd"):
        job, _ = run_linear(case, ps, sk, op, limbs)
        case.doorbell(0)
        case.finish(job, irq=True)
        return

    a_ct = fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr = key_addr = 0
    g = 0
    extra = 0
    if op == "ptmul":
        pt = fhe.Plaintext(message(case, ps))
        b_addr, _ = case.put_pt(ps, pt)
        res = fhe.op_ptmul(ps, a_ct, pt)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
        extra = 400_000
    elif op == "ctmul":
        b_ct = fresh_ct(case, ps, sk, limbs)
        b_addr, _ = case.put_ct(ps, b_ct)
        rlk = fhe.relin_key(ps, sk, limbs, case.rng)
        key_addr, _ = case.put_key(ps, rlk)
        res = fhe.op_ctmul(ps, a_ct, b_ct, rlk)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est, b_ct.est)
        extra = 2_000_000
    elif op == "rotate":
        g = galois if galois is not None else 2 * n - 1
        glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
        key_addr, _ = case.put_key(ps, glk)
        res = fhe.op_rotate(ps, a_ct, g, glk)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
        extra = 1_500_000
    elif op == "moddrop":
        res = fhe.op_moddrop(ps, a_ct)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
        extra = 100_000
    else:
        raise ValueError(op)
    res.est = est
    r_addr = case.put_result(limbs, n)
    job = case.job(0, op, 0, 0x100 + limbs, a=a_addr, b=b_addr, key=key_addr,
                   result=r_addr, galois=g, status="ok" if ok else "noise",
                   est=est, timeout=case.timeout_for(6 * limbs * n, extra))
    if ok:
        case.expect_result(job, ps, res)
    case.doorbell(0)
    case.finish(job, irq=True)


# ----------------------------------------------------------------------------
# Slot load cases
# ----------------------------------------------------------------------------
def slot_then_job(case, ps, sk, slot, loaded):
    """A job on the slot after the load: OK when loaded, else SLOT."""
    if loaded:
        job, _ = run_linear(case, ps, sk, "add", 1, slot=slot)
    else:
        a_ct = fresh_ct(case, ps, sk, 1)
        a_addr, _ = case.put_ct(ps, a_ct)
        b_addr, _ = case.put_ct(ps, fresh_ct(case, ps, sk, 1))
        r_addr = case.put_result(1, ps.n)
        job = case.job(0, "add", slot, 0x55, a=a_addr, b=b_addr,
                       result=r_addr, status="slot")
        state = case.rings[0]
        command_end = state["base"] + 64 * (job.index % state["size"]) + 56
        job.events = [("slot_%d" % job.index, "watch", command_end)]
        watch_events(case, job)
    case.doorbell(0)
    case.finish(job)
    bound_events(case, job)


def case_slot_load(case, kind):
    ps = new_params(case, 4096, limbs=min(2, case.cfg["lmax"]))
    case.line("latency", 200, 200)
    case.setup_rings((0,))
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    slot = 3
    if kind == "good":
        case.load_slot(slot, ps)
        case.read(D["BXM_REG_SLOT_STATUS"], 1 << slot, 0xF1FF)
        slot_then_job(case, ps, sk, slot, True)
        return
    image = ps.image.copy()
    header_crc = None
    limbs = None
    if kind == "bad_crc":
        header_crc = ps.crc() ^ 0x1
    elif kind == "bad_field":
        image[D["BXM_SLOT_W_INFO"]] = (int(image[0]) & ~(0xFF << 32)) | (7 << 32)
    elif kind == "bad_field_l":
        bad_l = case.cfg["lmax"] + 1
        image[0] = (int(image[0]) & ~(0xFF << 16)) | (bad_l << 16)
        limbs = bad_l
    elif kind == "bad_barrett":
        mu_word = D["BXM_SLOT_MOD_BASE"] + D["BXM_MREC_MU"]
        image[mu_word] = int(image[mu_word]) + 1
    result = {"bad_crc": "crc", "bad_field": "field", "bad_field_l": "field",
              "bad_barrett": "barrett"}[kind]
    case.load_slot(slot, ps, image=image, header_crc=header_crc,
                   result=result, limbs=limbs)
    slot_then_job(case, ps, sk, slot, False)

    # Recovery with a good image
    case.load_slot(slot, ps)
    slot_then_job(case, ps, sk, slot, True)


def case_slot_load_upper_bits(case):
    ps = new_params(case, 4096, limbs=min(2, case.cfg["lmax"] - 1))
    case.line("latency", 200, 200)
    case.setup_rings((0,))
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    slot = 3
    p_word = D["BXM_MREC_P"]
    mu_word = D["BXM_MREC_MU"]
    last_q = ps.L - 1
    last_b = params.MI_B0 + ps.nb - 1
    unused_q = ps.L
    unused_b = params.MI_B0 + ps.nb
    assert unused_q < case.cfg["lmax"] and ps.nb < params.NB_MAX

    # Unused records hold a modulus and MU with upper bits set
    above_p = ((1 << 64) - 1) & ~((1 << 36) - 1)
    above_mu = ((1 << 64) - 1) & ~((1 << 41) - 1)
    p = ps.q[0]
    unused = {(unused_q, p_word): p | (1 << 36) | (1 << 63),
              (unused_q, mu_word): ntmath.barrett_mu(p) | (1 << 41) | (1 << 63),
              (unused_b, p_word): ps.msk | above_p,
              (unused_b, mu_word): ntmath.barrett_mu(ps.msk) | above_mu}

    # Upper bits above a correct low field, one load each. Each result
    # differs from the one before, so a start that is ignored cannot pass
    # on the previous status.
    steps = [
        ({(D["BXM_MI_Q0"], mu_word): 1 << 41}, "barrett"),
        ({(params.MI_P, p_word): 1 << 36}, "field"),
        (unused, "ok"),
        ({(params.MI_MSK, mu_word): 1 << 63}, "barrett"),
        ({(last_b, p_word): 1 << 63}, "field"),
        ({(last_q, mu_word): 1 << 52}, "barrett"),
    ]

    for number, (edits, intended) in enumerate(steps):
        image = ps.image.copy()
        for (mi, word), bits in edits.items():
            index = params.record_index(mi, word)
            image[index] = int(image[index]) | bits
        result = params.load_result(image, ps.psid, ps.logn, ps.L,
                                    crc.crc32c_words(image),
                                    case.cfg["logn_max"], case.cfg["lmax"])
        assert result == intended, (number, result, intended)
        case.load_slot(slot, ps, image=image, result=result)
        if number == 0:
            slot_then_job(case, ps, sk, slot, False)

    # Recovery with a good image
    case.load_slot(slot, ps)
    slot_then_job(case, ps, sk, slot, True)


# ----------------------------------------------------------------------------
# Rings, ordering and reset
# ----------------------------------------------------------------------------
def case_four_rings_irq(case):
    ps = new_params(case, 4096, limbs=2)
    sk = start(case, ps, rings=(0, 1, 2, 3))
    jobs = []
    for ring in range(4):
        op = ("add", "sub", "ptadd", "add")[ring]
        jobs.append(run_linear(case, ps, sk, op, 1 + ring % 2, ring=ring,
                               tag=0x10 + ring)[0])
    for ring in range(4):
        case.doorbell(ring)
    for job in jobs:
        case.line("wait_cpl", "%x" % job.cpl, 1, "%d" % job.timeout)
    case.cycles(case.max_latency + 200)
    case.line("expect_irq", "f", "f")
    for job in jobs:
        case.line("expect_cpl", "%x" % job.cpl, "%x" % job.tag,
                  "%x" % ST[job.status], "%x" % job.noise)
        case.line("expect_mem", job.expect)
    for ring in range(4):
        case.write(ring_reg(ring, "INT_STATUS"), 1)
        case.cycles(5)
        case.line("expect_irq", "f", "%x" % (0xF & ~((2 << ring) - 1)))


def case_two_in_flight(case):
    n = 1 << case.cfg["logn_max"]
    ps = new_params(case, n)
    sk = start(case, ps)
    limbs = case.cfg["lmax"]
    first, _ = run_linear(case, ps, sk, "add", limbs, tag=1)
    second, _ = run_linear(case, ps, sk, "sub", limbs, tag=2)
    case.doorbell(0)
    both = (1 << D["BXM_STATUS_JOB0"]) | (1 << D["BXM_STATUS_JOB1"])
    case.poll(REG_STATUS, both, both, 50_000)
    case.finish(first)
    case.finish(second)


def case_dependent_other_ring(case):
    ps = new_params(case, 8192, limbs=2)
    sk = start(case, ps, rings=(0, 1), latency=(20, 400))
    case.line("reorder", 1)
    first, res = run_linear(case, ps, sk, "add", 2, ring=0, tag=0xA)
    c_ct = fresh_ct(case, ps, sk, 2)
    c_addr, _ = case.put_ct(ps, c_ct)
    second_res = fhe.op_add(ps, res, c_ct)
    est, ok = fhe.estimate(ps, "add", 2, res.est, c_ct.est)
    assert ok
    second_res.est = est
    r_addr = case.put_result(2, ps.n)
    second = case.job(1, "add", 0, 0xB, a=first.result, b=c_addr,
                      result=r_addr, est=est, timeout=first.timeout * 2)
    case.expect_result(second, ps, second_res)
    case.doorbell(0)
    case.doorbell(1)
    case.finish(second)
    case.finish(first)


def case_barrier(case):
    n = 1 << case.cfg["logn_max"]
    ps = new_params(case, n)
    sk = start(case, ps, rings=(0, 1))
    first, _ = run_linear(case, ps, sk, "add", case.cfg["lmax"], ring=0, tag=1)
    a_ct = fresh_ct(case, ps, sk, 1)
    b_ct = fresh_ct(case, ps, sk, 1)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr, _ = case.put_ct(ps, b_ct)
    res = fhe.op_add(ps, a_ct, b_ct)
    res.est, _ = fhe.estimate(ps, "add", 1, a_ct.est, b_ct.est)
    r_addr = case.put_result(1, n)
    second = case.job(1, "add", 0, 2, a=a_addr, b=b_addr, result=r_addr,
                      barrier=1, est=res.est, timeout=first.timeout * 2)
    case.expect_result(second, ps, res)
    case.doorbell(0)
    case.cycles(20)
    case.doorbell(1)
    # The barrier job cannot end before the older job's header is written
    case.finish(second)
    case.line("expect_mem", first.expect)
    case.finish(first)


def rerun_after_reset(case, ps, jobs):
    """Post the jobs of rings 0 and 1 again, completions to a fresh queue."""
    case.cq_set = 1
    for ring in (0, 1):
        case.rings[ring]["count"] = 0
    case.setup_rings((0, 1))
    case.load_slot(0, ps)
    case.enable()
    for job in jobs:
        index, cpl = case.submit(job.ring, None)
        assert index == job.index
        job.cpl = cpl
    case.doorbell(0)
    case.doorbell(1)
    for job in jobs:
        case.finish(job)


def reset_case(case, soft):
    ps = new_params(case, 8192, limbs=2)
    sk = start(case, ps, rings=(0, 1))
    jobs = []
    for k in range(6):
        jobs.append(run_linear(case, ps, sk, ("add", "sub", "ptadd")[k % 3],
                               1 + k % 2, ring=k % 2, tag=0x20 + k)[0])
    case.doorbell(0)
    case.doorbell(1)
    case.cycles(4000)
    if soft:
        # SOFT_RESET reads 1 from the write until the clear step ends
        case.write(REG_CTRL, CTRL_SOFT_RESET)
        case.poll(REG_CTRL, 0, CTRL_SOFT_RESET, 200_000)
        case.read(REG_STATUS, 0)
    else:
        case.line("reset", 10)
    case.read(REG_ID, D["BXM_ID_VALUE"])
    case.read(REG_CTRL, 0)
    case.read(D["BXM_REG_SLOT_STATUS"], 0, 0xFF)
    case.read(ring_reg(0, "HEAD"), 0)

    rerun_after_reset(case, ps, jobs)


# ----------------------------------------------------------------------------
# Malformed jobs
# ----------------------------------------------------------------------------
MALFORMED = ("range", "range_last", "range_pt", "param_psid", "param_logn",
             "param_level", "param_limbs_mix", "param_type", "slot", "crc",
             "bus_read_slverr", "bus_read_decerr_last", "bus_write_slverr",
             "bus_write_decerr_last", "limbs_zero", "limbs_high", "limbs_pt",
             "limbs_moddrop", "galois_even", "galois_range", "galois_key",
             "noise", "noise_edge", "ecc", "cmd_opcode", "cmd_reserved",
             "cmd_word5", "cmd_align", "cmd_high", "cmd_unused_key",
             "cmd_galois", "cmd_key_overlap", "cmd_key_overlap_hdr", "crc_key",
             "range_key")


def corrupt_ct_word(ct, poly, limb, position, value):
    bad = fhe.Ciphertext(ct.c0.copy(), ct.c1.copy(), ct.level, ct.est)
    (bad.c0 if poly == 0 else bad.c1)[limb, position] = value
    return bad


def place(case, ps, obj, kw):
    """Puts a ciphertext or plaintext, with a limb count override if asked."""
    kw = dict(kw)
    bad_l = kw.pop("limbs_override", None)
    if isinstance(obj, fhe.Plaintext):
        return case.put_pt(ps, obj, **kw)
    if bad_l is None:
        return case.put_ct(ps, obj, **kw)
    # Length and level follow the bad limb count so that only LIMBS applies
    body = np.zeros(2 * bad_l * ps.n, dtype=np.uint64)
    level = ps.L - bad_l if bad_l <= ps.L else 0
    return case.put_object(D["BXM_OBJ_CT"], ps, bad_l, level, body, obj.est,
                           **kw)


def malformed_job(case, ps, sk, kind, ring=0, tag=0x77, limbs=None,
                  pool=None):
    """Places the objects of one malformed job and submits it."""
    n = ps.n
    L = ps.L
    limbs = limbs or L
    if kind == "cmd_key_overlap_hdr":
        limbs = max(limbs, 2)
    a_ct = fresh_ct(case, ps, sk, limbs)
    b_ct = fresh_ct(case, ps, sk, limbs)
    op = "add"
    status = kind.split("_")[0]
    if status == "cmd":
        status = "malformed"
    a_kw, b_kw = {}, {}
    key_addr = 0
    galois = 0
    reserved = None
    opcode = None
    slot = 0
    est = 0
    windows = []
    a_obj, b_obj = a_ct, b_ct
    offset = {"a": 0, "b": 0, "key": 0, "res": 0}

    if kind == "range":
        a_obj = corrupt_ct_word(a_ct, 0, 0, 3, ps.q[0] + 5)
    elif kind == "range_last":
        b_obj = corrupt_ct_word(b_ct, 1, limbs - 1, n - 1, ps.q[limbs - 1])
    elif kind == "range_last_a":
        a_obj = corrupt_ct_word(a_ct, 1, limbs - 1, n - 1, ps.q[limbs - 1])
    elif kind == "range_pt":
        op = "ptadd"
        m = message(case, ps)
        m[n // 2] = ps.t
        b_obj = fhe.Plaintext(m)
    elif kind == "range_pt_last":
        op = "ptmul"
        m = message(case, ps)
        m[n - 1] = ps.t
        b_obj = fhe.Plaintext(m)
    elif kind == "param_psid":
        b_kw["psid"] = (ps.psid % 255) + 1
    elif kind == "param_logn":
        a_kw["logn"] = ps.logn - 1 if ps.logn > 12 else ps.logn + 1
    elif kind == "param_level":
        a_obj = fhe.Ciphertext(a_ct.c0, a_ct.c1, a_ct.level + 1, a_ct.est)
    elif kind == "param_limbs_mix":
        if limbs == 1:
            b_obj = fresh_ct(case, ps, sk, 2)
        else:
            b_obj = fresh_ct(case, ps, sk, limbs - 1)
    elif kind == "param_type":
        op = "ptadd"
        b_obj = b_ct
    elif kind == "slot":
        slot = 7
    elif kind == "crc":
        a_kw["crc_value"] = images.crc.crc32c_words(a_ct.body()) ^ 0x80000000
    elif kind.startswith("bus_read") or kind.startswith("bus_write"):
        status = "bus"
    elif kind in ("limbs_zero", "limbs_high"):
        bad_l = 0 if kind == "limbs_zero" else L + 1
        a_kw["limbs_override"] = bad_l
        b_kw["limbs_override"] = bad_l
    elif kind == "limbs_pt":
        op = "ptadd"
        b_obj = fhe.Plaintext(message(case, ps))
        b_kw["limbs"] = 2
    elif kind == "limbs_moddrop":
        op = "moddrop"
        a_obj = fresh_ct(case, ps, sk, 1)
        b_obj = None
    elif kind.startswith("galois"):
        op = "rotate"
        status = "galois"
        b_obj = None
        key_g = 5
        glk = fhe.galois_key(ps, sk, key_g, limbs, case.rng)
        key_addr, _ = case.put_key(ps, glk)
        galois = {"galois_even": 4, "galois_range": 2 * n + 1,
                  "galois_key": 7}[kind]
    elif kind == "noise":
        a_obj = fhe.Ciphertext(a_ct.c0, a_ct.c1, a_ct.level, 0xFF00)
        est, _ = fhe.estimate(ps, "add", limbs, a_obj.est, b_ct.est)
    elif kind == "noise_edge":
        k1, k2 = ps.noise_k(limbs, "add")
        top = ps.noise_limit(limbs) - k1
        a_obj = fhe.Ciphertext(a_ct.c0, a_ct.c1, a_ct.level, max(top, 0))
        est, ok = fhe.estimate(ps, "add", limbs, a_obj.est, b_ct.est)
        assert not ok
    elif kind == "ecc":
        pass
    elif kind == "cmd_opcode":
        opcode = 0x0F
    elif kind == "cmd_reserved":
        reserved = {0: 1 << 12}
    elif kind == "cmd_word5":
        reserved = {5: 1}
    elif kind == "cmd_align":
        offset["a"] = 8
    elif kind == "cmd_high":
        offset["b"] = 1 << 40
    elif kind == "cmd_unused_key":
        key_addr = 0x40
    elif kind == "cmd_galois":
        galois = 3
    elif kind in ("crc_key", "range_key", "range_key_last"):
        op = "rotate"
        b_obj = None
        galois = 2 * n - 1
        glk = fhe.galois_key(ps, sk, galois, limbs, case.rng)
        key_kw = {}
        if kind == "crc_key":
            key_kw["crc_value"] = images.crc.crc32c_words(glk.body()) ^ 0x4
        elif kind == "range_key_last":
            # Last word of the key, target q_(l-1), set to that modulus
            glk.rows[limbs, limbs - 1, 1, n - 1] = ps.q[limbs - 1]
        else:
            # P residue of the last digit, component 1, last word
            glk.rows[0, limbs - 1, 1, n - 1] = ps.P
        key_addr, key_len = case.put_key(ps, glk, **key_kw)
    elif kind.startswith("cmd_key_overlap"):
        op = "rotate"
        b_obj = None
        glk = fhe.galois_key(ps, sk, 3, limbs, case.rng)
        key_addr, _ = case.put_key(ps, glk)
        galois = 3
    else:
        raise ValueError(kind)

    a_addr, a_len = place(case, ps, a_obj, a_kw)
    b_addr = 0
    b_len = 0
    if b_obj is not None:
        b_addr, b_len = place(case, ps, b_obj, b_kw)
    r_limbs = max(limbs, 1)
    if kind == "cmd_key_overlap":
        r_addr = key_addr + 4096
    elif kind == "cmd_key_overlap_hdr":
        # Clear of the key range for l = 1, inside it for the real l
        r_addr = key_addr + 64 + 32 * n
    else:
        r_addr = case.put_result(r_limbs, n)

    if kind == "bus_read_slverr":
        windows.append((a_addr + 64, a_addr + 128, "slverr", "read"))
    elif kind == "bus_read_decerr_last":
        windows.append((b_addr + b_len - 64, b_addr + b_len, "decerr", "read"))
    elif kind == "bus_write_slverr":
        windows.append((r_addr + 64, r_addr + 128, "slverr", "write"))
    elif kind == "bus_write_decerr_last":
        end = r_addr + 64 + 16 * r_limbs * n
        windows.append((end - 64, end, "decerr", "write"))

    words_moved = 6 * limbs * n
    extra = 1_500_000 if op == "rotate" else 0
    job = case.job(ring, op, slot, tag, a=a_addr + offset["a"],
                   b=b_addr + offset["b"], key=key_addr, result=r_addr,
                   galois=galois, status=status, est=est,
                   timeout=case.timeout_for(words_moved, extra),
                   reserved=reserved,
                   opcode=opcode)
    if not kind.startswith("cmd_key_overlap"):
        case.expect_zero_header(job)

    # Detection events
    state = case.rings[ring]
    command_end = state["base"] + 64 * (job.index % state["size"]) + 56
    headers = [a_addr + 56]
    if b_obj is not None:
        headers.append(b_addr + 56)
    if key_addr and (kind == "cmd_key_overlap_hdr" or not kind.startswith("cmd")):
        headers.append(key_addr + 56)
    if kind == "range":
        events = [("watch", a_addr + 64 + 8 * 3)]
    elif kind == "range_last":
        events = [("watch", b_addr + b_len - 8)]
    elif kind == "range_last_a":
        events = [("watch", a_addr + a_len - 8)]
    elif kind == "range_pt":
        events = [("watch", b_addr + 64 + 8 * (n // 2))]
    elif kind == "range_pt_last":
        events = [("watch", b_addr + b_len - 8)]
    elif kind == "range_key":
        word = np.ravel_multi_index((0, limbs - 1, 1, n - 1), glk.rows.shape)
        events = [("watch", key_addr + 64 + 8 * int(word))]
    elif kind == "range_key_last":
        events = [("watch", key_addr + key_len - 8)]
    elif kind == "crc":
        events = [("watch", a_addr + a_len - 8)]
    elif kind == "crc_key":
        events = [("watch", key_addr + key_len - 8)]
    elif kind == "bus_read_slverr":
        events = [("watch", a_addr + 64)]
    elif kind == "bus_read_decerr_last":
        events = [("watch", b_addr + b_len - 64)]
    elif kind == "bus_write_slverr":
        events = [("watch_b", r_addr + 64)]
    elif kind == "bus_write_decerr_last":
        events = [("watch_b", r_addr + 64 + 16 * r_limbs * n - 64)]
    elif kind == "ecc":
        # The flip is not on the bus. Both operand bodies are in before the
        # add reads the row back, so their last beats give an upper bound.
        events = [("watch", a_addr + a_len - 8), ("watch", b_addr + b_len - 8)]
    elif kind in ("slot", "galois_even", "galois_range") or (
            status == "malformed" and kind != "cmd_key_overlap_hdr"):
        # Decided from the command and its slot as the command arrives
        events = [("watch", command_end)]
    else:
        # Header read order is not fixed, so every header gets a bound and
        # the latest one is the detection event
        events = [("watch", address) for address in headers]
    job.events = [("%s_%d_%d_%d" % (kind, ring, job.index, k), command, address)
                  for k, (command, address) in enumerate(events)]
    return job, windows


def watch_events(case, job):
    for name, command, address in getattr(job, "events", ()):
        case.line(command, name, "%x" % address)


def bound_events(case, job):
    for name, _, _ in getattr(job, "events", ()):
        case.line("bound", name, "%x" % job.cpl, 20000)


def case_malformed(case, kind, largest=False):
    if kind == "ecc" or largest:
        n = 1 << case.cfg["logn_max"]
        limbs = case.cfg["lmax"]
    else:
        n = 4096
        limbs = min(2, case.cfg["lmax"])
    ps = new_params(case, n, limbs=limbs)
    sk = start(case, ps)
    bad, windows = malformed_job(case, ps, sk, kind, limbs=limbs)
    for lo, hi, kind_name, direction in windows:
        case.line("error_window", "%x" % lo, "%x" % hi, kind_name, direction)
    watch_events(case, bad)
    case.doorbell(0)
    if kind == "ecc":
        # Both flips land in one word of the first LP after its ingest and
        # well before the add reads it back
        case.cycles(12_000)
        case.line("ecc_flip", 5, 10, 3)
        case.line("ecc_flip", 5, 10, 17)
    case.finish(bad)
    bound_events(case, bad)
    if windows:
        case.line("error_clear")

    # A good job afterwards must be unaffected
    good, _ = run_linear(case, ps, sk, "add", limbs, tag=0x78)
    case.doorbell(0)
    case.finish(good)


def case_malformed_behind_long_job(case):
    n = 1 << case.cfg["logn_max"]
    ps = new_params(case, n)
    sk = start(case, ps)
    long_job, _ = run_linear(case, ps, sk, "add", ps.L, tag=1)
    a_ct = fresh_ct(case, ps, sk, 1)
    bad_a = corrupt_ct_word(a_ct, 0, 0, 9, ps.q[0] + 1)
    a_addr, _ = case.put_ct(ps, bad_a)
    b_addr, _ = case.put_ct(ps, fresh_ct(case, ps, sk, 1))
    r_addr = case.put_result(1, n)
    bad = case.job(0, "add", 0, 2, a=a_addr, b=b_addr, result=r_addr,
                   status="range", timeout=long_job.timeout)
    case.expect_zero_header(bad)
    c_ct = fresh_ct(case, ps, sk, 1)
    crc_bad = images.crc.crc32c_words(c_ct.body()) ^ 1
    c_addr, c_len = case.put_ct(ps, c_ct, crc_value=crc_bad)
    d_addr, _ = case.put_ct(ps, fresh_ct(case, ps, sk, 1))
    r2_addr = case.put_result(1, n)
    bad2 = case.job(0, "add", 0, 3, a=d_addr, b=c_addr, result=r2_addr,
                    status="crc", timeout=long_job.timeout)
    case.expect_zero_header(bad2)
    case.line("watch", "range_word", "%x" % (a_addr + 64 + 8 * 9))
    case.line("watch", "crc_end", "%x" % (c_addr + c_len - 8))
    case.doorbell(0)
    case.finish(bad)
    case.line("bound", "range_word", "%x" % bad.cpl, 20000)
    case.finish(bad2)
    case.line("bound", "crc_end", "%x" % bad2.cpl, 20000)
    case.finish(long_job)


def case_stream(case, jobs_total, ops=("add", "sub", "ptadd")):
    limbs_max = min(2, case.cfg["lmax"])
    ps = new_params(case, 4096, limbs=limbs_max)
    size_log2 = 1
    while (1 << size_log2) < jobs_total // 4 + 2:
        size_log2 += 1
    sk = start(case, ps, rings=(0, 1, 2, 3), size_log2=size_log2,
               latency=(20, 400))
    case.line("reorder", 1)
    case.line("backpressure", 10)
    compute_kinds = ("crc_key", "range_key")
    kinds = [k for k in MALFORMED if k != "ecc" and not k.startswith("bus_write")
             and (k not in compute_kinds or "rotate" in ops)]
    pending = []
    windows = []
    for k in range(jobs_total):
        ring = k % 4
        tag = k & 0xFFFF
        if case.rng.random() < 0.3:
            kind = kinds[case.rng.integers(len(kinds))]
            job, win = malformed_job(case, ps, sk, kind, ring=ring, tag=tag,
                                        limbs=int(case.rng.integers(1, limbs_max + 1)))
            windows += win
            watch_events(case, job)
        else:
            op = ops[case.rng.integers(len(ops))]
            limbs = int(case.rng.integers(1, limbs_max + 1))
            if op in ("add", "sub", "ptadd"):
                job, _ = run_linear(case, ps, sk, op, limbs, ring=ring, tag=tag)
            else:
                job = stream_heavy(case, ps, sk, op, limbs, ring, tag)
        pending.append(job)
    for lo, hi, kind_name, direction in windows:
        case.line("error_window", "%x" % lo, "%x" % hi, kind_name, direction)
    batch = 8
    posted = 0
    while posted < len(pending):
        for ring in range(4):
            state = case.rings[ring]
            state_jobs = [j for j in pending[:posted + 4 * batch] if j.ring == ring]
            if state_jobs:
                case.write(ring_reg(ring, "TAIL"),
                           (max(j.index for j in state_jobs) + 1) % state["size"])
        posted += 4 * batch
        case.cycles(2000)
    for job in pending:
        case.finish(job)
        bound_events(case, job)


def stream_heavy(case, ps, sk, op, limbs, ring, tag):
    a_ct = fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_addr = key_addr = galois = 0
    if op == "ptmul":
        pt = fhe.Plaintext(message(case, ps))
        b_addr, _ = case.put_pt(ps, pt)
        res = fhe.op_ptmul(ps, a_ct, pt)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    elif op == "moddrop" and limbs >= 2:
        res = fhe.op_moddrop(ps, a_ct)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    elif op == "rotate":
        galois = int(case.rng.integers(0, ps.n)) * 2 + 1
        glk = fhe.galois_key(ps, sk, galois, limbs, case.rng)
        key_addr, _ = case.put_key(ps, glk)
        res = fhe.op_rotate(ps, a_ct, galois, glk)
        est, ok = fhe.estimate(ps, op, limbs, a_ct.est)
    else:
        b_ct = fresh_ct(case, ps, sk, limbs)
        b_addr, _ = case.put_ct(ps, b_ct)
        res = fhe.op_add(ps, a_ct, b_ct)
        est, ok = fhe.estimate(ps, "add", limbs, a_ct.est, b_ct.est)
        op = "add"
    res.est = est
    r_addr = case.put_result(res.limbs, ps.n)
    job = case.job(ring, op, 0, tag, a=a_addr, b=b_addr, key=key_addr,
                   result=r_addr, galois=galois,
                   status="ok" if ok else "noise", est=est,
                   timeout=case.timeout_for(6 * limbs * ps.n, 1_500_000))
    if ok:
        case.expect_result(job, ps, res)
    return job


# ----------------------------------------------------------------------------
# Second-review and reset cases
# ----------------------------------------------------------------------------
def expect_object(case, ps, address, ct, label):
    """Expected image of a ciphertext left in place at address."""
    memory = Memory()
    memory.put(address, images.header(D["BXM_OBJ_CT"], ps.psid, ps.logn,
                                      ct.limbs, ct.level, ct.body(), ct.est))
    memory.put(address + 64, ct.body())
    name = "expect_%s_%s.hex" % (case.name, label)
    case.expects[name] = memory
    return name


def expect_pending(case, job, label):
    """Expected all-zero completion entry of a job that has not ended yet."""
    memory = Memory()
    memory.put(job.cpl, np.zeros(2, dtype=np.uint64))
    name = "expect_%s_%s.hex" % (case.name, label)
    case.expects[name] = memory
    return name


def linear_into(case, ps, sk, op, limbs, result, ring=0, slot=0, tag=1,
                barrier=0, a_ct=None, a_addr=None):
    """Add or subtract with a given result address and operand A."""
    a_ct = a_ct or fresh_ct(case, ps, sk, limbs)
    if a_addr is None:
        a_addr, _ = case.put_ct(ps, a_ct)
    b_ct = fresh_ct(case, ps, sk, limbs)
    b_addr, _ = case.put_ct(ps, b_ct)
    res = (fhe.op_add if op == "add" else fhe.op_sub)(ps, a_ct, b_ct)
    res.est, ok = fhe.estimate(ps, op, limbs, a_ct.est, b_ct.est)
    assert ok
    job = case.job(ring, op, slot, tag, a=a_addr, b=b_addr, result=result,
                   barrier=barrier, est=res.est,
                   timeout=case.timeout_for(6 * limbs * ps.n))
    case.expect_result(job, ps, res)
    return job, res


def result_end(address, limbs, n):
    return address + 64 + 16 * limbs * n


def wb_watch(case, name, address, limbs, n, cpl=0):
    case.line("wb_watch", name, "%x" % address,
              "%x" % result_end(address, limbs, n), "%x" % cpl)


def case_c1_result_is_operand(case):
    n = 4096
    limbs = min(2, case.cfg["lmax"])
    ps = new_params(case, n, limbs=limbs)
    sk = start(case, ps)

    # Range error on the last word of B, result over A
    a_ct = fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_ct = corrupt_ct_word(fresh_ct(case, ps, sk, limbs), 1, limbs - 1,
                           n - 1, ps.q[limbs - 1])
    b_addr, b_len = case.put_ct(ps, b_ct)
    bad = case.job(0, "add", 0, 0x31, a=a_addr, b=b_addr, result=a_addr,
                   status="range", timeout=case.timeout_for(6 * limbs * n))
    bad.expect = expect_object(case, ps, a_addr, a_ct, "a_untouched")
    wb_watch(case, "a_in_place", a_addr, limbs, n, bad.cpl)
    case.line("watch", "range_word", "%x" % (b_addr + b_len - 8))
    case.doorbell(0)
    case.finish(bad)
    case.line("bound", "range_word", "%x" % bad.cpl, 20000)
    case.line("wb_expect", "a_in_place", 0)

    # The same add with a good B overwrites A with the sum
    good, _ = linear_into(case, ps, sk, "add", limbs, a_addr, tag=0x32,
                          a_ct=a_ct, a_addr=a_addr)
    wb_watch(case, "a_in_place", a_addr, limbs, n, good.cpl)
    case.doorbell(0)
    case.finish(good)
    case.line("wb_expect", "a_in_place", 1)


def case_c1_reused_result(case):
    n = 8192
    limbs = min(2, case.cfg["lmax"])
    ps = new_params(case, n, limbs=limbs)
    sk = start(case, ps, rings=(0, 1))

    # Second job overwrites a valid result, posted after the first ends
    shared = case.put_result(limbs, n)
    first, _ = linear_into(case, ps, sk, "add", limbs, shared, tag=0x11)
    wb_watch(case, "sequential", shared, limbs, n, first.cpl)
    case.doorbell(0)
    case.finish(first)
    case.line("wb_expect", "sequential", 1)
    second, _ = linear_into(case, ps, sk, "sub", limbs, shared, tag=0x12)
    wb_watch(case, "sequential", shared, limbs, n, second.cpl)
    case.doorbell(0)
    case.finish(second)
    case.line("wb_expect", "sequential", 1)

    # Two jobs in flight with one result, the younger's result stays
    shared = case.put_result(limbs, n)
    older, _ = linear_into(case, ps, sk, "add", limbs, shared, ring=0,
                           tag=0x13)
    older.expect = None
    younger, _ = linear_into(case, ps, sk, "sub", limbs, shared, ring=1,
                             tag=0x14)
    wb_watch(case, "in_flight", shared, limbs, n, younger.cpl)
    case.doorbell(0)
    case.cycles(20)
    case.doorbell(1)
    case.finish(older)
    case.finish(younger)
    case.line("wb_expect", "in_flight", 2)


def case_c2_shared_tag(case):
    n = 1 << case.cfg["logn_max"]
    ps = new_params(case, n)
    sk = start(case, ps, rings=(0, 1))
    tag = 0x5A5A
    older, _ = run_linear(case, ps, sk, "add", ps.L, ring=0, tag=tag)

    a_ct = fresh_ct(case, ps, sk, 1)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_ct = corrupt_ct_word(fresh_ct(case, ps, sk, 1), 1, 0, n - 1, ps.q[0])
    b_addr, b_len = case.put_ct(ps, b_ct)
    r_addr = case.put_result(1, n)
    younger = case.job(1, "add", 0, tag, a=a_addr, b=b_addr, result=r_addr,
                       status="range", timeout=older.timeout)
    case.expect_zero_header(younger)
    case.line("watch", "range_word", "%x" % (b_addr + b_len - 8))

    case.doorbell(0)
    case.cycles(20)
    case.doorbell(1)
    both = (1 << D["BXM_STATUS_JOB0"]) | (1 << D["BXM_STATUS_JOB1"])
    case.poll(REG_STATUS, both, both, 50_000)
    case.finish(younger)
    case.line("bound", "range_word", "%x" % younger.cpl, 20000)

    # The abort must land while the older job still runs
    case.line("expect_mem", expect_pending(case, older, "older_pending"))
    case.finish(older)


def case_c3_wait_on_abort(case, by):
    n = 8192
    limbs = min(2, case.cfg["lmax"])
    ps = new_params(case, n, limbs=limbs)
    sk = start(case, ps, rings=(0, 1))

    # Job A fails its CRC check at the end of its last body
    a_ct = fresh_ct(case, ps, sk, limbs)
    a_addr, _ = case.put_ct(ps, a_ct)
    b_ct = fresh_ct(case, ps, sk, limbs)
    b_addr, b_len = case.put_ct(
        ps, b_ct, crc_value=images.crc.crc32c_words(b_ct.body()) ^ 0x100)
    r_addr = case.put_result(limbs, n)
    old_ct = None
    if by == "overlap":
        # A's result buffer holds a valid ciphertext that B reads
        old_ct = fresh_ct(case, ps, sk, limbs)
        case.mem.put(r_addr, images.header(D["BXM_OBJ_CT"], ps.psid, ps.logn,
                                           limbs, old_ct.level, old_ct.body(),
                                           old_ct.est))
        case.mem.put(r_addr + 64, old_ct.body())
    aborted = case.job(0, "add", 0, 0x61, a=a_addr, b=b_addr, result=r_addr,
                       status="crc", timeout=case.timeout_for(6 * limbs * n))
    if by == "overlap":
        aborted.expect = expect_object(case, ps, r_addr, old_ct, "a_untouched")
    else:
        case.expect_zero_header(aborted)
    wb_watch(case, "aborted", r_addr, limbs, n, aborted.cpl)

    # Job B waits for A by its barrier flag or by reading A's result
    if by == "overlap":
        waiting, _ = linear_into(case, ps, sk, "add", limbs,
                                 case.put_result(limbs, n), ring=1, tag=0x62,
                                 a_ct=old_ct, a_addr=r_addr)
        first_read = r_addr
    else:
        c_ct = fresh_ct(case, ps, sk, limbs)
        c_addr, _ = case.put_ct(ps, c_ct)
        waiting, _ = linear_into(case, ps, sk, "add", limbs,
                                 case.put_result(limbs, n), ring=1, tag=0x62,
                                 barrier=1, a_ct=c_ct, a_addr=c_addr)
        first_read = c_addr
    waiting.timeout = 2 * aborted.timeout
    case.line("watch", "crc_end", "%x" % (b_addr + b_len - 8))
    case.line("watch", "waiting_first", "%x" % first_read)

    case.doorbell(0)
    case.cycles(20)
    case.doorbell(1)
    case.finish(aborted)
    case.line("bound", "crc_end", "%x" % aborted.cpl, 20000)
    case.finish(waiting)
    case.line("order", "crc_end", "waiting_first")
    case.line("wb_expect", "aborted", 0)


def case_c4_slot_reload(case):
    slot = 3
    n = 1 << case.cfg["logn_max"]
    old_ps = new_params(case, n)
    sk = start(case, old_ps, slot=slot, rings=(0, 1))
    long_job, _ = run_linear(case, old_ps, sk, "add", old_ps.L, ring=0,
                             slot=slot, tag=0x41)

    # New contents: other moduli, N and parameter set ID
    new_ps = params.ParamSet(4096, min(2, case.cfg["lmax"]), T_DEFAULT,
                             psid=(old_ps.psid + 100) % 256,
                             seed=case.seed + 1)
    new_sk = fhe.SecretKey(new_ps, case.rng)
    body = new_ps.image
    param_addr = case.alloc(64 + 8 * body.size)
    case.mem.put(param_addr, images.header(D["BXM_OBJ_PARAM"], new_ps.psid,
                                           new_ps.logn, new_ps.L, 0, body))
    case.mem.put(param_addr + 64, body)
    new_job, _ = run_linear(case, new_ps, new_sk, "add", new_ps.L, ring=1,
                            slot=slot, tag=0x42)

    case.doorbell(0)
    case.cycles(3000)
    case.write(D["BXM_REG_SLOT_INDEX"], slot)
    case.write(D["BXM_REG_SLOT_ADDR_LO"], param_addr & 0xFFFFFFFF)
    case.write(D["BXM_REG_SLOT_ADDR_HI"], param_addr >> 32)
    case.write(D["BXM_REG_SLOT_CTRL"], 1)
    # The load holds off while the long job runs on the old contents
    case.read(D["BXM_REG_SLOT_STATUS"], SLOT_BUSY | (1 << slot),
              SLOT_BUSY | (1 << slot))
    case.doorbell(1)
    case.finish(long_job)
    case.poll(D["BXM_REG_SLOT_STATUS"],
              (LOAD["ok"] << SLOT_RESULT_LOW) | (1 << slot),
              (0xF << SLOT_RESULT_LOW) | SLOT_BUSY | (1 << slot), 200_000)
    case.finish(new_job)


def case_r7_first_access(case, soft):
    n = 8192
    limbs = min(2, case.cfg["lmax"])
    ps = new_params(case, n, limbs=limbs)
    sk = start(case, ps, rings=(0, 1))
    for k in range(4):
        run_linear(case, ps, sk, ("add", "sub")[k % 2], limbs, ring=k % 2,
                   tag=0x70 + k)
    case.doorbell(0)
    case.doorbell(1)
    case.cycles(1500)
    case.line("expect_reads", 1)

    # Ring 2 base written in the first cycle after the reset, ID read with it
    ring = 2
    base = RING_MEM + RING_STRIDE * ring
    access = ("%x" % ring_reg(ring, "BASE_LO"), "%x" % (base & 0xFFFFFFFF),
              "%x" % REG_ID, "%x" % D["BXM_ID_VALUE"], "ffffffff")
    if soft:
        case.line("soft_reset_then_write", 200_000, *access)
        case.poll(REG_CTRL, 0, CTRL_SOFT_RESET, 1000)
    else:
        case.line("reset_then_write", 10, *access)
    case.read(ring_reg(ring, "BASE_LO"), base & 0xFFFFFFFF)
    case.read(REG_CTRL, 0)
    case.read(REG_STATUS, 0)
    case.read(D["BXM_REG_SLOT_STATUS"], 0, 0xFF)

    # Rest of ring 2 by hand, so its base comes only from the first access
    case.cq_set = 1
    size_log2 = 6
    cq = CQ_MEM + CQ_SET_STRIDE * case.cq_set + CQ_STRIDE * ring
    case.mem.put(cq, np.zeros(2 << size_log2, dtype=np.uint64))
    case.write(ring_reg(ring, "BASE_HI"), base >> 32)
    case.write(ring_reg(ring, "SIZE_LOG2"), size_log2)
    case.write(ring_reg(ring, "CQ_LO"), cq & 0xFFFFFFFF)
    case.write(ring_reg(ring, "CQ_HI"), cq >> 32)
    case.rings[ring] = {"base": base, "cq": cq, "size": 1 << size_log2,
                        "count": 0, "posted": 0, "commands": []}
    case.load_slot(0, ps)
    case.enable()
    job, _ = run_linear(case, ps, sk, "add", limbs, ring=ring, tag=0x7F)
    case.doorbell(ring)
    case.finish(job)


def case_r9_reordered_writes(case):
    ps = new_params(case, 8192, limbs=2)
    sk = start(case, ps, rings=(0, 1), latency=(20, 400))
    case.line("reorder", 1)
    case.line("backpressure", 10)
    first, res = run_linear(case, ps, sk, "add", 2, ring=0, tag=0xA)
    c_ct = fresh_ct(case, ps, sk, 2)
    c_addr, _ = case.put_ct(ps, c_ct)
    second_res = fhe.op_add(ps, res, c_ct)
    est, ok = fhe.estimate(ps, "add", 2, res.est, c_ct.est)
    assert ok
    second_res.est = est
    r_addr = case.put_result(2, ps.n)
    second = case.job(1, "add", 0, 0xB, a=first.result, b=c_addr,
                      result=r_addr, est=est, timeout=first.timeout * 2)
    case.expect_result(second, ps, second_res)
    wb_watch(case, "first", first.result, 2, ps.n, first.cpl)
    wb_watch(case, "second", r_addr, 2, ps.n, second.cpl)
    case.doorbell(0)
    case.doorbell(1)
    case.finish(second)
    case.finish(first)
    case.line("wb_expect", "first", 1)
    case.line("wb_expect", "second", 1)


REVIEW_CASES = {
    "c1_result_is_operand": case_c1_result_is_operand,
    "c1_reused_result": case_c1_reused_result,
    "c2_shared_tag": case_c2_shared_tag,
    "c3_wait_on_abort_barrier": lambda case: case_c3_wait_on_abort(case, "barrier"),
    "c3_wait_on_abort_overlap": lambda case: case_c3_wait_on_abort(case, "overlap"),
    "c4_slot_reload": case_c4_slot_reload,
    "r7_reset_first_access": lambda case: case_r7_first_access(case, False),
    "r7_soft_reset_first_access": lambda case: case_r7_first_access(case, True),
    "r9_reordered_writes": case_r9_reordered_writes,
}


# ----------------------------------------------------------------------------
# Registry
# ----------------------------------------------------------------------------
def names(build):
    cfg = BUILDS[build]
    out = ["slot_load_good", "slot_load_bad_crc", "slot_load_bad_field",
           "slot_load_bad_field_l", "slot_load_bad_barrett",
           "slot_load_upper_bits", "four_rings_irq", "two_in_flight",
           "dependent_other_ring", "barrier", "reset_mid_traffic",
           "soft_reset_mid_traffic", "malformed_behind_long_job", "stream",
           "stream_all"]
    out += ["mal_" + k for k in MALFORMED]
    out += list(REVIEW_CASES)
    out += stream.names(build)
    for op in ("add", "sub", "ptadd", "ptmul", "ctmul", "rotate", "moddrop"):
        for logn in range(12, cfg["logn_max"] + 1):
            for limbs in range(1 if op != "moddrop" else 2, cfg["lmax"] + 1):
                out.append("%s_n%d_l%d" % (op, 1 << logn, limbs))
    from . import classes, corners, kills, meets, pairs, regs, resets
    return (out + corners.names(build) + classes.names(build)
            + kills.names(build) + meets.names(build) + pairs.names(build)
            + resets.names(build) + regs.names(build))


def generate(name, build, seed):
    from . import classes, corners, kills, meets, pairs, regs, resets
    if name in stream.CASES:
        return stream.generate(name, build, seed)
    if name in regs.CASES:
        return regs.generate(name, build, seed)
    case = Case(name, build, seed)
    cfg = case.cfg
    for generators in (corners.GENERATORS, classes.GENERATORS,
                       kills.GENERATORS, meets.GENERATORS, pairs.GENERATORS,
                       resets.GENERATORS):
        if name in generators:
            generators[name](case)
            return case
    # An optional _t<t> picks the plaintext modulus. A small t leaves noise
    # budget for a multiply at two limbs.
    match = re.match(r"^(add|sub|ptadd|ptmul|ctmul|rotate|moddrop)_n(\d+)_l(\d+)(?:_g(\d+))?"
                     r"(?:_t(\d+))?(?:_(rb|reorder))?(?:_seed\d+)?$", name)
    if match:
        n = int(match.group(2))
        limbs = int(match.group(3))
        if n > (1 << cfg["logn_max"]) or limbs > cfg["lmax"] or n < 4096:
            raise SystemExit("case %s is outside the %s build" % (name, build))
        galois = int(match.group(4)) if match.group(4) else None
        t = int(match.group(5)) if match.group(5) else T_DEFAULT
        case_op(case, match.group(1), n, limbs, galois, match.group(6), t)
    elif name == "slot_load_upper_bits":
        case_slot_load_upper_bits(case)
    elif name.startswith("slot_load_"):
        case_slot_load(case, name[len("slot_load_"):])
    elif name.startswith("mal_") and name[4:] in MALFORMED:
        case_malformed(case, name[4:])
    elif name == "four_rings_irq":
        case_four_rings_irq(case)
    elif name == "two_in_flight":
        case_two_in_flight(case)
    elif name == "dependent_other_ring":
        case_dependent_other_ring(case)
    elif name == "barrier":
        case_barrier(case)
    elif name == "reset_mid_traffic":
        reset_case(case, soft=False)
    elif name == "soft_reset_mid_traffic":
        reset_case(case, soft=True)
    elif name == "malformed_behind_long_job":
        case_malformed_behind_long_job(case)
    elif name in REVIEW_CASES:
        REVIEW_CASES[name](case)
    elif name == "stream":
        case_stream(case, 200)
    elif name == "stream_all":
        case_stream(case, 200, ops=("add", "sub", "ptadd", "ptmul", "rotate",
                                    "moddrop"))
    else:
        raise SystemExit("unknown case %s (see --list)" % name)
    return case


def main(argv=None):
    parser = argparse.ArgumentParser(prog="bxm_model.cases")
    parser.add_argument("name", nargs="?")
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args(argv)
    if args.list:
        print("\n".join(names(args.build)))
        return 0
    if not args.name or not args.out:
        parser.error("NAME and --out are required")
    case = generate(args.name, args.build, args.seed)
    case.write_folder(args.out)
    print("%s: %d jobs, %d script lines" % (args.name, len(case.jobs),
                                           len(case.script)))
    return 0


from . import stream  # noqa: E402  (stream builds on the helpers above)

if __name__ == "__main__":
    sys.exit(main())
