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
