#!/usr/bin/env python3
"""Check the figures of synthesis or layout runs."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
VALUE = r"-?\d+(?:\.\d+)?"
NUMBER = rf"({VALUE})"
KIND = r"(wire|buffers|logic)"

# Lines of the port path section, after the prefix and "ports"
PORT_LINES = {
    "summary": rf"(\w+) (\d+) ({VALUE}|none) inputs (\d+) outputs (\d+) without logic (\d+)",
    "reset": rf"reset (\w+) (\d+) ({VALUE}|none)",
    "bus": rf"bus (\w+) ({VALUE}|unconstrained) (\S+) (\S+) (\d+) {KIND}",
    "path": rf"path (\w+) ({VALUE}|unconstrained) (\S+) (\S+) {KIND}",
    "listed": r"(paths|buses) listed (\w+) (\d+) of (\d+)",
    "end": r"end (\w+)",
    "error": r"error (\w+) (.*)",
}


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


def elapsed(text, name):
    """Seconds of an ORFS log's closing elapsed-time line."""
    match = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)", text, re.MULTILINE)
    if not match:
        raise CheckError(f"no run time in {name}")
    hours, minutes, seconds = match[-1]
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)


def peak_memory(run):
    """Largest peak memory, in MB, of the flow step logs of one run."""
    logs = sorted((run / f"logs/asap7/{run.name}/base").glob("*.log"))
    peaks = [int(kb) for log in logs
             for kb in re.findall(r"Peak memory: (\d+)KB", log.read_text(errors="replace"))]
    if not peaks:
        raise CheckError("no peak memory in the step logs")
    return max(peaks) / 1024


def last_step(run):
    """Name of the last flow step that left a log, to tell where a run stopped."""
    folder = run / f"logs/asap7/{run.name}/base"
    logs = sorted(log.name[:-len(".log")] for log in folder.glob("*.log")
                  if not log.name.endswith(".tmp.log") and log.name[0].isdigit())
    return logs[-1] if logs else "no step"


def port_section(text, prefix):
    """Lines of the port path section, by corner and kind, each split into its fields."""
    section = {corner: {kind: [] for kind in PORT_LINES} for corner in CORNERS}
    for line in text.splitlines():
        if not line.startswith(f"{prefix} ports "):
            continue
        rest = line[len(f"{prefix} ports "):]
        for kind, pattern in PORT_LINES.items():
            match = re.fullmatch(pattern, rest)
            if match:
                break
        else:
            raise CheckError(f"unparsed port path line: {line}")
        fields = list(match.groups())
        # The corner is the first field, except for the listed lines
        corner = fields.pop(1 if kind == "listed" else 0)
        if corner not in section:
            raise CheckError(f"port path line of an unknown corner: {line}")
        section[corner][kind].append(fields)
    return section


def port_paths(text, prefix, figures):
    """Count the input-to-output port paths and their worst setup slack at every corner.

    Adds the count of data and handshake paths, their worst slack per corner and the
    count of reset paths to the figures, and returns the bus pairs of the first corner
    for the log.
    """
    section = port_section(text, prefix)
    counts = set()
    buses = []
    for corner in CORNERS:
        lines = section[corner]
        if not lines["end"]:
            raise CheckError(f"no port path section for {corner}")
        if lines["error"]:
            raise CheckError(f"port path section of {corner}: {lines['error'][0][0]}")
        if len(lines["summary"]) != 1 or len(lines["reset"]) != 1 or len(lines["end"]) != 1:
            raise CheckError(f"port path section of {corner} is incomplete or repeated")
        count, worst, _, _, _ = lines["summary"][0]
        # Check the listed paths and bus pairs against their listed counts and the summary
        listed = {name: (int(shown), int(total)) for name, shown, total in lines["listed"]}
        if sorted(listed) != ["buses", "paths"] or len(lines["listed"]) != 2:
            raise CheckError(f"port path section of {corner} has no listed counts")
        for name, found in (("paths", lines["path"]), ("buses", lines["bus"])):
            shown, total = listed[name]
            if shown != len(found) or shown > total:
                raise CheckError(f"port path section of {corner} lists {len(found)} {name}"
                                 f" but says {shown} of {total}")
        bits = sum(int(bus[3]) for bus in lines["bus"])
        if listed["paths"][1] != int(count) or (listed["buses"][0] == listed["buses"][1]
                                                and bits != int(count)):
            raise CheckError(f"port path counts of {corner} disagree")
        timed = [float(path[0]) for path in lines["path"] if path[0] != "unconstrained"]
        if timed and (worst == "none" or min(timed) < float(worst)):
            raise CheckError(f"port path worst slack of {corner} is above a listed path")
        counts.add((int(count), int(lines["reset"][0][0])))
        figures[f"io {corner}"] = None if worst == "none" else float(worst)
        if corner == CORNERS[0]:
            buses = [f"{source} -> {sink}, {bits} bits, {slack} ps, {kind}"
                     for slack, source, sink, bits, kind in lines["bus"]]
            shown, total = listed["buses"]
            if shown < total:
                buses.append(f"{total - shown} more bus pairs not listed")
    # Every corner times the same netlist, so their path counts must agree
    if len(counts) != 1:
        raise CheckError("port path counts differ between corners")
    figures["io paths"], figures["rst paths"] = counts.pop()
    return buses


def synth_figures(run, design):
    """Pre-placement slack per corner, the cell count and the run time of one synthesis run."""
    figures = {}
    texts = []
    for corner in CORNERS:
        text = read(run / f"timing_{corner}.txt")
        figures[f"setup {corner}"] = figure(text, rf"^worst slack max {NUMBER}", f"setup slack {corner}")
        figures[f"hold {corner}"] = figure(text, rf"^worst slack min {NUMBER}", f"hold slack {corner}")
        texts.append(text)
    buses = port_paths("\n".join(texts), "timing", figures)
    stat = read(run / f"reports/asap7/{run.name}/base/synth_stat.txt")
    # The last cell count of the statistics is the whole design
    figures["cells"] = figure(
        stat, r"^(?:\[[\d.]+\])?\s*(\d+)\s+[\d.E+-]+\s+cells\s*$", "cell count")
    logs = run / f"logs/asap7/{run.name}/base"
    figures["minutes"] = sum(
        elapsed(read(logs / name), name) for name in ("1_1_yosys_canonicalize.log", "1_2_yosys.log")) / 60
    return figures, buses


def port_delays(run, design):
    """Ports of the routed netlist that lack a separate min or max delay."""
    netlist = read(run / f"results/asap7/{run.name}/base/6_final.v")
    header = re.search(rf"module\s+{re.escape(design)}\s*\((.*?)\);", netlist, re.DOTALL)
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
    """Routed slack per corner, cells, macros, unrouted nets, router violations and run time."""
    if not run.is_dir():
        raise CheckError("not run, no work folder")
    record = read(run / "elapsed.txt")
    status = figure(record, rf"^status {NUMBER}", "exit status of the layout run")
    if status != 0:
        raise CheckError(f"layout run exited with status {status:g}, last step {last_step(run)}")
    text = read(run / "signoff.log")
    if "signoff end" not in text:
        raise CheckError("sign-off report is cut short")
    if "signoff parasitics spef" not in text:
        raise CheckError("sign-off timed without extracted parasitics")
    figures = {}
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            figures[f"{kind} {corner}"] = figure(
                text, rf"^signoff slack {kind} {corner} {NUMBER}", f"{kind} slack {corner}")
    for name in ("cells", "macros", "unrouted"):
        figures[name] = figure(text, rf"^signoff {name} {NUMBER}", name)
    buses = port_paths(text, "signoff", figures)
    route_log = read(run / f"logs/asap7/{run.name}/base/5_2_route.log")
    figures["drc"] = figure(route_log, rf"Number of violations = {NUMBER}", "router violations")
    missing, count = port_delays(run, design)
    figures["ports"] = count
    figures["ports without min and max delay"] = len(missing)
    if missing:
        print(f"flow_check: {run.name} ports without separate min and max delays: "
              + " ".join(missing[:20]))
    figures["minutes"] = figure(record, rf"^elapsed {NUMBER}", "run time") / 60
    figures["peak MB"] = peak_memory(run)
    return figures, buses


def failures_of(mode, figures, setup_margin):
    failures = []
    for corner in CORNERS:
        least = setup_margin if corner == "WC" else 0.0
        if figures[f"setup {corner}"] < least:
            failures.append(f"setup slack at {corner} below {least:g} ps")
        # Hold is repaired during layout, so only a routed run must hold it
        if mode == "pnr" and figures[f"hold {corner}"] < 0.0:
            failures.append(f"negative hold slack at {corner}")
    if mode == "pnr":
        for name in ("unrouted", "drc", "ports without min and max delay"):
            if figures[name] != 0:
                failures.append(f"{name} is {figures[name]:g}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("synth", "pnr"))
    parser.add_argument("runs", nargs="+", help="work folder and top of each run, as FOLDER:TOP")
    parser.add_argument("--setup-margin", type=float, default=0.0,
                        help="least setup slack at WC in ps")
    parser.add_argument("--table", type=Path, help="file for the table of figures")
    args = parser.parse_args()

    columns = ["cells", "macros", "setup WC", "hold WC", "setup BC", "hold BC", "drc", "unrouted",
               "io paths", "io WC", "io BC", "rst paths", "minutes", "peak MB"] if args.mode == "pnr" else [
               "cells", "setup WC", "hold WC", "setup BC", "hold BC", "io paths", "io WC", "io BC",
               "rst paths", "minutes"]
    rows = [f"{'unit':16}" + "".join(f"{name:>10}" for name in columns) + "  result"]
    failed = 0
    for spec in args.runs:
        folder, _, design = spec.partition(":")
        run = Path(folder)
        print(f"flow_check: reading the {args.mode} reports of {run}")
        try:
            figures, buses = (synth_figures(run, design) if args.mode == "synth"
                              else pnr_figures(run, design))
        except CheckError as error:
            if args.mode == "pnr" and run.is_dir() and "last step" not in str(error):
                error = f"{error}, last step {last_step(run)}"
            print(f"flow_check: FAIL {run.name} {error}")
            rows.append(f"{run.name:16}" + "".join(f"{'-':>10}" for _ in columns) + f"  FAIL {error}")
            failed += 1
            continue
        for name, value in figures.items():
            print(f"flow_check: {run.name} {name} = {'none' if value is None else f'{value:g}'}")
        for bus in buses:
            print(f"flow_check: {run.name} input to output port path {bus}")
        failures = failures_of(args.mode, figures, args.setup_margin)
        for failure in failures:
            print(f"flow_check: FAIL {run.name} {failure}")
        print(f"flow_check: {'FAIL' if failures else 'PASS'} {run.name} {design} {args.mode}")
        rows.append(f"{run.name:16}" + "".join(
            f"{'-':>10}" if figures[name] is None
            else f"{figures[name]:10.0f}" if name in ("cells", "macros", "drc", "unrouted", "io paths",
                                                      "rst paths", "peak MB")
            else f"{figures[name]:10.1f}" for name in columns)
                    + f"  {'FAIL ' + '; '.join(failures) if failures else 'PASS'}")
        failed += bool(failures)

    print("\n".join(rows))
    if args.table:
        args.table.write_text("\n".join(rows) + "\n")
    print(f"flow_check: {len(args.runs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
