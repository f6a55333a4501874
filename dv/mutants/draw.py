#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines with shuf and append them to the table
# ============================================================================
# Usage: draw.py UNIT COUNT CONTROL TEST
# Draws COUNT lines of rtl/UNIT/*.v with shuf, CONTROL of them from control logic,
# applies the first fixed operator that matches each line, and appends the
# rows to dv/mutants/table.tsv. Lines already in the table, or dropped from it
# because their mutant does not build, are never drawn again.
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
DROPPED = ROOT / "dv/mutants/dropped.tsv"

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"(?<=\w|\))\s\+\s", " - "),
    (r"(?<=\w|\))\s-\s", " + "),
    (r"~(?=\w|\()", ""),
    (r"(?<=\w|\))\s&\s", " | "),
    (r"(?<=\w|\))\s\^\s", " & "),
]

CONTROL = re.compile(r"valid|ready|state|done|kill|busy|count|ptr|grant|ack|err|abort|"
                     r"last|first|pend|full|empty|req|stall|enable|issue|wait")
SKIP = re.compile(r"^\s*(//|`|input|output|parameter|localparam|module|endmodule|wire\s|reg\s|"
                  r"integer|genvar|end|begin|else\s*$|case|default)")


def candidates(unit):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//", 1)[0]
            if not code.strip() or SKIP.match(code):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    mutated = re.sub(pattern, replacement, code, count=1)
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((path.relative_to(ROOT).as_posix(), number, kind,
                                 text.strip(), (mutated + text[len(code):]).strip()))
                    break
    return rows


def shuffled(rows, unit):
    # A fixed random source per unit keeps the draw repeatable
    indices = "\n".join(str(index) for index in range(len(rows)))
    order = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {unit})"], input=indices,
                           capture_output=True, text=True, check=True).stdout.split()
    return [rows[int(index)] for index in order]


def main():
    unit, count, control, test = sys.argv[1], int(sys.argv[2]), int(sys.argv[3]), sys.argv[4]
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    dropped = DROPPED.read_text().splitlines()[1:] if DROPPED.exists() else []
    taken = {tuple(line.split("\t")[2:4]) for line in existing[1:] + dropped}
    pool = [row for row in shuffled(candidates(unit), unit) if (row[0], str(row[1])) not in taken]
    want = {"control": control, "data": count - control}
    picked = []
    for row in pool:
        if want[row[2]] > 0:
            want[row[2]] -= 1
            picked.append(row)
    for row in pool:
        if len(picked) < count and row not in picked:
            picked.append(row)
    if not existing:
        existing = ["id\tunit\tfile\tline\tkind\told\tnew\ttest"]
    next_id = 1 + max([int(line.split("\t")[0][1:]) for line in existing[1:] + dropped] or [0])
    for path, number, kind, old, new in picked[:count]:
        existing.append(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test}")
        next_id += 1
    TABLE.write_text("\n".join(existing) + "\n")


if __name__ == "__main__":
    main()
