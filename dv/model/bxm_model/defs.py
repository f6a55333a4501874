# ============================================================================
# defs.py : constants read from the RTL include files
# ============================================================================
import os
import re

INCLUDE_DIR = os.path.normpath(
    os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "include"))

_DEFINE = re.compile(r"^\s*`define\s+(\w+)\s+([^/\s][^/]*?)\s*(//.*)?$")
_SIZED = re.compile(r"^(\d+)'([hdb])([0-9a-fA-F_]+)$")


def _value(text):
    text = text.strip()
    sized = _SIZED.match(text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2}[sized.group(2)]
        return int(sized.group(3).replace("_", ""), base)
    if re.match(r"^\d+:\d+$", text):
        high, low = (int(x) for x in text.split(":"))
        return (high, low)
    if re.match(r"^\d+$", text):
        return int(text)
    return None


def load(names=("bxm_defs.vh", "bxm_slot_defs.vh")):
    table = {}
    for name in names:
        with open(os.path.join(INCLUDE_DIR, name)) as handle:
            for line in handle:
                match = _DEFINE.match(line)
                if match:
                    value = _value(match.group(2))
                    if value is not None:
                        table[match.group(1)] = value
    return table


D = load()


def get(name):
    return D["BXM_" + name]


def field(word, name):
    high, low = get(name)
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def put(name, value):
    high, low = get(name)
    width = high - low + 1
    assert 0 <= value < (1 << width), (name, value)
    return value << low
