#!/usr/bin/env python3
# ============================================================================
# summary.py : test results against the known-failure list
# ============================================================================
import sys

known_path, result_paths = sys.argv[1], sys.argv[2:]

known = set()
with open(known_path) as handle:
    for line in handle:
        fields = line.split("#", 1)[0].split()
        if len(fields) != 2:
            continue
        builds = ("large", "small") if fields[1] == "both" else (fields[1],)
        known.update((fields[0], build) for build in builds)

# Each top-level run gives two checks, top_<case> and lane_<case>, and a
# run without its lane verdict fails
results = []
passed = failed = expected = 0
for path in result_paths:
    for line in open(path):
        fields = line.split()
        if len(fields) != 3 or fields[0] not in ("PASS", "FAIL"):
            failed += 1
            print(f"FAILED: unparsed line in {path}: {line.rstrip()}")
            continue
        results.append(tuple(fields))
named = {(name, build) for _, name, build in results}
for _, name, build in list(results):
    lane = "lane_" + name[len("top_"):]
    if name.startswith("top_") and (lane, build) not in named:
        failed += 1
        named.add((lane, build))
        print(f"FAILED: {lane} {build}, no lane verdict")

for verdict, name, build in results:
    if verdict == "PASS":
        passed += 1
        if (name, build) in known:
            print(f"unexpected pass: {name} {build} is listed as a known failure")
    elif (name, build) in known:
        expected += 1
        print(f"known failure: {name} {build}")
    else:
        failed += 1
        print(f"FAILED: {name} {build}")

if passed + failed + expected == 0:
    print("no test ran")
    sys.exit(1)
print(f"known failures: {expected}")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
