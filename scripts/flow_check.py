#!/usr/bin/env python3
"""Check the figures of a synthesis or layout run."""

import argparse
import glob
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"


class CheckError(Exception):
    pass


def read(path):
    path = Path(path)
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text(errors="replace")


def figure(text, pattern, name):
    matches = re.findall(pattern, text, re.MULTILINE)
    if not matches:
        raise CheckError(f"no figure for {name}")
    return float(matches[-1])


def synth_figures(run, design):
    """Pre-placement slack per corner and the cell count of one synthesis run."""
    figures = {}
    for corner in CORNERS:
        text = read(run / f"timing_{corner}.txt")
        figures[f"setup {corner}"] = figure(text, rf"^worst slack max {NUMBER}", f"setup slack {corner}")
        figures[f"hold {corner}"] = figure(text, rf"^worst slack min {NUMBER}", f"hold slack {corner}")
    stat = read(run / f"reports/asap7/{run.name}/base/synth_stat.txt")
    # The last cell count of the statistics is the whole design
    figures["cells"] = figure(
        stat, r"^(?:\[[\d.]+\])?\s*(\d+)\s+[\d.E+-]+\s+cells\s*$", "cell count")
    return figures


def port_delays(run, design):
    """Ports of the routed netlist that lack a separate min or max delay."""
    netlist = read(run / f"results/asap7/{run.name}/base/6_final.v")
    header = re.search(rf"module\s+{design}\s*\((.*?)\);", netlist, re.DOTALL)
    if not header:
        raise CheckError("no port list in the routed netlist")
    ports = {re.sub(r"[\\\s]", "", name) for name in header.group(1).split(",")}
    sdc = read(run / f"results/asap7/{run.name}/base/6_final.sdc")
    seen = {}
    for line in sdc.splitlines():
        kind = re.match(r"set_(input|output)_delay\b", line)
        if not kind:
            continue
        bound = "min" if " -min" in line else "max" if " -max" in line else "both"
        for group in re.findall(r"get_ports\s+\{([^}]*)\}|get_ports\s+(\S+)\]", line):
            for name in " ".join(group).split():
                base = re.sub(r"\[\d+\]$", "", name.strip("{}\\"))
                seen.setdefault(base, set()).update({"min", "max"} if bound == "both" else {bound})
    clocks = set(re.findall(r"create_clock.*get_ports\s+\{?(\w+)", sdc))
    missing = sorted(p for p in ports - clocks if seen.get(p) != {"min", "max"})
    return missing, len(ports)


def pnr_figures(run, design):
    """Routed slack per corner, cells, macros, unrouted nets and router violations."""
    text = read(run / "signoff.log")
    if "signoff end" not in text:
        raise CheckError("sign-off report is cut short")
    figures = {}
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            figures[f"{kind} {corner}"] = figure(
                text, rf"^signoff slack {kind} {corner} {NUMBER}", f"{kind} slack {corner}")
    for name in ("cells", "macros", "unrouted"):
        figures[name] = figure(text, rf"^signoff {name} {NUMBER}", name)
    route_logs = glob.glob(str(run / f"logs/asap7/{run.name}/base/5_2_route.log"))
    if not route_logs:
        raise CheckError("missing detailed route log")
    figures["drc"] = figure(read(route_logs[0]), rf"Number of violations = {NUMBER}", "router violations")
    missing, count = port_delays(run, design)
    figures["ports"] = count
    figures["ports without min and max delay"] = len(missing)
    if missing:
        print("flow_check: ports without separate min and max delays: " + " ".join(missing[:20]))
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("synth", "pnr"))
    parser.add_argument("run", type=Path, help="work folder of the run")
    parser.add_argument("design", help="top module")
    parser.add_argument("--setup-margin", type=float, default=0.0,
                        help="least setup slack at WC in ps")
    args = parser.parse_args()

    print(f"flow_check: reading the {args.mode} reports of {args.run}")
    try:
        if args.mode == "synth":
            figures = synth_figures(args.run, args.design)
        else:
            figures = pnr_figures(args.run, args.design)
    except CheckError as error:
        print(f"flow_check: FAIL {error}")
        return 1

    failures = []
    for name, value in figures.items():
        print(f"flow_check: {name} = {value:g}")
    for corner in CORNERS:
        least = args.setup_margin if corner == "WC" else 0.0
        if figures[f"setup {corner}"] < least:
            failures.append(f"setup slack at {corner} below {least:g} ps")
        # Hold is repaired during layout, so only a routed run must hold it
        if args.mode == "pnr" and figures[f"hold {corner}"] < 0.0:
            failures.append(f"negative hold slack at {corner}")
    if args.mode == "pnr":
        for name in ("unrouted", "drc", "ports without min and max delay"):
            if figures[name] != 0:
                failures.append(f"{name} is {figures[name]:g}")
    for failure in failures:
        print(f"flow_check: FAIL {failure}")
    print(f"flow_check: {'FAIL' if failures else 'PASS'} {args.design} {args.mode}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
