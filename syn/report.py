#!/usr/bin/env python3
# ============================================================================
# report.py : per-unit synthesis and timing table
# ============================================================================
"""Gather cells, area and slack of each unit and fail on any gap."""

import re
import sys
from pathlib import Path

STAT = ("cells", "area", "worst_slack", "tns")
GROUPS = 6
MARGIN = 300.0


def register(name):
    """Strip bit indices and mapped-cell suffixes from a pin or port name."""
    name = re.sub(r"\$_.*$", "", name.split(" ")[0])
    name = re.sub(r"/[A-Z]+[0-9]*$", "", name)
    return re.sub(r"\[\d+\]", "", name)


def read_unit(out, unit):
    matches = list(out.glob(f"reports/asap7/*_{unit}/base/bxm_sta.rpt"))
    if len(matches) != 1:
        raise ValueError("no timing report")
    text = matches[0].read_text()
    head = dict(line.split() for line in text.splitlines()[:len(STAT)])
    if tuple(head) != STAT:
        raise ValueError("summary lines missing")
    row = {key: float(value) for key, value in head.items()}

    # Paths, worst first, grouped by start and end register
    paths = re.findall(r"Startpoint: (\S+).*?Endpoint: (\S+).*?\n\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)",
                       text, re.S)
    if not paths:
        raise ValueError("no paths")
    groups = {}
    for start, end, slack, _ in paths:
        key = (register(start), register(end))
        if key not in groups:
            groups[key] = float(slack)
    row["groups"] = sorted(groups.items(), key=lambda item: item[1])
    if abs(row["groups"][0][1] - row["worst_slack"]) > 0.5:
        raise ValueError("worst path does not match worst slack")

    # Synthesis and timing are separate runs, each with its own time record
    row["seconds"] = row["cpu_s"] = row["peak_mb"] = 0
    for step in ("time", "sta.time"):
        times = (out / f"{unit}.{step}").read_text()
        if re.search(r"Exit status: (\d+)", times).group(1) != "0":
            raise ValueError(f"{step} step failed")
        clock = re.search(r"Elapsed.*: (\S+)", times).group(1).split(".")[0].split(":")
        row["seconds"] += sum(int(part) * 60 ** index for index, part in enumerate(reversed(clock)))
        row["cpu_s"] += round(sum(float(value) for value in
                                  re.findall(r"(?:User|System) time \(seconds\): ([\d.]+)", times)))
        peak = int(re.search(r"Maximum resident set size \(kbytes\): (\d+)", times).group(1)) // 1024
        row["peak_mb"] = max(row["peak_mb"], peak)
    return row


def main():
    out = Path(sys.argv[1])
    leaf_out = Path(sys.argv[2])
    names = sys.argv[3:]
    leaves = names[:names.index("--")] if "--" in names else []
    names = [name for name in names if name != "--"]
    failed = []
    print(f"{'unit':<10} {'cells':>9} {'area_um2':>11} {'slack_ps':>9} {'tns_ps':>12} {'time_s':>7} {'cpu_s':>6} {'peak_MB':>8}")
    rows = {}
    for unit in names:
        try:
            rows[unit] = row = read_unit(leaf_out if unit in leaves else out, unit)
        except (OSError, ValueError, AttributeError) as error:
            print(f"{unit:<10} FAIL {error}")
            failed.append(unit)
            continue
        print(f"{unit:<10} {row['cells']:>9.0f} {row['area']:>11.1f} {row['worst_slack']:>9.1f} "
              f"{row['tns']:>12.1f} {row['seconds']:>7d} {row['cpu_s']:>6d} {row['peak_mb']:>8d}")
    # Units hold their lanes, so the leaves stay out of the total
    units = [row for unit, row in rows.items() if unit not in leaves]
    if units:
        print(f"{'total':<10} {sum(r['cells'] for r in units):>9.0f} "
              f"{sum(r['area'] for r in units):>11.1f}")

    # Worst paths
    print()
    for unit, row in rows.items():
        for (start, end), slack in row["groups"][:GROUPS]:
            if slack < MARGIN or (start, end) == row["groups"][0][0]:
                print(f"{unit:<10} {slack:>8.1f}  {start}  ->  {end}")

    if failed:
        print(f"FAIL synth: {' '.join(failed)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
