#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
# Usage: run.py BUILD UNIT [UNIT ...]
# A mutant is killed when its test fails after a clean build, including a
# cycle-watchdog stop. A build error or a wall-clock time-out is no kill.
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
WORK = ROOT / "build/mutants"
LIMIT_SECONDS = 900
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
    file = target / path
    lines = file.read_text().splitlines(keepends=True)
    text = lines[line - 1]
    if text.strip() != old:
        return False
    lines[line - 1] = text[: len(text) - len(text.lstrip())] + new + "\n"
    file.write_text("".join(lines))
    return True


def run_one(row, build):
    ident, unit, path, line, kind, old, new, test = row
    target = WORK / ident
    copy_tree(target)
    if not apply(target, path, int(line), old, new):
        return ident, unit, kind, "line-gone"
    command = ["make", "--no-print-directory", "-C", str(target), f"BUILD={build}", "JOBS=2"] + test.split()
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=LIMIT_SECONDS)
        if not any(target.glob(f"build/{build}/**/sim")):
            verdict = "no-build"
        else:
            verdict = "killed" if result.returncode != 0 else "survived"
    except subprocess.TimeoutExpired:
        verdict = "timeout"
    shutil.rmtree(target, ignore_errors=True)
    return ident, unit, kind, verdict


def main():
    build, units = sys.argv[1], set(sys.argv[2:])
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:]]
    rows = [row for row in rows if row[1] in units]
    with concurrent.futures.ThreadPoolExecutor(WORKERS) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, build), rows))
    for ident, unit, kind, verdict in verdicts:
        print(f"{ident} {unit} {kind} {verdict}")

    survivors = [ident for ident, _, _, verdict in verdicts if verdict != "killed"]
    print(f"mutants: {len(verdicts) - len(survivors)} killed of {len(verdicts)}; "
          f"not killed: {' '.join(survivors) or 'none'}")
    sys.exit(1 if survivors or not verdicts else 0)


if __name__ == "__main__":
    main()
