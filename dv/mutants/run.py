#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
# Usage: run.py [-j WORKERS] BUILD UNIT|ID [UNIT|ID ...]
# A mutant is killed when its test fails after a clean build, including a
# cycle-watchdog stop. A build error or a wall-clock time-out is no kill.
# A survivor is accepted when it is waived or its equivalence proof passes.
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
WAIVED = ROOT / "dv/mutants/waived.tsv"
PROOFS = ROOT / "dv/mutants/proofs"
WORK = ROOT / "build/mutants"
LIMIT_SECONDS = 2400
PROOF_SECONDS = 600
PROOF_WALL_SECONDS = 6 * PROOF_SECONDS


# ----------------------------------------------------------------------------
# Finding a row's line
# ----------------------------------------------------------------------------
class Unplaced(Exception):
    pass


def hits(file, old):
    lines = file.read_text().splitlines()
    return [number for number, text in enumerate(lines, start=1) if text.strip() == old]


def nearest(places, line):
    distance = min(abs(number - line) for _, number in places)
    closest = [place for place in places if abs(place[1] - line) == distance]
    if len(closest) > 1:
        raise Unplaced("ambiguous, equally near at " + ", ".join(f"{path}:{number}" for path, number in closest))
    return closest[0]


# The named file wins while it holds the text. A line moved out of it by a
# file split is looked for in the other files of its unit folder.
def locate(path, line, old):
    named = ROOT / path
    if named.is_file():
        found = hits(named, old)
        if found:
            return nearest([(path, number) for number in found], line)
    places = []
    for file in sorted(named.parent.glob("*.v")):
        if file != named:
            relative = file.relative_to(ROOT).as_posix()
            places += [(relative, number) for number in hits(file, old)]
    if not places:
        raise Unplaced(f"text is in no file of {named.parent.relative_to(ROOT).as_posix()}")
    files = sorted({file for file, _ in places})
    if len(files) > 1:
        raise Unplaced("ambiguous, text is in " + ", ".join(files))
    return nearest(places, line)


# ----------------------------------------------------------------------------
# Copies and proofs
# ----------------------------------------------------------------------------
def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in ("rtl", "dv", "Makefile"):
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, target / name)


def apply(target, path, line, new):
    file = target / path
    lines = file.read_text().splitlines(keepends=True)
    text = lines[line - 1]
    lines[line - 1] = text[: len(text) - len(text.lstrip())] + new + "\n"
    file.write_text("".join(lines))


def waived():
    if not WAIVED.exists():
        return set()
    return {line.split("\t")[0] for line in WAIVED.read_text().splitlines()[1:] if line.strip()}


# Proofs read the original tree as gold/ and the mutated copy as gate/.
# Each proof process gets PROOF_SECONDS of CPU time, so a loaded machine
# does not turn a proof into a time-out, and the wall-clock limit is looser.
def prove(ident, target):
    folder = PROOFS / ident
    configs = sorted(folder.glob(f"{ident}.sby")) + sorted(folder.glob(f"{ident}.eqy"))
    if not configs:
        return False
    work = target / "proof"
    work.mkdir()
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(target)
    config = configs[0]
    shutil.copy2(config, work / config.name)
    tool = "sby" if config.suffix == ".sby" else "eqy"
    command = ["bash", "-c", f'ulimit -t {PROOF_SECONDS} && exec "$@"', "proof", tool, "-f", config.name]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                timeout=PROOF_WALL_SECONDS, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def elaborates(target, build):
    params = subprocess.run(["make", "-s", "-C", str(target), f"BUILD={build}", "print-params"],
                            capture_output=True, text=True).stdout.split()
    command = ["slang", "-q", "-Irtl/include", "-f", "rtl/bxm.f", "--top", "bxm_top"]
    for param in params:
        command += ["-G", param]
    return subprocess.run(command, cwd=target, capture_output=True).returncode == 0


# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------
# Every copy shares one compiler cache, so the Verilator runtime is compiled
# once for all mutant builds
def environment():
    env = dict(os.environ, TMPDIR="/tmp")
    env.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
    return env


def row_build(test, build):
    return next((word.split("=", 1)[1] for word in test.split() if word.startswith("BUILD=")), build)


def run_one(row, place, build, accepted):
    started = time.monotonic()
    ident, unit, kind, verdict, cpu = run_row(row, place, build, accepted)
    return ident, unit, kind, verdict, time.monotonic() - started, cpu


def test_cpu(target):
    try:
        user, system = (target / "test.time").read_text().split("\n")[-2].split()
        return float(user) + float(system)
    except (OSError, ValueError, IndexError):
        return 0.0


def run_row(row, place, build, accepted):
    ident, unit, _, _, kind, _, new, test = row
    target = WORK / ident
    copy_tree(target)
    apply(target, place[0], place[1], new)
    if ident in accepted:
        shutil.rmtree(target, ignore_errors=True)
        return ident, unit, kind, "waived", 0.0

    # Mutant builds carry no coverage counters, because no report reads
    # their data and the counters slow both the compile and the run. The
    # Makefile picks each bench's optimization as make test does.
    test_build = row_build(test, build)
    command = ["/usr/bin/time", "-f", "%U %S", "-o", str(target / "test.time"),
               "make", "--no-print-directory", "-C", str(target), f"BUILD={build}", "JOBS=2",
               "COVERAGE=0"] + test.split()
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=LIMIT_SECONDS,
                                env=environment())
        if not any(target.glob(f"build/{test_build}/**/sim")):
            verdict = "no-build"
        else:
            verdict = "killed" if result.returncode != 0 else "survived"
    except subprocess.TimeoutExpired:
        verdict = "timeout"
    cpu = test_cpu(target)

    # Verilator drops an out-of-range constant select that slang refuses
    if verdict == "survived" and not elaborates(target, test_build):
        verdict = "no-build"
    if verdict == "survived" and (PROOFS / ident).is_dir():
        verdict = "proved" if prove(ident, target) else "unproved"
    shutil.rmtree(target, ignore_errors=True)
    return ident, unit, kind, verdict, cpu


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(prog="run.py")
    parser.add_argument("-j", "--workers", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("build")
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()

    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    rows = [row for row in rows if row[0] in args.names or row[1] in args.names]
    accepted = waived()

    # Every row is placed before any build, and an unplaced row fails the run
    verdicts, placed = [], []
    for row in rows:
        try:
            place = locate(row[2], int(row[3]), row[5])
        except Unplaced as reason:
            print(f"{row[0]}: {row[2]}:{row[3]} not found: {reason}", file=sys.stderr)
            verdicts.append((row[0], row[1], row[4], "unplaced", 0.0, 0.0))
            continue
        if place != (row[2], int(row[3])):
            print(f"{row[0]}: line found at {place[0]}:{place[1]}")
        placed.append((row, place))

    # Rows on another build go first because their benches are longer
    placed.sort(key=lambda item: row_build(item[0][7], args.build) == args.build)

    with concurrent.futures.ThreadPoolExecutor(args.workers) as pool:
        verdicts += list(pool.map(lambda item: run_one(item[0], item[1], args.build, accepted), placed))
    verdicts.sort()
    for ident, unit, kind, verdict, seconds, cpu in verdicts:
        print(f"{ident} {unit} {kind} {verdict} {seconds:.0f} s wall, {cpu:.0f} s CPU of the test")

    survivors = [ident for ident, _, _, verdict, _, _ in verdicts
                 if verdict not in ("killed", "proved", "waived")]
    print(f"mutants: {len(verdicts) - len(survivors)} killed or accepted of {len(verdicts)}; "
          f"not killed: {' '.join(survivors) or 'none'}")
    sys.exit(1 if survivors or not verdicts else 0)


if __name__ == "__main__":
    main()
