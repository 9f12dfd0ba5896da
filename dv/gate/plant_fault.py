#!/usr/bin/env python3
"""Planted fault in a copy of the gate-level netlist."""

# Deliberate test bug, never part of the design: the response-valid flip-flop of the L1 TLB
# gets its own output on its D input, so it holds whatever it powered up with and ignores
# reset. The L1 module is shared by every ITLB and DTLB of the reduced build, so the fault
# is in all of them. The reset run must then see unknown response valids, and the basic
# test responses that never come or that nobody asked for.

import re
import sys

MODULE = "dz_l1_tlb"
FLOP = "rsp_valid_reg"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: plant_fault.py NETLIST OUT")
    source, out = sys.argv[1], sys.argv[2]
    with open(source) as handle:
        lines = handle.readlines()

    # Find the module and the flip-flop instance inside it
    modules = [
        number
        for number, line in enumerate(lines)
        if re.match(r"^module \\?" + MODULE + r"[$ (]", line)
    ]
    if len(modules) != 1:
        sys.exit(f"plant_fault: {len(modules)} modules named {MODULE}, expected one")
    start = modules[0]
    end = next(n for n in range(start, len(lines)) if lines[n].startswith("endmodule"))
    header = re.compile(r"^\s+(\w+_ASAP7_75t_R)\s+\\?(" + FLOP + r"\$_\S*)\s*\(")
    found = [(n, header.match(lines[n])) for n in range(start, end) if header.match(lines[n])]
    if len(found) != 1:
        sys.exit(f"plant_fault: {len(found)} instances of {FLOP} in {MODULE}, expected one")
    first, match = found[0]
    cell, instance = match.group(1), match.group(2)
    if not cell.startswith("DFF"):
        sys.exit(f"plant_fault: {instance} is a {cell}, not a flip-flop")
    last = next(n for n in range(first, end) if lines[n].rstrip().endswith(");"))

    # Connect D to the net on Q
    pins = {}
    for n in range(first, last + 1):
        pin = re.search(r"\.(\w+)\((.*?)\)(,|\s*\);|$)", lines[n])
        if pin:
            pins[pin.group(1)] = (n, pin.group(2))
    if "D" not in pins or "Q" not in pins:
        sys.exit(f"plant_fault: {instance} has pins {sorted(pins)}, expected D and Q")
    line, old = pins["D"]
    net = pins["Q"][1]
    lines[line] = lines[line].replace(f".D({old})", f".D({net})", 1)
    print(f"plant_fault: {MODULE} {cell} {instance}: D {old} -> {net} (its own Q)")

    with open(out, "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    main()
