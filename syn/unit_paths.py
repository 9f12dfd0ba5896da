#!/usr/bin/env python3
"""Tabulate the cells of each module and the worst paths of each unit of a synthesis run."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def unit_of(pin):
    """Instance path of a pin down to the unit level, or the port group."""
    name = pin.split(" (")[0]
    if "/" not in name:
        return "ports" if "(output)" in pin else "top"
    parts = name.split("/")[:-1]
    depth = 1
    if parts[0].endswith("u_slice") and len(parts) > 1:
        depth = 3 if parts[1] == "u_miss" and len(parts) > 2 else 2
    return "/".join(parts[:depth])


def section(text, first, last):
    """Lines between a section's opening line and the next marker."""
    lines = text.splitlines()
    if first not in lines:
        sys.exit(f"unit_paths: no section '{first}'")
    start = lines.index(first) + 1
    end = next((i for i in range(start, len(lines)) if lines[i] == last), None)
    if end is None:
        sys.exit(f"unit_paths: section '{first}' is not closed")
    return lines[start:end]


def worst_paths(lines):
    """Unit to (slack, start, end) from a summary report."""
    paths = {}
    for line in lines:
        match = re.match(r"(\S+ \([^)]*\))\s+(\S+ \([^)]*\))\s+(-?\d+\.\d+)", line.strip())
        if not match:
            continue
        start, end, slack = match.group(1), match.group(2), float(match.group(3))
        unit = unit_of(end)
        if unit not in paths or slack < paths[unit][0]:
            paths[unit] = (slack, start, end)
    return paths


def main():
    run = Path(sys.argv[1])
    setup = {}
    hold = {}
    below = {}
    for corner in CORNERS:
        text = (run / f"timing_{corner}.txt").read_text(errors="replace")
        setup[corner] = worst_paths(section(text, "unit setup paths", "unit hold paths"))
        hold[corner] = worst_paths(section(text, "unit hold paths", "end of unit paths"))
        if corner == "WC":
            for line in section(text, next(l for l in text.splitlines()
                                           if l.startswith("endpoints below")), "end of endpoints"):
                match = re.match(r"\S+ \([^)]*\)\s+(\S+ \([^)]*\))\s+-?\d+\.\d+", line.strip())
                if match:
                    unit = unit_of(match.group(1))
                    below[unit] = below.get(unit, 0) + 1

    # Cells of each module, submodules included
    stat = (run / f"reports/asap7/{run.name}/base/synth_stat.txt").read_text(errors="replace")
    hierarchy = stat.split("=== design hierarchy ===")[-1]
    print(f"{'cells':>9}  module")
    listed = False
    for line in hierarchy.splitlines():
        line = re.sub(r"^\[[\d.]+\]", "", line)
        match = re.match(r"\s+(\d+)\s+[\d.E+-]+\s+(\S+)\s*$", line)
        if match:
            print(f"{int(match.group(1)):9d}  {match.group(2)}")
            listed = True
        elif listed and not line.strip():
            break
    if not listed:
        sys.exit("unit_paths: no design hierarchy in the statistics")

    # Worst paths of each unit
    units = sorted(set(setup["WC"]) | set(hold["BC"]), key=lambda unit: setup["WC"].get(unit, (0,))[0])
    print(f"\n{'unit':34} {'setup WC':>9} {'setup BC':>9} {'hold WC':>8} {'hold BC':>8} {'below':>6}  worst setup path at WC")
    for unit in units:
        figures = [setup[c].get(unit, (float("nan"),))[0] for c in CORNERS]
        figures += [hold[c].get(unit, (float("nan"),))[0] for c in CORNERS]
        worst = setup["WC"].get(unit)
        path = f"{worst[1]} -> {worst[2]}" if worst else "-"
        print(f"{unit:34} " + " ".join(f"{value:9.1f}" if i < 2 else f"{value:8.1f}"
                                       for i, value in enumerate(figures))
              + f" {below.get(unit, 0):6d}  {path}")


if __name__ == "__main__":
    main()
