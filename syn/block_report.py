#!/usr/bin/env python3
# ============================================================================
# block_report.py : own cells and macros of each block synthesis
# ============================================================================
import glob
import os
import re
import sys

STD_CELL = re.compile(r"_ASAP7_75t_[RLS]L?$")


class RunError(Exception):
    pass


def read_stat(path):
    """Cell counts by type of the one module left after flattening."""
    counts = {}
    with open(path) as stat:
        text = stat.read()
    modules = re.findall(r"^=== (\S+) ===", text, re.M)
    if len(modules) != 1:
        raise RunError(f"{len(modules)} modules in {path}")
    for line in text.splitlines():
        fields = line.split()
        if len(fields) >= 2 and re.fullmatch(r"\d+", fields[0]) and re.fullmatch(r"[A-Za-z_]\w*", fields[-1]):
            if fields[-1] not in ("cells", "wires", "bits", "ports", "memories", "processes"):
                counts[fields[-1]] = counts.get(fields[-1], 0) + int(fields[0])
    if not counts:
        raise RunError(f"no cells in {path}")
    return counts


def read_time(path):
    with open(path) as timing:
        text = timing.read()
    status = re.search(r"Exit status: (\d+)", text)
    wall = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not (status and wall and peak):
        raise RunError(f"exit status, wall time or peak memory missing in {path}")
    parts = [float(part) for part in wall.group(1).split(":")]
    seconds = sum(part * 60 ** index for index, part in enumerate(reversed(parts)))
    return int(status.group(1)), seconds, int(peak.group(1)) / 1024 / 1024


def report(run, limit):
    name = os.path.basename(run.rstrip("/"))
    row = {"name": name, "why": []}
    try:
        status, row["wall"], row["peak"] = read_time(os.path.join(run, "time.txt"))
        if status != 0:
            raise RunError(f"flow exit status {status}")
        stats = glob.glob(os.path.join(run, "reports/asap7/*/base/synth_stat.txt"))
        if len(stats) != 1:
            raise RunError(f"{len(stats)} synthesis reports")
        counts = read_stat(stats[0])
        row["cells"] = sum(count for cell, count in counts.items() if STD_CELL.search(cell))
        macros = {cell: count for cell, count in counts.items() if not STD_CELL.search(cell)}
        row["rams"] = sum(count for cell, count in macros.items() if cell.startswith("fake"))
        row["blocks"] = {cell: count for cell, count in macros.items() if not cell.startswith("fake")}
        if row["cells"] > limit:
            row["why"].append(f"{row['cells']} cells, over {limit}")
    except (OSError, ValueError, RunError) as error:
        row["why"].append(str(error))
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: block_report.py LIMIT RUN_DIR...")
    limit = int(sys.argv[1])
    print(f"{'':4} {'run':24} {'cells':>7} {'rams':>5} {'min':>5} {'GB':>5}  blocks")
    failed = False
    for run in sys.argv[2:]:
        row = report(run, limit)
        verdict = "FAIL" if row["why"] else "PASS"
        failed |= bool(row["why"])
        if "cells" in row:
            blocks = " ".join(f"{count} {cell}" for cell, count in sorted(row["blocks"].items()))
            print(f"{verdict:4} {row['name']:24} {row['cells']:7d} {row['rams']:5d}"
                  f" {row['wall'] / 60:5.1f} {row['peak']:5.1f}  {blocks}")
        else:
            print(f"{verdict:4} {row['name']}")
        for why in row["why"]:
            print(f"     {why}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
