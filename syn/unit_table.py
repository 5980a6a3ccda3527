#!/usr/bin/env python3
"""Count the registers and SRAM macros of a flat netlist by unit.

  unit_table.py NETLIST

Registers and macros keep the path of their instance (u_<unit>.), while the names of
the other cells are made up, so those are counted for the whole netlist only.
Registers are the flip-flops and latches of the standard cells.
"""
import re
import sys
from collections import Counter

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(")
REGISTER = re.compile(r"^sg13g2_(s?df|dl)")
MACRO = re.compile(r"^RM_IHPSG13_")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule"}


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__.strip())
    cells, registers, macros = Counter(), Counter(), Counter()
    with open(sys.argv[1]) as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if not match or match.group(1) in KEYWORDS:
                continue
            master, name = match.group(1), match.group(2).lstrip("\\")
            unit = name.split(".")[0][2:] if name.startswith("u_") and "." in name else "top"
            cells[unit] += 1
            if REGISTER.match(master):
                registers[unit] += 1
            if MACRO.match(master):
                macros[unit] += 1
    if not cells:
        sys.exit(f"{sys.argv[1]}: no instances found")
    units = sorted(set(registers) | set(macros), key=lambda u: -registers[u])
    print(f"{'unit':<8} {'registers':>10} {'macros':>7}")
    for unit in units:
        print(f"{unit:<8} {registers[unit]:>10} {macros[unit]:>7}")
    print(f"{'all':<8} {sum(registers.values()):>10} {sum(macros.values()):>7}   {sum(cells.values())} cells")


if __name__ == "__main__":
    main()
