#!/usr/bin/env python3
"""Group the endpoints of a timing report below the setup margin by unit."""

import re
import sys


def unit_of(pin):
    """Instance path of a pin down to the unit level, or the port itself."""
    name = pin.split(" (")[0]
    if "/" not in name:
        return "port"
    parts = name.split("/")[:-1]
    # Name a slice part by the slice and the part
    depth = 2 if parts[0].endswith("u_slice") and len(parts) > 2 else 1
    return "/".join(parts[:depth])


def main():
    units = {}
    inside = False
    for line in open(sys.argv[1], errors="replace"):
        if line.startswith("endpoints below"):
            inside = True
            continue
        if line.startswith("end of endpoints"):
            inside = False
        if not inside:
            continue
        match = re.match(r"(\S+ \([^)]*\))\s+(\S+ \([^)]*\))\s+(-?\d+\.\d+)", line.strip())
        if not match:
            continue
        start, end, slack = match.group(1), match.group(2), float(match.group(3))
        unit = unit_of(end)
        if unit == "port":
            unit = unit_of(start)
        worst = units.setdefault(unit, [0, None])
        worst[0] += 1
        if worst[1] is None or slack < worst[1][0]:
            worst[1] = (slack, start, end)
    print(f"{'unit':40} {'endpoints':>9} {'worst':>8}  worst path")
    for unit, (count, (slack, start, end)) in sorted(units.items(), key=lambda item: item[1][1][0]):
        print(f"{unit:40} {count:9d} {slack:8.1f}  {start} -> {end}")


if __name__ == "__main__":
    main()
