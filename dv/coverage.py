#!/usr/bin/env python3
# ============================================================================
# coverage.py : merged RTL coverage and cover points of the test runs
# ============================================================================
# Usage: coverage.py OUT EXCLUDE BUILD_DIR [BUILD_DIR ...]
import collections
import pathlib
import re
import subprocess
import sys

GOAL = 90.0
COVER_FILES = "dv/sva/*.sv"


class Unparsed(Exception):
    pass


# ----------------------------------------------------------------------------
# Runs and their coverage data
# ----------------------------------------------------------------------------
# Every check of a build's results.txt that simulates must have left its
# coverage.dat. A failed run stops in $fatal before writing one, so only a
# passed run without data is an error of the coverage flow.
def data_files(build_dirs, problems):
    files = []
    for folder in build_dirs:
        results = folder / "results.txt"
        if not results.is_file():
            problems.append(f"{results}: missing, run make test for that build first")
            continue
        for line in results.read_text().splitlines():
            fields = line.split()
            if len(fields) != 3 or fields[0] not in ("PASS", "FAIL"):
                problems.append(f"{results}: unparsed line: {line}")
                continue
            verdict, name, _ = fields
            if name.startswith("top_"):
                data = folder / "cases" / name[4:] / "coverage.dat"
            elif name.startswith("unit_"):
                data = folder / "unit" / name[5:] / "coverage.dat"
            else:
                continue
            if data.is_file():
                files.append(data)
            elif verdict == "PASS":
                problems.append(f"{data}: missing for {name}, which passed")
            else:
                print(f"no coverage data from {name} in {folder}, which failed")
    return files


# ----------------------------------------------------------------------------
# Line and branch counts from the lcov file of verilator_coverage
# ----------------------------------------------------------------------------
def read_info(path):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        match = re.fullmatch(r"(TN|SF|DA|BRDA|BRF|BRH|LF|LH|FNF|FNH):?(.*)", text)
        if text == "end_of_record":
            source = None
            continue
        if not match:
            raise Unparsed(f"{path}:{number}: {text}")
        key, value = match.groups()
        if key == "SF":
            source = value
        elif key == "DA":
            line, count = value.split(",")[:2]
            lines[source][int(line)] = max(lines[source].get(int(line), 0), int(count))
        elif key == "BRDA":
            line, block, arm, taken = value.split(",")
            count = 0 if taken == "-" else int(taken)
            # The same arm comes once per hierarchy that the runs saw, so
            # it counts once and as hit when any instance hit it
            key = (int(line), block, arm)
            branches[source][key] = max(branches[source].get(key, 0), count)
        elif source is None and key != "TN":
            raise Unparsed(f"{path}:{number}: {text} outside a record")
    return lines, branches


# Exclusions: file, line or first-last, kind (line, branch or all) and the
# reason, one a line. Every entry must remove at least one point.
def read_exclusions(path, lines, branches, problems):
    excluded = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 3)
        span = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) > 1 else None
        if len(fields) < 4 or fields[2] not in ("line", "branch", "all") or not span:
            problems.append(f"{path}:{number}: needs file, line or range, line, branch or all, and a reason")
            continue
        source, kind, reason = fields[0], fields[2], fields[3]
        first = int(span.group(1))
        last = int(span.group(2) or first)
        removed = 0
        if kind in ("line", "all"):
            for line in [line for line in lines.get(source, {}) if first <= line <= last]:
                del lines[source][line]
                removed += 1
        if kind in ("branch", "all"):
            for key in [key for key in branches.get(source, {}) if first <= key[0] <= last]:
                del branches[source][key]
                removed += 1
        if not removed:
            problems.append(f"{path}:{number}: no {kind} point at {source}:{fields[1]}")
            continue
        excluded.append((source, fields[1], kind, reason))
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Cover points: cover properties of the checkers and covergroup bins
# ----------------------------------------------------------------------------
FIELD = re.compile(r"\x01([a-z]+)\x02([^\x01]*)")


def read_points(path):
    points = collections.Counter()
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise Unparsed(f"{path}:{number}: {text[:80]}")
        fields = dict(FIELD.findall(match.group(1)))
        kind = fields.get("t", "")
        if kind not in ("user", "covergroup"):
            continue
        if kind == "user":
            name = fields.get("o", "cover")
        else:
            group = fields.get("page", "").rsplit("/", 1)[-1]
            name = ".".join([group] + fields.get("h", "").split(".")[-2:])
        source = fields.get("f", "")
        key = (source, int(fields.get("l", 0)), name)
        points[key] += int(match.group(2))
    return points


# A cover property that no run compiled would not show up at all
def declared_covers(root):
    declared = []
    for file in sorted(root.glob(COVER_FILES)):
        for number, text in enumerate(file.read_text().splitlines(), start=1):
            if re.search(r"\bcover\s+property\b", text):
                declared.append((file.relative_to(root).as_posix(), number))
    return declared


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    if len(sys.argv) < 4:
        sys.exit("usage: coverage.py OUT EXCLUDE BUILD_DIR [BUILD_DIR ...]")
    out, exclude = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2])
    build_dirs = [pathlib.Path(name) for name in sys.argv[3:]]
    root = pathlib.Path.cwd()
    out.mkdir(parents=True, exist_ok=True)
    problems, results = [], []
    report = []

    files = data_files(build_dirs, problems)
    if not files:
        problems.append("no coverage data")
    merged, info = out / "merged.dat", out / "merged.info"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    if files:
        listing = out / "inputs.txt"
        listing.write_text("".join(f"{file}\n" for file in files))
        for command in (["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                        ["verilator_coverage", "--write-info", str(info), str(merged)]):
            done = subprocess.run(command, capture_output=True, text=True)
            if done.returncode != 0:
                problems.append(f"{command[0]} {command[1]} failed: {done.stderr.strip()[-400:]}")
                break

    lines, branches, points, excluded = {}, {}, collections.Counter(), []
    if merged.is_file() and info.is_file():
        try:
            lines, branches = read_info(info)
            points = read_points(merged)
        except Unparsed as where:
            problems.append(f"unparsed line {where}")
        excluded = read_exclusions(exclude, lines, branches, problems)

    # Figures of every RTL file, unit folder and the whole
    sources = sorted(name for name in set(lines) | set(branches) if name.startswith("rtl/"))
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    report.append(f"{'File':44} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for source in sources:
        line_hit = sum(1 for count in lines.get(source, {}).values() if count)
        line_all = len(lines.get(source, {}))
        arm_hit = sum(1 for count in branches.get(source, {}).values() if count)
        arm_all = len(branches.get(source, {}))
        report.append(f"{source:44} {line_hit:6}/{line_all:<6} {percent(line_hit, line_all):6.1f} "
                      f"{arm_hit:6}/{arm_all:<6} {percent(arm_hit, arm_all):6.1f}")
        for group in (source.split("/")[1], "total"):
            figures = totals[group]
            figures[0] += line_hit
            figures[1] += line_all
            figures[2] += arm_hit
            figures[3] += arm_all

    report.append("")
    report.append(f"{'Unit':44} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for group in sorted(totals, key=lambda name: (name == "total", name)):
        line_hit, line_all, arm_hit, arm_all = totals[group]
        line_pct, arm_pct = percent(line_hit, line_all), percent(arm_hit, arm_all)
        report.append(f"{group:44} {line_hit:6}/{line_all:<6} {line_pct:6.1f} "
                      f"{arm_hit:6}/{arm_all:<6} {arm_pct:6.1f}")
        verdict = "PASS" if line_pct >= GOAL and arm_pct >= GOAL else "FAIL"
        results.append(f"{verdict} coverage_{group} coverage")

    report.append("")
    report.append(f"Exclusions: {len(excluded)} (from {exclude})")
    for source, line, kind, reason in excluded:
        report.append(f"  {source}:{line} {kind}: {reason}")

    # Every cover point hit at least once, summed over instances and runs
    summed = collections.Counter()
    for (source, line, name), count in points.items():
        summed[(source, line, name)] += count
    seen_lines = {(source, line) for source, line, _ in summed}
    for source, line in declared_covers(root):
        if (source, line) not in seen_lines:
            summed[(source, line, "cover (not compiled in any run)")] += 0
    by_file = collections.defaultdict(list)
    for key, count in sorted(summed.items()):
        by_file[key[0]].append((key, count))
    report.append("")
    report.append("Cover points")
    for source in sorted(by_file):
        missed = [key for key, count in by_file[source] if count == 0]
        report.append(f"  {source}: {len(by_file[source]) - len(missed)} of {len(by_file[source])} hit")
        for (_, line, name), count in by_file[source]:
            report.append(f"    {'MISSED' if count == 0 else 'hit':6} {line:5} {name} {count}")
        stem = pathlib.Path(source).stem
        results.append(f"{'FAIL' if missed else 'PASS'} cover_{stem} coverage")
    if not by_file:
        problems.append("no cover points found")

    results.append(f"{'FAIL' if problems else 'PASS'} coverage_data coverage")
    if problems:
        report.append("")
        report.append("Problems")
        report += [f"  {problem}" for problem in problems]
    (out / "report.txt").write_text("\n".join(report) + "\n")
    (out / "results.txt").write_text("\n".join(results) + "\n")
    print("\n".join(line for line in report if not line.startswith("    ")))
    sys.exit(1 if any(line.startswith("FAIL") for line in results) else 0)


if __name__ == "__main__":
    main()
