# ============================================================================
# resets.py : short, repeated and stalled resets
# ============================================================================
from . import cases as base
from . import corners, fhe

D = base.D

RESET_N = 4096
RESET_LATENCY = (300, 400)
STALL_PCT = 80
SRST = 1 << D["BXM_STATUS_SRST"]
CLEAR_TIMEOUT = 200_000


def traffic(case, ps, sk, tag):
    """A rotation on ring 0 and three adds and subtracts on ring 1."""
    limbs = ps.L
    g = 2 * ps.n - 1
    glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    rotation, _ = corners.rotate_job(case, ps,
                                     base.fresh_ct(case, ps, sk, limbs), g,
                                     glk, key_addr, tag)
    linear = []
    for k in range(3):
        job, _ = base.run_linear(case, ps, sk, ("add", "sub", "ptadd")[k],
                                 1 + k % limbs, ring=1, tag=tag + 1 + k)
        linear.append(job)
    mid_key = corners.key_word_address(key_addr, limbs, ps.n, 1, limbs // 2,
                                       0, ps.n // 2)
    case.line("watch", "key_mid_%x" % tag, "%x" % mid_key)
    case.doorbell(0)
    case.doorbell(1)
    case.line("wait_watch", "key_mid_%x" % tag, rotation.timeout)
    case.line("expect_reads", 1)
    return [rotation] + linear


def run_again(case, ps, sk, ring, tag):
    """A rotation with a fresh key and an add on one ring, both exact."""
    limbs = ps.L
    g = 2 * ps.n - 1
    glk = fhe.galois_key(ps, sk, g, limbs, case.rng)
    key_addr, _ = case.put_key(ps, glk)
    rotation, _ = corners.rotate_job(case, ps,
                                     base.fresh_ct(case, ps, sk, limbs), g,
                                     glk, key_addr, tag, ring=ring)
    add, _ = base.run_linear(case, ps, sk, "add", limbs, ring=ring,
                             tag=tag + 1)
    case.doorbell(ring)
    case.finish(rotation)
    case.finish(add)


def expect_killed(case, killed):
    """Every killed job left its result untouched."""
    for k, job in enumerate(killed):
        corners.expect_untouched(case, job, "killed_%d" % k)


def restart(case, ps, sk, tag):
    """Slot reloaded and engine enabled, then ring 2 runs exact again."""
    case.load_slot(0, ps)
    case.enable()
    run_again(case, ps, sk, 2, tag)


def setup(case):
    ps = base.new_params(case, RESET_N, limbs=min(2, case.cfg["lmax"]))
    sk = base.start(case, ps, rings=(0, 1), latency=RESET_LATENCY)
    case.line("reorder", 1)
    return ps, sk


def case_reset_one_cycle(case):
    """Pin reset held for a single edge while a key streams and adds run."""
    ps, sk = setup(case)
    killed = traffic(case, ps, sk, 0xB0)

    # Ring 2 base written and ID read in the first cycle after the reset
    access = corners.first_access(case, 2, base.REG_ID, D["BXM_ID_VALUE"],
                                  0xFFFFFFFF)
    case.line("reset_then_write", 1, *access)
    case.line("expect_reset_reads", 1)
    corners.expect_cleared_reset_state(case)
    case.line("expect_soft_clears", 0)
    expect_killed(case, killed)

    corners.ring_after_access(case, 2, cq_set=1)
    restart(case, ps, sk, 0xB8)


def case_soft_reset_twice(case):
    """A second software reset written while the first one drains.

    The second write is taken as a register write during the reset and is
    cleared with it, so exactly one clear follows, and the set-up written
    in the first cycle after it stays.
    """
    ps, sk = setup(case)
    killed = traffic(case, ps, sk, 0xC0)
    case.write(base.REG_CTRL, base.CTRL_SOFT_RESET)
    case.read(base.REG_STATUS, SRST, SRST)
    case.write(base.REG_CTRL, base.CTRL_SOFT_RESET | base.CTRL_ENABLE)
    case.read(base.REG_STATUS, SRST, SRST)

    # Ring 2 base written and CTRL read in the first cycle after the clear
    access = corners.first_access(case, 2, base.REG_CTRL, 0, 0xFFFFFFFF)
    case.line("clear_then_write", CLEAR_TIMEOUT, *access)
    corners.expect_cleared_reset_state(case)
    expect_killed(case, killed)

    corners.ring_after_access(case, 2, cq_set=1)
    case.cycles(5000)
    case.read(base.ring_reg(2, "BASE_LO"),
              (base.RING_MEM + base.RING_STRIDE * 2) & 0xFFFFFFFF)
    case.line("expect_soft_clears", 1)
    restart(case, ps, sk, 0xC8)


def case_soft_reset_after_reset(case):
    """Software reset requested in the first cycle after a pin reset.

    The pin reset lands while a key streams, the engine is idle when the
    request comes, and a ring base is written in the first cycle after
    the clear.
    """
    ps, sk = setup(case)
    killed = traffic(case, ps, sk, 0xD0)
    case.line("reset_then_write", 10, "%x" % base.REG_CTRL,
              "%x" % base.CTRL_SOFT_RESET)
    access = corners.first_access(case, 2, base.REG_CTRL, 0, 0xFFFFFFFF)
    case.line("clear_then_write", CLEAR_TIMEOUT, *access)
    corners.expect_cleared_reset_state(case)
    case.line("expect_soft_clears", 1)
    expect_killed(case, killed)

    corners.ring_after_access(case, 2, cq_set=1)
    restart(case, ps, sk, 0xD8)


def case_soft_reset_stalled(case):
    """Software reset with the address and write channels mostly stalled.

    An address offered before the request may still wait for its ready,
    so the clear has to wait for it and for its response.
    """
    ps, sk = setup(case)
    case.line("write_latency", 300, 600)
    for channel in ("ar", "aw", "w"):
        case.line("stall", channel, STALL_PCT)
    killed = traffic(case, ps, sk, 0xE0)
    access = corners.first_access(case, 2, base.REG_ID, D["BXM_ID_VALUE"],
                                  0xFFFFFFFF)
    case.line("soft_reset_then_write", CLEAR_TIMEOUT, *access)
    case.poll(base.REG_CTRL, 0, base.CTRL_SOFT_RESET, 1000)
    corners.expect_cleared_reset_state(case)
    case.line("expect_soft_clears", 1)
    expect_killed(case, killed)

    for channel in ("ar", "aw", "w"):
        case.line("stall", channel, 0)
    corners.ring_after_access(case, 2, cq_set=1)
    restart(case, ps, sk, 0xE8)


def names(build):
    return list(GENERATORS)


GENERATORS = {
    "reset_one_cycle": case_reset_one_cycle,
    "soft_reset_twice": case_soft_reset_twice,
    "soft_reset_after_reset": case_soft_reset_after_reset,
    "soft_reset_stalled": case_soft_reset_stalled,
}
