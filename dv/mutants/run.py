#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
# Usage: run.py BUILD UNIT|ID [UNIT|ID ...]
# A mutant is killed when its test fails after a clean build, including a
# cycle-watchdog stop. A build error or a wall-clock time-out is no kill.
# A survivor is accepted when it is waived or its equivalence proof passes.
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
WAIVED = ROOT / "dv/mutants/waived.tsv"
PROOFS = ROOT / "dv/mutants/proofs"
WORK = ROOT / "build/mutants"
LIMIT_SECONDS = 900
PROOF_SECONDS = 600
WORKERS = max(1, (os.cpu_count() or 2) // 2)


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


def apply(target, path, line, old, new):
    # A line moved by later edits is found again as the nearest line with its text
    file = target / path
    lines = file.read_text().splitlines(keepends=True)
    if line > len(lines) or lines[line - 1].strip() != old:
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
        if not matches:
            return False
        line = min(matches, key=lambda number: abs(number - line))
    text = lines[line - 1]
    lines[line - 1] = text[: len(text) - len(text.lstrip())] + new + "\n"
    file.write_text("".join(lines))
    return True


def waived():
    if not WAIVED.exists():
        return set()
    return {line.split("\t")[0] for line in WAIVED.read_text().splitlines()[1:] if line.strip()}


# Proofs read the original tree as gold/ and the mutated copy as gate/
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
    command = [tool, "-f", config.name]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                timeout=PROOF_SECONDS, env=dict(os.environ, TMPDIR="/tmp"))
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


def run_one(row, build, accepted):
    ident, unit, path, line, kind, old, new, test = row
    target = WORK / ident
    copy_tree(target)
    if not apply(target, path, int(line), old, new):
        return ident, unit, kind, "line-gone"
    if ident in accepted:
        shutil.rmtree(target, ignore_errors=True)
        return ident, unit, kind, "waived"
    # A row's test may name its own build
    row_build = next((word.split("=", 1)[1] for word in test.split() if word.startswith("BUILD=")), build)
    command = ["make", "--no-print-directory", "-C", str(target), f"BUILD={build}", "JOBS=2"] + test.split()
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=LIMIT_SECONDS)
        if not any(target.glob(f"build/{row_build}/**/sim")):
            verdict = "no-build"
        else:
            verdict = "killed" if result.returncode != 0 else "survived"
    except subprocess.TimeoutExpired:
        verdict = "timeout"

    # Verilator drops an out-of-range constant select that slang refuses
    if verdict == "survived" and not elaborates(target, row_build):
        verdict = "no-build"
    if verdict == "survived" and (PROOFS / ident).is_dir():
        verdict = "proved" if prove(ident, target) else "unproved"
    shutil.rmtree(target, ignore_errors=True)
    return ident, unit, kind, verdict


def main():
    build, names = sys.argv[1], set(sys.argv[2:])
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:]]
    rows = [row for row in rows if row[0] in names or row[1] in names]
    accepted = waived()
    with concurrent.futures.ThreadPoolExecutor(WORKERS) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, build, accepted), rows))
    for ident, unit, kind, verdict in verdicts:
        print(f"{ident} {unit} {kind} {verdict}")

    survivors = [ident for ident, _, _, verdict in verdicts
                 if verdict not in ("killed", "proved", "waived")]
    print(f"mutants: {len(verdicts) - len(survivors)} killed or accepted of {len(verdicts)}; "
          f"not killed: {' '.join(survivors) or 'none'}")
    sys.exit(1 if survivors or not verdicts else 0)


if __name__ == "__main__":
    main()
