#!/usr/bin/env python3
# ============================================================================
# layout_netlist.py : strip parameters from black-box lane instances
# ============================================================================
import re
import sys

# Yosys keeps the parameters on a black-box instance, which the OpenROAD
# Verilog reader rejects. Every lane leaf is built at its default widths, so
# the parameter list is dropped and the instance binds to the leaf macro.
PARAMETERS = re.compile(r"#\(\s*(\.\w+\([^()]*\)\s*,?\s*)+\)")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: layout_netlist.py NETLIST")
    with open(sys.argv[1]) as netlist:
        text = netlist.read()
    text, count = PARAMETERS.subn("", text)
    with open(sys.argv[1], "w") as netlist:
        netlist.write(text)
    print(f"layout_netlist.py: {count} parameter lists removed from {sys.argv[1]}")


if __name__ == "__main__":
    main()
