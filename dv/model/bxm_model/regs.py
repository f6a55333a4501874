# ============================================================================
# regs.py : register write order and ring resize cases
# ============================================================================
import numpy as np

from . import cases as base
from . import fhe
from .images import Memory
from .stream import WrapCase

D = base.D
ST = base.ST
ring_reg = base.ring_reg

# ----------------------------------------------------------------------------
# Writes behind a held response
# ----------------------------------------------------------------------------
HELD_TRIALS = 200
HELD_MIN_CHECKED = 40
HELD_FIRST = 0x11111111
HELD_SECOND = 0x22222222
HELD_HOLD = 20

# Plain read/write registers with the bits that read back
HELD_REGISTERS = [(D["BXM_REG_WATCHDOG"], 0xFFFFFFFF),
                  (D["BXM_REG_SLOT_ADDR_LO"], 0xFFFFFFC0)]
for _ring in range(D["BXM_RINGS"]):
    HELD_REGISTERS += [(ring_reg(_ring, "BASE_LO"), 0xFFFFFFC0),
                       (ring_reg(_ring, "BASE_HI"), 0x000000FF),
                       (ring_reg(_ring, "CQ_LO"), 0xFFFFFFF0)]


def held_line(case, addr, bits, first, second, hold, aw, w, ar):
    case.line("held_write", "%x" % addr, "%x" % first, "%x" % second,
              "%x" % bits, hold, aw, w, ar)


def held_values(case, bits):
    """Two values that differ in the bits that read back."""
    while True:
        first, second = (int(v) for v in case.rng.integers(0, 1 << 32, 2))
        if (first ^ second) & bits:
            return first, second


def case_write_held_response(case):
    """A second write and a read of one register behind a held response.

    The engine is left disabled and every ring unsized, so the registers
    written hold their values. The first trials are the plain case: the
    response held 20 steps, the second write offered at step 0 and the
    read at step 0, 2 and 5.
    """
    watchdog = D["BXM_REG_WATCHDOG"]
    for ar in (0, 2, 5):
        held_line(case, watchdog, 0xFFFFFFFF, HELD_FIRST, HELD_SECOND,
                  HELD_HOLD, 0, 0, ar)

    # Short holds, long holds with the read near the second write, and
    # long holds with the read late
    rng = case.rng
    for _ in range(HELD_TRIALS - 3):
        addr, bits = HELD_REGISTERS[int(rng.integers(len(HELD_REGISTERS)))]
        first, second = held_values(case, bits)
        kind = rng.random()
        if kind < 0.3:
            hold = int(rng.integers(0, 4))
            aw, w, ar = (int(v) for v in rng.integers(0, 5, 3))
        else:
            hold = int(rng.integers(8, 25))
            aw, w = (int(v) for v in rng.integers(0, 7, 2))
            if kind < 0.7:
                ar = max(0, max(aw, w) + int(rng.integers(-2, 3)))
            else:
                ar = hold + int(rng.integers(0, 9))
        held_line(case, addr, bits, first, second, hold, aw, w, ar)
    case.line("held_write_count", HELD_MIN_CHECKED)

    # Plain accesses still read back after the last trial
    case.write(watchdog, HELD_SECOND)
    case.read(watchdog, HELD_SECOND)


# ----------------------------------------------------------------------------
# Ring resized while idle
# ----------------------------------------------------------------------------
RESIZE_N = 4096
RESIZE_LATENCY = (40, 80)
RESIZE_FIRST_LOG2 = 3
RESIZE_FIRST_JOBS = 5
RESIZE_SMALL_LOG2 = 2
MARKER_TAG = 0xEEEE
MARKER_STATUS = 0xEE
STATUS_JOBS = (1 << D["BXM_STATUS_JOB0"]) | (1 << D["BXM_STATUS_JOB1"])
IDLE_TIMEOUT = 200_000


class RingState:
    """HEAD, TAIL and phase of one ring as the specification gives them."""

    def __init__(self, size_log2):
        self.size = 1 << size_log2
        self.head = 0
        self.tail = 0
        self.phase = 1

    def post(self):
        entry = self.tail
        self.tail = (self.tail + 1) % self.size
        return entry

    def fetched(self):
        self.head = (self.head + 1) % self.size
        if self.head == 0:
            self.phase ^= 1

    # HEAD modulo the new size, TAIL keeps its bits below SIZE_LOG2, and
    # the pass in progress keeps its phase
    def resize(self, size_log2):
        self.size = 1 << size_log2
        self.head %= self.size
        self.tail %= self.size


def expect_ring(case, ring, state):
    case.read(ring_reg(ring, "HEAD"), state.head)
    case.read(ring_reg(ring, "TAIL"), state.tail)


def expect_idle(case, ring, state):
    case.poll(base.REG_STATUS, 0, STATUS_JOBS, IDLE_TIMEOUT)
    assert state.head == state.tail
    expect_ring(case, ring, state)


def resize(case, ring, state, size_log2):
    case.write(ring_reg(ring, "SIZE_LOG2"), size_log2)
    case.rings[ring]["size"] = 1 << size_log2
    state.resize(size_log2)
    case.read(ring_reg(ring, "SIZE_LOG2"), size_log2)
    expect_ring(case, ring, state)


def resize_batch(case, ps, sk, ring, state, count, label):
    """COUNT one-limb adds at the entries that follow, loaded before the doorbell.

    Each completion entry is first overwritten with a marker of the
    opposite phase, so the bench sees the engine's write whatever phase
    it carries.
    """
    ring_info = case.rings[ring]
    case.open_load()
    jobs = []
    for _ in range(count):
        entry = state.post()
        job, _ = base.run_linear(case, ps, sk, "add", 1, ring=ring,
                                 tag=0x2000 + ring_info["count"])
        assert job.index % state.size == entry
        job.phase = state.phase
        state.fetched()
        job.entry = entry
        marker = (MARKER_TAG | (MARKER_STATUS << 16)
                  | ((job.phase ^ 1) << D["BXM_CPL_PHASE"]))
        case.mem.put(ring_info["cq"] + 16 * entry,
                     np.array([marker, 0], dtype=np.uint64))
        jobs.append(job)
    case.close_load(label)

    for job in jobs:
        command_end = ring_info["base"] + 64 * job.entry + 56
        case.line("watch", "%s_fetch_%d" % (label, job.index),
                  "%x" % command_end)
    case.write(ring_reg(ring, "TAIL"), state.tail)
    for job in jobs:
        assert job.cpl == ring_info["cq"] + 16 * job.entry
        case.line("wait_cpl_entry", "%x" % job.cpl, "%x" % MARKER_TAG,
                  job.phase, job.timeout)
        case.line("expect_cpl", "%x" % job.cpl, "%x" % job.tag,
                  "%x" % ST[job.status], "%x" % job.noise)
        case.line("expect_mem", job.expect)
        case.line("wait_watch", "%s_fetch_%d" % (label, job.index), 1)
    expect_idle(case, ring, state)


def case_ring_resize(case):
    """Ring 0 shrunk from 8 to 4 entries with HEAD at 5, then grown to 8.

    Five adds take entries 0 to 4 on the first pass. After the shrink
    HEAD and TAIL read 1, and keep 1 through a growth to 8 entries and a
    second shrink. The next adds take entries 1, 2 and 3 with the first
    pass's phase and entry 0 with the flipped phase. After the growth
    HEAD and TAIL keep 1, entries 1 to 7 carry the phase of that second
    pass and entry 0 flips it again.
    """
    ring = 0
    ps = base.new_params(case, RESIZE_N, limbs=1)
    case.line("latency", *RESIZE_LATENCY)
    case.wrap_rings((ring,), RESIZE_FIRST_LOG2)
    case.load_slot(0, ps)
    case.enable()
    sk = fhe.SecretKey(ps, case.rng)
    state = RingState(RESIZE_FIRST_LOG2)
    cq = case.rings[ring]["cq"]

    # First pass, entries 0 to 4
    jobs = []
    for _ in range(RESIZE_FIRST_JOBS):
        entry = state.post()
        job, _ = base.run_linear(case, ps, sk, "add", 1, ring=ring,
                                 tag=0x2000 + entry)
        assert job.phase == state.phase
        state.fetched()
        jobs.append(job)
    case.write(ring_reg(ring, "TAIL"), state.tail)
    for job in jobs:
        case.finish(job)
    expect_idle(case, ring, state)

    # Shrink to 4 entries, grow straight back and shrink again. HEAD and
    # TAIL keep the values of the smaller ring, not 5.
    for size_log2 in (RESIZE_SMALL_LOG2, RESIZE_FIRST_LOG2, RESIZE_SMALL_LOG2):
        resize(case, ring, state, size_log2)

    # Entries 1 to 3 on the pass in progress, then the wrap to entry 0
    resize_batch(case, ps, sk, ring, state, 3, "small_pass1")
    resize_batch(case, ps, sk, ring, state, 1, "small_pass2")

    # No completion past the smaller ring's end
    memory = Memory()
    unused = (1 << RESIZE_FIRST_LOG2) - RESIZE_FIRST_JOBS
    memory.put(cq + 16 * RESIZE_FIRST_JOBS,
               np.zeros(2 * unused, dtype=np.uint64))
    name = "expect_%s_cq_tail.hex" % case.name
    case.expects[name] = memory
    case.line("expect_mem", name)

    # Grow back to 8 entries
    resize(case, ring, state, RESIZE_FIRST_LOG2)

    # Entries 1 to 7 on the pass in progress, then the wrap to entry 0
    resize_batch(case, ps, sk, ring, state, (1 << RESIZE_FIRST_LOG2) - 1,
                 "large_pass2")
    resize_batch(case, ps, sk, ring, state, 1, "large_pass3")


# ----------------------------------------------------------------------------
# Registry
# ----------------------------------------------------------------------------
CASES = {
    "write_held_response": case_write_held_response,
    "ring_resize": case_ring_resize,
}


def names(build):
    return list(CASES)


def generate(name, build, seed):
    case = WrapCase(name, build, seed)
    CASES[name](case)
    return case
