# ============================================================================
# test_cases.py : case folders are written and consistent
# ============================================================================
import os

import numpy as np
import pytest

from bxm_model import cases, crc, defs

D = defs.D


def read_hex(path):
    memory = {}
    address = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("@"):
                address = int(line[1:], 16)
                assert address % 8 == 0
                continue
            memory[address] = int(line, 16)
            address += 8
    return memory


QUICK = ["add_n4096_l1", "ptadd_n4096_l2", "slot_load_bad_barrett",
         "slot_load_upper_bits",
         "four_rings_irq", "mal_range_last", "mal_limbs_moddrop",
         "mal_galois_range", "mal_cmd_key_overlap", "mal_noise_edge",
         "dependent_other_ring"]


@pytest.mark.parametrize("build", ["small", "large"])
@pytest.mark.parametrize("name", QUICK)
def test_case_folder(tmp_path, build, name):
    out = tmp_path / name
    assert cases.main([name, "--build", build, "--seed", "3", "--out", str(out)]) == 0
    script = (out / "script.txt").read_text().splitlines()
    assert script[-1] == "end"
    memory = read_hex(out / "mem.hex")
    for line in script:
        parts = line.split()
        if parts and parts[0] == "expect_mem":
            expected = read_hex(out / parts[1])
            base = min(expected)
            header = [expected.get(base + 8 * k) for k in range(8)]
            if any(header):
                length = header[4]
                body = [expected[base + 64 + 8 * k] for k in range(length // 8)]
                assert crc.crc32c_words(np.array(body, dtype=np.uint64)) == header[3] & 0xFFFFFFFF
    # Every command word in the rings is 64-byte aligned data
    commands = [a for a in memory if cases.RING_MEM <= a < cases.CQ_MEM and a % 64 == 0]
    assert commands


def test_every_malformed_class_is_listed():
    statuses = set()
    for kind in cases.MALFORMED:
        head = kind.split("_")[0]
        statuses.add("malformed" if head == "cmd" else head)
    assert statuses == {"range", "param", "slot", "crc", "bus", "limbs",
                        "galois", "noise", "ecc", "malformed"}


def test_list_names():
    small = cases.names("small")
    large = cases.names("large")
    assert "add_n8192_l4" in small and "add_n16384_l8" not in small
    assert "add_n16384_l8" in large and "stream" in large


def test_class_ops_covers_every_pair():
    from bxm_model import classes
    case = cases.generate("mal_class_ops", "small", 1)
    pairs = set()
    for job in case.jobs:
        words = case.rings[job.ring]["commands"][job.index]
        pairs.add((words[0] & 0xFF, job.status))
    wanted = {(cases.OPCODE[op], cls) for op in classes.OPS
              for cls in classes.CLASSES + ("ecc",)}
    wanted.add((cases.OPCODE["rotate"], "galois"))
    assert wanted <= pairs


def test_kill_beside_key_watches_and_classes():
    case = cases.generate("kill_beside_key", "small", 1)
    tail = "%x" % cases.ring_reg(0, "TAIL")
    armed = set()
    seen = set()
    for line in case.script:
        parts = line.split()
        if parts[:2] == ["write", tail]:
            armed = set(seen)
        elif parts[0] == "watch":
            seen.add(parts[1])
        elif parts[0] == "wait_watch":
            # A key watch armed after the older job starts can miss its word
            assert parts[1] in armed
    young = [job for job in case.jobs if job.ring == 1]
    classes = {job.status for job in young}
    assert classes == {"range", "param", "noise", "bus", "crc"}
    assert len(young) == 8
