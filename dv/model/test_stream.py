# ============================================================================
# test_stream.py : wrap and stream cases are written as planned
# ============================================================================
import collections

from bxm_model import cases, stream


def script_of(out):
    return (out / "script.txt").read_text().splitlines()


def test_ring_wrap_min_folder(tmp_path):
    out = tmp_path / "ring_wrap_min"
    assert cases.main(["ring_wrap_min", "--build", "small", "--out", str(out)]) == 0
    script = script_of(out)
    phases = {line.split()[2] for line in script if line.startswith("wait_cpl")}
    assert phases == {"0", "1"}
    loads = [line.split()[1] for line in script if line.startswith("load ")]
    assert len(loads) == 6
    for name in loads:
        assert (out / name).exists()

    # Each load comes after the completions of the entries it rewrites
    for position, line in enumerate(script):
        if line.startswith("load "):
            assert any(earlier.startswith("wait_cpl") for earlier in script[:position])


def test_stream_plan_shares():
    case = stream.WrapCase("stream2000", "small", 1)
    plan = stream.stream_plan(case, 2000)
    assert len(plan) == 2000
    kinds = collections.Counter(kind for kind, _ in plan)
    assert kinds["malformed"] + kinds["ecc"] == 600
    ops = collections.Counter(name for kind, name in plan if kind == "valid")
    assert set(ops) == set(cases.OPCODE)
    assert ops["ctmul"] + ops["rotate"] >= 100
    names = {name for kind, name in plan if kind != "valid"}
    for class_kinds in stream.CLASS_KINDS.values():
        assert names & set(class_kinds)
    assert "ecc" in names
    assert {"bus_write_slverr", "bus_write_decerr_last"} <= names


def test_phase_follows_pass():
    case = stream.WrapCase("x", "small", 1)
    case.wrap_rings((0,), 1)
    phases = [case.job(0, "add", 7, k, status="slot").phase for k in range(6)]
    assert phases == [1, 1, 0, 0, 1, 1]


def test_cpl_behind_rejects_folder(tmp_path):
    out = tmp_path / "cpl_behind_rejects"
    assert cases.main(["cpl_behind_rejects", "--build", "small", "--out", str(out)]) == 0
    script = script_of(out)
    case = stream.generate("cpl_behind_rejects", "small", 1)

    # Only ring 0 holds a valid command
    valid = [job for job in case.jobs if job.status == "ok"]
    assert [job.ring for job in valid] == [0]
    assert {job.ring for job in case.jobs} == {0, 1, 2, 3}

    # Every class of the command check and of the job stages, both phases
    statuses = {job.status for job in case.jobs if job.ring != 0}
    assert {"slot", "malformed", "limbs", "galois", "bus"} <= statuses
    assert {"param", "noise"} <= statuses
    assert {job.status for job in case.jobs if job.expect and job.ring != 0} == {
        "param", "limbs", "galois", "noise"}
    assert {job.phase for job in case.jobs} == {0, 1}
    assert all(job.tag == 0 for job in case.jobs if job.status == "bus"
               and job.ring == stream.FLOOD_BUS_RING
               and job.index % 128 == stream.FLOOD_BUS_ENTRY)

    # Tags tell every command apart, so a completion at a wrong entry shows
    tags = [job.tag for job in case.jobs if job.tag != 0]
    assert len(tags) == len(set(tags))

    # Write-channel stalls, the completion check and the order after the job
    for channel in ("aw", "w", "b"):
        assert "stall %s 25" % channel in script
    assert any(line.startswith("cpl_after_header long_job") for line in script)
    assert sum(line.startswith("cpl_order") for line in script) == 3

    # A wave is loaded only after the completions of the entries it rewrites
    checked = set()
    for line in script:
        words = line.split()
        if words[0] == "expect_cpl":
            checked.add(int(words[1], 16))
        if words[0] == "load":
            assert checked


def test_cpl_rule_folders(tmp_path):
    measured = {"cpl_rule_overlap": 0, "cpl_rule_pause": 1,
                "cpl_rule_idle": len(stream.RULE_JOBS)}
    for name in measured:
        out = tmp_path / name
        assert cases.main([name, "--build", "small", "--out", str(out)]) == 0
        script = script_of(out)
        case = stream.generate(name, "small", 1)

        # Valid jobs on ring 0 only, none of them aborted, every other
        # command rejected at the check
        valid = [job for job in case.jobs if job.status == "ok"]
        assert {job.ring for job in valid} == {0}
        assert len(valid) == len(stream.RULE_JOBS)
        assert all(job.status in ("slot", "malformed", "limbs", "galois")
                   for job in case.jobs if job.ring != 0)

        # Each job has its own watch, checked once after its completion,
        # with the minimum of completions measured on cycles
        rules = [line.split() for line in script if line.startswith("cpl_after_header")]
        assert len(rules) == len(valid)
        assert all(words[2:] == ["8", "128", "8", "32"] for words in rules)
        assert len({words[1] for words in rules}) == len(valid)
        lines = [line for line in script if line.startswith("cpl_measured")]
        assert lines == ["cpl_measured %d" % measured[name]]

        # Writes answered quickly, pauses only in the pause case
        assert "write_latency 1 8" in script
        assert ("backpressure 25" in script) == (name == "cpl_rule_pause")


def test_cpl_rule_idle_spacing():
    case = stream.generate("cpl_rule_idle", "small", 1)
    tails = {cases.ring_reg(ring, "TAIL"): ring for ring in range(4)}
    size = 1 << stream.FLOOD_RING_LOG2
    last = {ring: 0 for ring in range(4)}
    open_commands = 0
    job_open = False
    for line in case.script:
        words = line.split()
        if words[0] == "write" and int(words[1], 16) in tails:
            ring = tails[int(words[1], 16)]
            tail = int(words[2], 16)

            # Ring 0 is rung only when every earlier command has completed,
            # and nothing is posted while its job is open
            assert not job_open
            if ring == 0:
                assert open_commands == 0
                job_open = True
            open_commands += (tail - last[ring]) % size
            last[ring] = tail
        elif words[0] == "wait_cpl":
            open_commands -= 1
            if open_commands == 0:
                job_open = False
    assert open_commands == 0
    assert sum(line.startswith("cpl_after_header") for line in case.script) == len(
        stream.RULE_JOBS)


def test_cpl_rule_busy_folder():
    for build in ("small", "large"):
        case = stream.generate("cpl_rule_busy", build, 1)
        lmax = cases.BUILDS[build]["lmax"]

        # Two jobs per pair, both watched and checked, the older one at the
        # largest limb count, and the floor of counts the case must reach
        valid = [job for job in case.jobs if job.status == "ok"]
        assert len(valid) == 2 * len(stream.BUSY_PAIRS)
        rules = [line.split() for line in case.script
                 if line.startswith("cpl_after_header")]
        assert len(rules) == len(valid)
        assert all(words[2:] == ["8", "128", "8", "32"] for words in rules)
        watches = {line.split()[1]: line.split() for line in case.script
                   if line.startswith("wb_watch")}
        for number in range(len(stream.BUSY_PAIRS)):
            words = watches["pair%d_0" % number]
            body = int(words[3], 16) - int(words[2], 16) - 64
            assert body == 16 * lmax * stream.STREAM_N
        assert "write_latency %d %d" % stream.BUSY_WRITE_LATENCY in case.script
        assert case.script[-1] == "cpl_reached %d %d" % stream.BUSY_REACH


def pair_windows(case, pairs, name):
    """Watches of each pair and the latency windows of the script."""
    watches = {line.split()[1]: line.split() for line in case.script
               if line.startswith("wb_watch")}
    windows = [line.split() for line in case.script
               if line.startswith("latency_window")]
    lows = {int(words[1], 16): words for words in windows}
    found = []
    for number in range(pairs):
        older = watches["%s%d_0" % (name, number)]
        younger = watches["%s%d_1" % (name, number)]
        header = int(older[2], 16)
        found.append((header, younger, lows[header]))
    return found


def check_rules(case, valid):
    rules = [line.split() for line in case.script
             if line.startswith("cpl_after_header")]
    assert len(rules) == len(valid)
    assert all(words[2:] == ["8", "128", "8", "32"] for words in rules)
    assert len({words[1] for words in rules}) == len(valid)


def test_cpl_rule_crowd_folder():
    for build in ("small", "large"):
        case = stream.generate("cpl_rule_crowd", build, 1)
        valid = [job for job in case.jobs if job.status == "ok"]
        assert {job.ring for job in valid} == {0}
        assert len(valid) == 2 * len(stream.CROWD_PAIRS)
        check_rules(case, valid)

        # The older header alone waits, and the younger job's objects lie
        # past the older result at the slot's full size
        conservative = 64 + 16 * stream.STREAM_L * stream.STREAM_N
        found = pair_windows(case, len(stream.CROWD_PAIRS), "crowd")
        for (header, younger, window), pair in zip(found, stream.CROWD_PAIRS):
            assert int(window[2], 16) == header + 64
            assert window[3:] == [str(pair[0])] * 2
            assert int(younger[2], 16) >= header + conservative
        ptmul = [job for job in valid if job.tag & 1]
        assert len(ptmul) == len(stream.CROWD_PAIRS)

        # Every rejected completion answers after the same latency
        cq = [line for line in case.script if line.startswith("latency_window")
              and line.endswith(" %d %d" % (stream.CROWD_CQ, stream.CROWD_CQ))]
        assert len(cq) == 3
        assert case.script[-1] == "cpl_reached %d %d" % stream.CROWD_REACH


def test_cpl_rule_bodies_folder():
    for build in ("small", "large"):
        case = stream.generate("cpl_rule_bodies", build, 1)
        valid = [job for job in case.jobs if job.status == "ok"]
        assert {job.ring for job in valid} == {0}
        assert len(valid) == 2 * len(stream.BODIES_PAIRS)
        check_rules(case, valid)
        found = pair_windows(case, len(stream.BODIES_PAIRS), "bodies")
        for header, _, window in found:
            assert window[3:] == [str(stream.BODIES_HEADER)] * 2
        assert "write_latency 1 8" in case.script
        assert case.script[-2] == "cpl_measured %d" % len(stream.BODIES_PAIRS)
        assert case.script[-1] == "cpl_reached %d %d %d" % stream.BODIES_REACH
