# ============================================================================
# pairs.py : malformed classes found together
# ============================================================================
import numpy as np

from . import cases as base
from . import fhe, images

D = base.D

PAIR_L = 2
UNLOADED_SLOT = 7
ONE_LIMB_SLOT = 1
HIGH_NOISE = 0xFF00
KEY_G = 5
RANGE_WORD = 3
CRC_FLIP = 0x20
PAIR_EXTRA = 1_500_000
PAIR_RINGS = (0, 1, 2, 3)
ECC_FLIP_CYCLE = 12_000
ECC_BANK = 5
ECC_BITS = (3, 17)
ORDER_FLIP_DELAY = 16


class Pairs:
    """Objects and jobs of one class-pair case on the rings in turn."""

    def __init__(self, case, ps, sk):
        self.case = case
        self.ps = ps
        self.sk = sk
        self.jobs = []
        self.windows = []

    # Objects
    def ct(self, limbs=PAIR_L, est=None, crc_flip=False, corrupt=None, **kw):
        ct = base.fresh_ct(self.case, self.ps, self.sk, limbs)
        if est is not None:
            ct = fhe.Ciphertext(ct.c0, ct.c1, ct.level, est)
        if corrupt is not None:
            poly, limb, position, value = corrupt
            ct = base.corrupt_ct_word(ct, poly, limb, position, value)
        if crc_flip:
            kw["crc_value"] = images.crc.crc32c_words(ct.body()) ^ CRC_FLIP
        return self.case.put_ct(self.ps, ct, **kw)

    def no_limbs(self, obj_type, level, galois=0):
        """A header that claims no limbs, with an empty body."""
        address, _ = self.case.put_object(obj_type, self.ps, 0, level,
                                          np.zeros(0), galois=galois)
        return address

    def glk(self, key_g, **kw):
        key = fhe.galois_key(self.ps, self.sk, key_g, PAIR_L, self.case.rng)
        return self.case.put_key(self.ps, key, **kw)

    # Jobs
    def post(self, label, op, status, events, slot=0, a=0, b=0, key=0,
             galois=0, reserved=None, est=0, result=None, limbs=PAIR_L,
             header_check=True):
        ring = PAIR_RINGS[len(self.jobs) % len(PAIR_RINGS)]
        if result is None:
            result = self.case.put_result(limbs, self.ps.n)
        tag = 0x600 + len(self.jobs)
        job = self.case.job(ring, op, slot, tag, a=a, b=b, key=key,
                            result=result, galois=galois, status=status,
                            est=est, reserved=reserved,
                            timeout=self.case.timeout_for(
                                6 * limbs * self.ps.n, PAIR_EXTRA))
        if header_check:
            self.case.expect_zero_header(job)
        job.label = label
        state = self.case.rings[ring]
        entry = state["base"] + 64 * (job.index % state["size"])
        resolved = []
        for kind, address in events:
            if kind == "command":
                resolved.append(("watch", entry + 56))
            elif kind == "fetch":
                resolved.append(("watch", entry))
            elif kind == "read_error":
                resolved.append(("watch", address))
            else:
                resolved.append(("watch", address + 56))
        job.events = [("%s_%d" % (label, k), command, address)
                      for k, (command, address) in enumerate(resolved)]
        self.jobs.append(job)
        return job


def case_class_pairs(case):
    """Pairs of classes that are adjacent in the priority, one job each.

    Every job carries two faults and must report the class that the
    priority names, with no result header, within 20,000 cycles of the
    event of that class. Reads come back in order, so the last beat of a
    body is also the last beat to arrive.
    """
    n = 4096
    ps = base.new_params(case, n, limbs=PAIR_L)
    drop_ps = base.new_params(case, n, limbs=1, psid=(ps.psid % 250) + 3)
    sk = base.start(case, ps, rings=PAIR_RINGS, latency=(200, 200))
    case.load_slot(ONE_LIMB_SLOT, drop_ps)
    pairs = Pairs(case, ps, sk)
    beat = case.cfg["axi_dw"] // 8
    wrong_psid = (ps.psid % 255) + 1
    g = 2 * n - 1

    # Command check
    job = pairs.post("fetch_bus_slot", "add", "bus", [("fetch", 0)],
                     slot=UNLOADED_SLOT, a=pairs.ct()[0], b=pairs.ct()[0])
    job.tag = 0
    state = case.rings[job.ring]
    entry = state["base"] + 64 * (job.index % state["size"])
    pairs.windows.append((entry, entry + 64, "slverr", "read"))

    pairs.post("slot_galois", "rotate", "slot", [("command", 0)],
               slot=UNLOADED_SLOT, a=pairs.ct()[0], key=pairs.glk(g)[0],
               galois=4)
    pairs.post("slot_malformed", "add", "slot", [("command", 0)],
               slot=UNLOADED_SLOT, a=pairs.ct()[0], b=pairs.ct()[0],
               reserved={0: 1 << 12})
    pairs.post("malformed_limbs", "moddrop", "malformed", [("command", 0)],
               slot=ONE_LIMB_SLOT, a=pairs.ct()[0], reserved={5: 1})
    pairs.post("malformed_galois", "rotate", "malformed", [("command", 0)],
               a=pairs.ct()[0], key=pairs.glk(g)[0], galois=4,
               reserved={6: 1 << 9})

    # Command check ahead of the header stage
    pairs.post("limbs_param", "moddrop", "limbs", [("command", 0)],
               slot=ONE_LIMB_SLOT, a=pairs.ct(psid=wrong_psid)[0])
    pairs.post("galois_param", "rotate", "galois", [("command", 0)],
               a=pairs.ct(psid=wrong_psid)[0], key=pairs.glk(g)[0],
               galois=2 * n + 1)

    # Header stage, lowest code of the classes found. The result lies inside
    # the key body, so its header is not expected to read zero.
    a_addr = pairs.ct(psid=wrong_psid)[0]
    key_addr = pairs.glk(g)[0]
    pairs.post("overlap_param", "rotate", "malformed",
               [("header", a_addr), ("header", key_addr)], a=a_addr,
               key=key_addr, galois=g, result=key_addr + 64 + 32 * n,
               header_check=False)

    a_addr = pairs.ct(psid=wrong_psid)[0]
    b_addr = pairs.ct()[0]
    pairs.windows.append((b_addr, b_addr + 64, "slverr", "read"))
    pairs.post("bus_param", "add", "bus", [("read_error", b_addr)],
               a=a_addr, b=b_addr)

    a_addr = case.put_object(D["BXM_OBJ_CT"], ps, 0, PAIR_L,
                                   np.zeros(0), psid=wrong_psid)[0]
    b_addr = pairs.no_limbs(D["BXM_OBJ_CT"], PAIR_L)
    pairs.post("param_limbs", "add", "param",
               [("header", a_addr), ("header", b_addr)], a=a_addr, b=b_addr)

    a_addr = pairs.no_limbs(D["BXM_OBJ_CT"], 0)
    b_addr = pairs.no_limbs(D["BXM_OBJ_CT"], 0)
    pairs.post("level_limbs", "add", "limbs",
               [("header", a_addr), ("header", b_addr)], a=a_addr, b=b_addr)

    a_addr = pairs.no_limbs(D["BXM_OBJ_CT"], PAIR_L)
    key_addr = pairs.no_limbs(D["BXM_OBJ_GLK"], PAIR_L, galois=KEY_G)
    # The command check takes the key range at one limb
    case.alloc(32 * n)
    pairs.post("limbs_galois", "rotate", "limbs",
               [("header", a_addr), ("header", key_addr)], a=a_addr,
               key=key_addr, galois=g)

    a_addr = pairs.ct(est=HIGH_NOISE)[0]
    key_addr = pairs.glk(KEY_G)[0]
    pairs.post("galois_noise", "rotate", "galois",
               [("header", a_addr), ("header", key_addr)], a=a_addr,
               key=key_addr, galois=g)

    # Header stage ahead of the bodies
    a_addr = pairs.ct(est=HIGH_NOISE, crc_flip=True)[0]
    b_ct = base.fresh_ct(case, ps, sk, PAIR_L)
    b_addr = case.put_ct(ps, b_ct)[0]
    est, ok = fhe.estimate(ps, "add", PAIR_L, HIGH_NOISE, b_ct.est)
    assert not ok
    pairs.post("noise_crc", "add", "noise",
               [("header", a_addr), ("header", b_addr)], a=a_addr, b=b_addr,
               est=est)

    # Bodies, first class found and the lowest code on one beat
    a_addr, a_len = pairs.ct(crc_flip=True)
    pairs.windows.append((a_addr + a_len - beat, a_addr + a_len, "decerr",
                          "read"))
    pairs.post("bus_crc", "add", "bus",
               [("read_error", a_addr + a_len - beat)], a=a_addr,
               b=pairs.ct()[0])

    a_addr, a_len = pairs.ct(crc_flip=True,
                             corrupt=(1, PAIR_L - 1, n - 1, ps.q[PAIR_L - 1]))
    pairs.post("crc_range", "add", "crc", [("read_error", a_addr + a_len - 8)],
               a=a_addr, b=pairs.ct()[0])

    a_addr, _ = pairs.ct(crc_flip=True,
                         corrupt=(0, 0, RANGE_WORD, ps.q[0] + 5))
    pairs.post("range_crc", "add", "range",
               [("read_error", a_addr + 64 + 8 * RANGE_WORD)], a=a_addr,
               b=pairs.ct()[0])

    for lo, hi, kind, direction in pairs.windows:
        case.line("error_window", "%x" % lo, "%x" % hi, kind, direction)
    for job in pairs.jobs:
        base.watch_events(case, job)
    for ring in PAIR_RINGS:
        case.doorbell(ring)
    for job in pairs.jobs:
        case.finish(job)
        base.bound_events(case, job)
    case.line("error_clear")

    # ERR is counted after the write response of the completion
    counts = {}
    for job in pairs.jobs:
        counts[job.status] = counts.get(job.status, 0) + 1
    case.cycles(case.max_latency + 200)
    for status, count in sorted(counts.items()):
        case.read(D["BXM_REG_ERR_BASE"] + 4 * base.ST[status], count)

    # A good job afterwards must be exact
    good, _ = base.run_linear(case, ps, sk, "add", PAIR_L, tag=0x6FF)
    case.doorbell(0)
    case.finish(good)


def case_class_pairs_late(case):
    """RANGE found before an uncorrectable word of the same job.

    An add at the build's largest size has q_(l-1) in the last word of B.
    Bits 3 and 17 of every word of bank 5 are flipped 12,000 cycles after
    the doorbell, when ingest has written part of operand A, so a row that
    holds A reads back uncorrectable wherever the job's region lies.
    Compute starts once the operands are in, so RANGE on the last beat of B
    is found first.
    """
    n = 1 << case.cfg["logn_max"]
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps)

    job, _ = base.malformed_job(case, ps, sk, "range_last", limbs=limbs,
                                tag=0x6A0)
    base.watch_events(case, job)
    case.doorbell(0)
    case.cycles(ECC_FLIP_CYCLE)
    for bit in ECC_BITS:
        case.line("ecc_flip_span", ECC_BANK, 0, case.cfg["spad_depth"], bit)
    case.finish(job)
    base.bound_events(case, job)

    # A good job afterwards must be exact
    good, _ = base.run_linear(case, ps, sk, "add", limbs, tag=0x6AF)
    case.doorbell(0)
    case.finish(good)


def case_class_pairs_order(case):
    """RANGE on the last beat of B, bank 5 flipped only after that beat.

    The add and its fault are those of class_pairs_late, but the flips
    wait for the R beat that carries q_(l-1) and 16 cycles more, so the
    RANGE event has happened before any word can read back uncorrectable,
    whatever the compute schedule.
    """
    n = 1 << case.cfg["logn_max"]
    limbs = case.cfg["lmax"]
    ps = base.new_params(case, n, limbs=limbs)
    sk = base.start(case, ps)

    job, _ = base.malformed_job(case, ps, sk, "range_last", limbs=limbs,
                                tag=0x6B0)
    base.watch_events(case, job)
    case.doorbell(0)
    case.line("wait_watch", job.events[0][0], job.timeout)
    case.cycles(ORDER_FLIP_DELAY)
    for bit in ECC_BITS:
        case.line("ecc_flip_span", ECC_BANK, 0, case.cfg["spad_depth"], bit)
    case.finish(job)
    base.bound_events(case, job)

    # A good job afterwards must be exact
    good, _ = base.run_linear(case, ps, sk, "add", limbs, tag=0x6BF)
    case.doorbell(0)
    case.finish(good)


def names(build):
    return list(GENERATORS)


GENERATORS = {
    "class_pairs": case_class_pairs,
    "class_pairs_late": case_class_pairs_late,
    "class_pairs_order": case_class_pairs_order,
}
