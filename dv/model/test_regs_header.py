# ============================================================================
# test_regs_header.py : C register header against the Verilog includes
# ============================================================================
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
INCLUDES = [ROOT / "rtl/include/bxm_defs.vh", ROOT / "rtl/include/bxm_regs_defs.vh"]
HEADER = ROOT / "sw/bxm_regs.h"


def verilog_number(text):
    text = text.replace("_", "")
    match = re.match(r"(\d+)?'([hdb])([0-9A-Fa-f]+)$", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text)


def expected_values():
    values = {}
    for path in INCLUDES:
        for line in path.read_text().splitlines():
            match = re.match(r"`define\s+(BXM_\w+)\s+(\S+)", line)
            if not match:
                continue
            name, text = match.groups()
            field = re.match(r"(\d+):(\d+)$", text)
            if field:
                high, low = map(int, field.groups())
                values[name + "_SHIFT"] = low
                values[name + "_MASK"] = ((1 << (high - low + 1)) - 1) << low
            elif re.match(r"[0-9'_hdbA-Fa-f]+$", text):
                values[name] = verilog_number(text)
    return values


def test_header_matches_includes(tmp_path):
    header = HEADER.read_text()
    names = set(re.findall(r"#define\s+(BXM_\w+)\s", header))
    expected = {name: value for name, value in expected_values().items() if name in names}
    assert len(expected) > 100

    source = tmp_path / "dump.c"
    lines = ['#include <stdio.h>', f'#include "{HEADER}"', "int main(void) {"]
    for name in expected:
        lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({name}));')
    lines += ["  return 0;", "}"]
    source.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "dump"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-pedantic", str(source), "-o", str(binary)],
                   check=True)

    seen = dict(line.split() for line in subprocess.check_output([str(binary)]).decode().splitlines())
    mismatches = [name for name, value in expected.items() if int(seen[name]) != value]
    assert not mismatches, mismatches
