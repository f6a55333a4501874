#!/usr/bin/env python3
# ============================================================================
# layout_report.py : verdict and table row of layout runs
# ============================================================================
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
SUMMARY_KEYS = ("cells", "macros", "cell_area", "die_area", "utilization", "unrouted", "supply_open",
                "supply_macros", "supply_pins", "supply_unjoined")
DRC_KEY = "detailedroute__route__drc_errors"


class RunError(Exception):
    pass


def one_file(run, pattern):
    found = glob.glob(os.path.join(run, pattern))
    if len(found) != 1:
        raise RunError(f"{len(found)} files match {pattern}")
    return found[0]


def read_summary(path):
    slack = {}
    values = {}
    unjoined = []
    with open(path) as summary:
        for line in summary:
            fields = line.split()
            if not fields:
                continue
            if len(fields) == 6 and fields[0] == "slack" and fields[2] == "setup" and fields[4] == "hold":
                slack[fields[1]] = (float(fields[3]), float(fields[5]))
            elif len(fields) == 2 and fields[0] in SUMMARY_KEYS:
                values[fields[0]] = float(fields[1])
            elif len(fields) == 4 and fields[0] == "unjoined_pin":
                unjoined.append(f"{fields[1]}/{fields[2]} ({fields[3]})")
            else:
                raise RunError(f"unparsed line in {path}: {line.rstrip()}")
    for corner in CORNERS:
        if corner not in slack:
            raise RunError(f"no slack for {corner} in {path}")
    for key in SUMMARY_KEYS:
        if key not in values:
            raise RunError(f"no {key} in {path}")
    if len(unjoined) != values["supply_unjoined"]:
        raise RunError(f"{len(unjoined)} unjoined pins listed against a count of "
                       f"{int(values['supply_unjoined'])} in {path}")
    return slack, values, unjoined


def read_time(path):
    wall = peak = exit_status = None
    with open(path) as timing:
        for line in timing:
            if "Elapsed (wall clock) time" in line:
                parts = [float(part) for part in line.rsplit(" ", 1)[1].split(":")]
                wall = sum(part * 60 ** index for index, part in enumerate(reversed(parts)))
            elif "Maximum resident set size (kbytes)" in line:
                peak = int(line.rsplit(":", 1)[1]) / 1024 / 1024
            elif line.strip().startswith("Exit status:"):
                exit_status = int(line.rsplit(":", 1)[1])
    if wall is None or peak is None or exit_status is None:
        raise RunError(f"wall time, peak memory or exit status missing in {path}")
    return wall, peak, exit_status


def hold_buffers(run):
    count = 0
    for log in sorted(glob.glob(os.path.join(run, "logs/asap7/*/base/*.log"))):
        with open(log, errors="replace") as text:
            for match in re.finditer(r"Inserted (\d+) hold buffers", text.read()):
                count += int(match.group(1))
    return count


def report(run):
    row = {"run": os.path.basename(run.rstrip("/")), "commit": "?", "verdict": "FAIL", "why": []}
    try:
        with open(os.path.join(run, "run.txt")) as header:
            words = header.read().split()
        row["size"], row["unit"], row["commit"] = words[1], words[2], " ".join(words[4:])
        row["wall"], row["peak"], exit_status = read_time(os.path.join(run, "time.txt"))
        with open(os.path.join(run, "flow.log"), errors="replace") as flow:
            if re.search(r"Killed|Error 137|signal 9", flow.read()):
                raise RunError("ended by the memory cap")
        if exit_status != 0:
            raise RunError(f"flow exit status {exit_status}")

        slack, values, unjoined = read_summary(one_file(run, "reports/asap7/*/base/6_layout_summary.rpt"))
        with open(one_file(run, "logs/asap7/*/base/5_2_route.json")) as metrics:
            route = json.load(metrics)
        if DRC_KEY not in route:
            raise RunError(f"no {DRC_KEY} in the route metrics")
        row.update(values, slack=slack, drc=int(route[DRC_KEY]), hold_buffers=hold_buffers(run))

        for corner in CORNERS:
            setup, hold = slack[corner]
            if setup < 0:
                row["why"].append(f"setup {setup:.1f} ps at {corner}")
            if hold < 0:
                row["why"].append(f"hold {hold:.1f} ps at {corner}")
        if row["drc"]:
            row["why"].append(f"{row['drc']} DRC violations")
        if values["unrouted"]:
            row["why"].append(f"{int(values['unrouted'])} unrouted nets")
        if values["supply_open"]:
            row["why"].append(f"{int(values['supply_open'])} supply nets with open shapes or pins")
        if values["supply_macros"] != values["macros"]:
            row["why"].append(f"{int(values['macros'] - values['supply_macros'])} macros without supply pins")
        for pin in unjoined:
            row["why"].append(f"macro supply pin {pin} not joined to the grid")
        if not row["why"]:
            row["verdict"] = "PASS"
    except (OSError, ValueError, IndexError, RunError) as error:
        row["why"].append(str(error))
    return row


def print_row(row):
    if "slack" in row:
        slack = row["slack"]
        print(f"{row['verdict']:4} {row['size']:7} {row['unit']:10} {int(row['cells']):7d} {int(row['macros']):3d}"
              f" {row['die_area']:10.0f} {row['utilization']:5.1f}"
              f" {slack['WC'][0]:8.1f} {slack['WC'][1]:8.1f} {slack['BC'][0]:8.1f} {slack['BC'][1]:8.1f}"
              f" {row['drc']:4d} {row['hold_buffers']:5d} {row['wall'] / 60:6.1f} {row['peak']:5.1f}  {row['commit']}")
    else:
        print(f"{row['verdict']:4} {row['run']:18} {row['commit']}")
    for why in row["why"]:
        print(f"     {why}")


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: layout_report.py RUN_DIR...")
    print(f"{'':4} {'size':7} {'unit':10} {'cells':>7} {'mac':>3} {'die um2':>10} {'util':>5}"
          f" {'WC setup':>8} {'WC hold':>8} {'BC setup':>8} {'BC hold':>8} {'drc':>4} {'hold':>5}"
          f" {'min':>6} {'GB':>5}  commit")
    rows = [report(run) for run in sys.argv[1:]]
    for row in rows:
        print_row(row)
    sys.exit(0 if all(row["verdict"] == "PASS" for row in rows) else 1)


if __name__ == "__main__":
    main()
