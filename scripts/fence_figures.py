#!/usr/bin/env python3
"""Fence figures of the live fence runs, computed again from their logs."""

import argparse
import re
import sys
from pathlib import Path

MIN_FENCES = 100
L2_TARGET = 14
DEFAULT_LOGS = "build/perf_live/top_perf_fence_*.log"

FIGURE = re.compile(
    r"^\[\d+\] fence_figure: (\S+) fence (\d+) core (\d+) issue (\d+) accept (\d+) done (\d+) "
    r"drain (\d+) beyond_drain (-?\d+)$"
)
SUMMARY = re.compile(
    r"^\[\d+\] (\S+): (\d+) fences, beyond drain median (-?\d+) p99 (-?\d+) max (-?\d+), "
    r"acceptance wait max (-?\d+), from acceptance max (-?\d+), PTE reads in flight at issue of "
    r"(\d+) of them$"
)
L2_LINE = re.compile(
    r"^\[\d+\] fence_live: requests issued with the working sets in the L2: (\d+), (\d+) to cold "
    r"pages, (\d+) L1 hits, (\d+) walked or waited on a walk, (\d+) L2 hits with latency median "
    r"(-?\d+) p99 (-?\d+) max (-?\d+)$"
)
TEST_LINE = re.compile(r"^tb_top (\S+): seed (\d+), (\d+) cores, (\d+) slices")


class FigureError(Exception):
    pass


def percentile(values, pct):
    """Nearest rank, as the testbench computes it."""
    ordered = sorted(values)
    index = max((len(ordered) * pct + 99) // 100 - 1, 0)
    return ordered[index]


def target(kind):
    return 32 if kind.startswith("single_address") else 300


def read_log(path):
    """Return the run's test line, its fence kinds and its L2-hit line."""
    text = Path(path).read_text(errors="replace")
    test = None
    figures = {}
    summaries = {}
    l2 = None
    for number, line in enumerate(text.splitlines(), 1):
        where = f"{path}:{number}"
        if test is None and TEST_LINE.match(line):
            test = TEST_LINE.match(line).groups()
        if "fence_figure:" in line:
            match = FIGURE.match(line)
            if not match:
                raise FigureError(f"{where}: unparsable fence line: {line}")
            kind = match.group(1)
            issue, accept, done, drain, value = (int(match.group(i)) for i in range(4, 9))
            if not issue <= accept <= done:
                raise FigureError(f"{where}: issue, acceptance and done out of order: {line}")
            if done - issue - drain != value:
                raise FigureError(f"{where}: done minus issue minus drain is {done - issue - drain}, "
                                  f"the line says {value}")
            figures.setdefault(kind, []).append(value)
        elif " fences, beyond drain " in line:
            match = SUMMARY.match(line)
            if not match:
                raise FigureError(f"{where}: unparsable summary line: {line}")
            kind = match.group(1)
            if kind in summaries:
                raise FigureError(f"{where}: second summary of {kind}")
            summaries[kind] = [int(match.group(i)) for i in (2, 4, 5)]
        elif "requests issued with the working sets in the L2" in line:
            match = L2_LINE.match(line)
            if not match:
                raise FigureError(f"{where}: unparsable L2-hit line: {line}")
            l2 = (int(match.group(5)), int(match.group(7)))
    if test is None:
        raise FigureError(f"{path}: no test line, not a top-level log")
    if not summaries:
        raise FigureError(f"{path}: no fence summary")
    if l2 is None:
        raise FigureError(f"{path}: no L2-hit line")
    for kind in figures:
        if kind not in summaries:
            raise FigureError(f"{path}: fence lines of {kind} without a summary")
    return test, figures, summaries, l2


def check_kind(path, kind, values, summary):
    """Compute one kind's figures and compare them with the testbench's summary."""
    if not values:
        raise FigureError(f"{path}: summary of {kind} without fence lines")
    count, high, top = len(values), percentile(values, 99), max(values)
    if [count, high, top] != summary:
        raise FigureError(f"{path}: {kind} computed as {count} fences p99 {high} max {top}, the "
                          f"summary says {summary[0]} fences p99 {summary[1]} max {summary[2]}")
    if count < MIN_FENCES:
        raise FigureError(f"{path}: {kind} has {count} fences, fewer than {MIN_FENCES}")
    return count, high, top


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="*", help=f"top-level logs (default {DEFAULT_LOGS})")
    args = parser.parse_args()
    paths = [Path(p) for p in args.logs] or sorted(Path(".").glob(DEFAULT_LOGS))
    if not paths:
        print(f"fence_figures: no log matches {DEFAULT_LOGS}")
        print("fence_figures: 0 passed, 1 failed")
        return 1

    # Read every log, then print one row per fence kind
    rows = []
    failures = 0
    for path in paths:
        print(f"fence_figures: reading {path}")
        try:
            if not path.is_file():
                raise FigureError(f"{path}: missing")
            test, figures, summaries, l2 = read_log(path)
            for kind in sorted(summaries):
                count, high, top = check_kind(path, kind, figures.get(kind, []), summaries[kind])
                rows.append((path.stem, test, kind, count, top, high, l2))
        except FigureError as error:
            print(f"fence_figures: ERROR {error}")
            failures += 1
    print(f"{'run':34} {'kind':40} {'fences':>6} {'max':>7} {'p99':>7} {'target':>6} "
          f"{'L2 hits':>7} {'L2 p99':>6}")
    for run, test, kind, count, top, high, l2 in rows:
        print(f"{run:34} {kind:40} {count:6} {top:7} {high:7} {target(kind):6} {l2[0]:7} {l2[1]:6}")
    for run, test, kind, count, top, high, l2 in rows:
        missed = [name for name, value, limit in
                  (("max", top, target(kind)), ("p99", high, target(kind)), ("L2 p99", l2[1],
                                                                             L2_TARGET))
                  if value > limit]
        if missed:
            print(f"fence_figures: {run} {kind} misses its target on {', '.join(missed)} "
                  f"(test {test[0]}, seed {test[1]}, {test[2]} cores, {test[3]} slices)")
    print(f"fence_figures: {len(rows)} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
