#!/usr/bin/env python3
"""Planted fault in a copy of the gate-level netlist."""

# Deliberate test bug, never part of the design: the AND gate that drives the L1 TLB's
# response valid from its register and the inverted reset becomes a NAND gate. The valid
# is then high in reset and high whenever the L1 has no response. The L1 module is shared
# by every ITLB and DTLB of the reduced build, so the fault is in all of them. The reset
# run must find the valid high in reset, and the basic test must see responses that
# nobody asked for.

import re
import sys

MODULE = "dz_l1_tlb"
OUTPUT = "m_rsp_valid"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: plant_fault.py NETLIST OUT")
    source, out = sys.argv[1], sys.argv[2]
    with open(source) as handle:
        lines = handle.readlines()

    # Find the module
    modules = [
        number
        for number, line in enumerate(lines)
        if re.match(r"^module \\?" + MODULE + r"[$ (]", line)
    ]
    if len(modules) != 1:
        sys.exit(f"plant_fault: {len(modules)} modules named {MODULE}, expected one")
    start = modules[0]
    end = next(n for n in range(start, len(lines)) if lines[n].startswith("endmodule"))

    # Find the cell that drives the output
    header = re.compile(r"^\s+(\w+_ASAP7_75t_R)\s+(\S+)\s*\(\s*$")
    drivers = []
    cell_line = None
    for n in range(start, end):
        match = header.match(lines[n])
        if match:
            cell_line = (n, match.group(1), match.group(2))
        elif cell_line and re.search(r"\.Y\(" + OUTPUT + r"\)", lines[n]):
            drivers.append(cell_line)
    if len(drivers) != 1:
        sys.exit(f"plant_fault: {len(drivers)} cells drive {OUTPUT} in {MODULE}, expected one")
    line, cell, instance = drivers[0]
    if not re.match(r"AND2x\w+_ASAP7_75t_R$", cell):
        sys.exit(f"plant_fault: {OUTPUT} is driven by a {cell}, not a two-input AND gate")

    # Swap the gate for the NAND gate of the same drive, a type the netlist already uses so
    # that the cell check covers it
    swapped = "N" + cell
    if not any(re.match(r"^\s+" + swapped + r"\s", text) for text in lines):
        sys.exit(f"plant_fault: the netlist uses no {swapped}")
    lines[line] = lines[line].replace(cell, swapped, 1)
    print(f"plant_fault: {MODULE} {instance} driving {OUTPUT}: {cell} -> {swapped}")

    with open(out, "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    main()
