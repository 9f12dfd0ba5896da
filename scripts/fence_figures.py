#!/usr/bin/env python3
"""Fence figures of the live fence runs, computed again from their logs."""

import argparse
import re
import sys
from pathlib import Path

MIN_FENCES = 100
L2_TARGET = 14
DEFAULT_LOGS = ("build/perf_live/top_perf_fence_*.log", "build/perf_live/top_fence_drain.log")

# Response bound of the interface specification, section Response time under fences
BOUND_QUEUE = 9
BOUND_WALK_ACCESSES = 39
BOUND_ACCESS_OVERHEAD = 4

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
L2_KIND_LINE = re.compile(
    r"^\[\d+\] fence_live: stated load after (\S+): (\d+) requests, (\d+) L2 hits with latency "
    r"median (-?\d+) p99 (-?\d+) max (-?\d+), target (14|none)$"
)
GUARD_EPISODE = re.compile(r"^\[\d+\] guard_episode: first (\d+) last (\d+) cycles (\d+)$")
GUARD_LINE = re.compile(
    r"^\[\d+\] fence_guard: (\d+) episodes, (\d+) cycles in total, longest (\d+), (\d+) cycles "
    r"with a fence presented, seen at the fence ports of cores with no fence pending in (\d+) of "
    r"(\d+) cycles$"
)
RESPONSE_LINE = re.compile(
    r"^\[\d+\] response_time: longest (\d+) cycles( and still open)?, request (\d+) core (\d+) "
    r"([ID]) side va ([0-9a-f]+) (V=0 ASID \d+|V=1 ASID \d+ VMID \d+) on ([a-z -]+), accepted "
    r"(\d+); bound (\d+) cycles for restart limit (\d+), (\d+) cores and memory latency (\d+)$"
)
REFILL_GROUP = re.compile(
    r"^\[\d+\] refill_group: (\S+) (host|guest) issue (\d+) done (\d+) (?:"
    r"before (\d+) of (\d+) back at (\d+) refill (\d+)|"
    r"before (\d+) of (\d+) not back by (\d+), at least (\d+)|"
    r"no sample, (\d+) requests before the fence)$"
)
REFILL_LINE = re.compile(
    r"^\[\d+\] refill: (\S+): (\d+) back, median (-?\d+) max (-?\d+) cycles, (\d+) not back "
    r"before the next fence, (\d+) without a sample$"
)
TEST_LINE = re.compile(r"^tb_top (\S+): seed (\d+), (\d+) cores, (\d+) slices")


class Run:
    """What one log holds."""

    def __init__(self):
        self.test = None
        self.figures = {}
        self.summaries = {}
        self.l2 = None
        self.l2_after = {}
        self.episodes = []
        self.guard = None
        self.response = None
        self.refill_groups = {}
        self.refills = {}


class FigureError(Exception):
    pass


def percentile(values, pct):
    """Nearest rank, as the testbench computes it."""
    ordered = sorted(values)
    index = max((len(ordered) * pct + 99) // 100 - 1, 0)
    return ordered[index]


def target(kind):
    return 32 if kind.startswith("single_address") else 300


def response_bound(restart_limit, cores, latency):
    """(R + 1) * Q * W with R = (STARVE_LIMIT + NUM_CORES + 1)^2 - 1 and W = 39 * (L + 4)."""
    restarts = (restart_limit + cores + 1) ** 2 - 1
    return (restarts + 1) * BOUND_QUEUE * BOUND_WALK_ACCESSES * (latency + BOUND_ACCESS_OVERHEAD)


def parse(where, pattern, line, what):
    match = pattern.match(line)
    if not match:
        raise FigureError(f"{where}: unparsable {what} line: {line}")
    return match


def read_fence_line(where, line, run):
    match = parse(where, FIGURE, line, "fence")
    kind = match.group(1)
    issue, accept, done, drain, value = (int(match.group(i)) for i in range(4, 9))
    if not issue <= accept <= done:
        raise FigureError(f"{where}: issue, acceptance and done out of order: {line}")
    if done - issue - drain != value:
        raise FigureError(f"{where}: done minus issue minus drain is {done - issue - drain}, "
                          f"the line says {value}")
    run.figures.setdefault(kind, []).append(value)


def read_refill_group(where, line, run):
    match = parse(where, REFILL_GROUP, line, "refill group")
    kind, issue, done = match.group(1), int(match.group(3)), int(match.group(4))
    groups = run.refill_groups.setdefault(kind, {"back": [], "not_back": 0, "no_sample": 0})
    if match.group(8) is not None:
        back, refill = int(match.group(7)), int(match.group(8))
        if back - done != refill or issue > done:
            raise FigureError(f"{where}: refill {refill} is not back minus done: {line}")
        groups["back"].append(refill)
    elif match.group(12) is not None:
        if int(match.group(11)) - done != int(match.group(12)):
            raise FigureError(f"{where}: lower bound is not next issue minus done: {line}")
        groups["not_back"] += 1
    else:
        groups["no_sample"] += 1


def read_line(where, line, run):
    """Sort one line by its marker, then parse it whole."""
    if run.test is None and TEST_LINE.match(line):
        run.test = TEST_LINE.match(line).groups()
    if "fence_figure:" in line:
        read_fence_line(where, line, run)
    elif " fences, beyond drain " in line:
        match = parse(where, SUMMARY, line, "summary")
        if match.group(1) in run.summaries:
            raise FigureError(f"{where}: second summary of {match.group(1)}")
        run.summaries[match.group(1)] = [int(match.group(i)) for i in (2, 4, 5)]
    elif "requests issued with the working sets in the L2" in line:
        match = parse(where, L2_LINE, line, "L2-hit")
        run.l2 = (int(match.group(5)), int(match.group(7)))
    elif "fence_live: stated load after " in line:
        match = parse(where, L2_KIND_LINE, line, "L2-hit by kind")
        run.l2_after[match.group(1)] = (int(match.group(3)), int(match.group(5)), match.group(7))
    elif "guard_episode:" in line:
        match = parse(where, GUARD_EPISODE, line, "guard episode")
        first, last, length = (int(match.group(i)) for i in (1, 2, 3))
        if last < first or last - first + 1 != length:
            raise FigureError(f"{where}: guard episode length is not last minus first plus one")
        run.episodes.append(length)
    elif "fence_guard:" in line:
        match = parse(where, GUARD_LINE, line, "guard")
        if run.guard is not None:
            raise FigureError(f"{where}: second guard line")
        run.guard = [int(match.group(i)) for i in range(1, 7)]
        if run.guard[3] > run.guard[1]:
            raise FigureError(f"{where}: more cycles with a fence presented than guarded cycles")
    elif "response_time:" in line:
        match = parse(where, RESPONSE_LINE, line, "response time")
        if run.response is not None:
            raise FigureError(f"{where}: second response-time line")
        longest, bound = int(match.group(1)), int(match.group(10))
        restart_limit, cores, latency = (int(match.group(i)) for i in (11, 12, 13))
        if bound != response_bound(restart_limit, cores, latency):
            raise FigureError(f"{where}: bound {bound} differs from the formula's "
                              f"{response_bound(restart_limit, cores, latency)}")
        run.response = (longest, match.group(2) is not None, bound,
                        f"core {match.group(4)} {match.group(5)} side, {match.group(7)}, "
                        f"{match.group(8)}")
    elif "refill_group:" in line:
        read_refill_group(where, line, run)
    elif "] refill: " in line:
        match = parse(where, REFILL_LINE, line, "refill")
        run.refills[match.group(1)] = [int(match.group(i)) for i in range(2, 7)]


def read_log(path):
    """Return what the run printed, checking the lines against each other."""
    text = Path(path).read_text(errors="replace")
    run = Run()
    for number, line in enumerate(text.splitlines(), 1):
        read_line(f"{path}:{number}", line, run)
    if run.test is None:
        raise FigureError(f"{path}: no test line, not a top-level log")
    if run.guard is None:
        raise FigureError(f"{path}: no guard line")
    if run.response is None:
        raise FigureError(f"{path}: no response-time line")
    if [len(run.episodes), sum(run.episodes), max(run.episodes, default=0)] != run.guard[:3]:
        raise FigureError(f"{path}: guard episodes add up to {len(run.episodes)} episodes of "
                          f"{sum(run.episodes)} cycles, the guard line says {run.guard[:3]}")
    for kind, groups in run.refill_groups.items():
        back = groups["back"]
        computed = [len(back), percentile(back, 50) if back else -1, max(back, default=-1),
                    groups["not_back"], groups["no_sample"]]
        if run.refills.get(kind) != computed:
            raise FigureError(f"{path}: refill of {kind} computed as {computed}, the summary says "
                              f"{run.refills.get(kind)}")
    if run.test[0] == "fence_drain":
        return run
    if not run.summaries:
        raise FigureError(f"{path}: no fence summary")
    if run.l2 is None:
        raise FigureError(f"{path}: no L2-hit line")
    for kind in run.figures:
        if kind not in run.summaries:
            raise FigureError(f"{path}: fence lines of {kind} without a summary")
    for kind in run.summaries:
        base = kind.rsplit("_", 2)[0] if kind.endswith(("_one_core", "_all_cores")) else kind
        if base not in run.l2_after:
            raise FigureError(f"{path}: no L2-hit line after {base}")
        if kind not in run.refills:
            raise FigureError(f"{path}: no refill summary of {kind}")
    return run


def check_kind(path, kind, values, summary, min_fences):
    """Compute one kind's figures and compare them with the testbench's summary."""
    if not values:
        raise FigureError(f"{path}: summary of {kind} without fence lines")
    count, high, top = len(values), percentile(values, 99), max(values)
    if [count, high, top] != summary:
        raise FigureError(f"{path}: {kind} computed as {count} fences p99 {high} max {top}, the "
                          f"summary says {summary[0]} fences p99 {summary[1]} max {summary[2]}")
    if count < min_fences:
        raise FigureError(f"{path}: {kind} has {count} fences, fewer than {min_fences}")
    return count, high, top


def kind_base(kind):
    """Fence kind without the run's mode, as the L2-hit lines name it."""
    return kind.rsplit("_", 2)[0] if kind.endswith(("_one_core", "_all_cores")) else kind


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="*", help=f"top-level logs (default {' '.join(DEFAULT_LOGS)})")
    parser.add_argument("--min-fences", type=int, default=MIN_FENCES,
                        help=f"fences each kind needs (default {MIN_FENCES})")
    args = parser.parse_args()
    paths = [Path(p) for p in args.logs]
    if not paths:
        paths = sorted(path for pattern in DEFAULT_LOGS for path in Path(".").glob(pattern))
    if not paths:
        print(f"fence_figures: no log matches {' '.join(DEFAULT_LOGS)}")
        print("fence_figures: 0 passed, 1 failed")
        return 1

    # Read every log, then print one row per fence kind and one per run
    rows = []
    runs = []
    failures = 0
    for path in paths:
        print(f"fence_figures: reading {path}")
        try:
            if not path.is_file():
                raise FigureError(f"{path}: missing")
            run = read_log(path)
            for kind in sorted(run.summaries):
                count, high, top = check_kind(path, kind, run.figures.get(kind, []),
                                              run.summaries[kind], args.min_fences)
                rows.append((path.stem, run, kind, count, top, high))
            runs.append((path.stem, run))
        except FigureError as error:
            print(f"fence_figures: ERROR {error}")
            failures += 1
    print(f"{'run':34} {'kind':40} {'fences':>6} {'max':>7} {'p99':>7} {'target':>6} "
          f"{'L2 p99':>6} {'L2 tgt':>6} {'refill med':>10} {'refill max':>10} {'not back':>8}")
    for name, run, kind, count, top, high in rows:
        l2_hits, l2_p99, l2_target = run.l2_after[kind_base(kind)]
        refill = run.refills[kind]
        print(f"{name:34} {kind:40} {count:6} {top:7} {high:7} {target(kind):6} {l2_p99:6} "
              f"{l2_target:>6} {refill[1]:10} {refill[2]:10} {refill[3]:8}")
    print(f"{'run':34} {'guard episodes':>14} {'guard cycles':>12} {'longest response':>16} "
          f"{'bound':>10}  request")
    for name, run in runs:
        longest, still_open, bound, where = run.response
        print(f"{name:34} {run.guard[0]:14} {run.guard[1]:12} {longest:16} {bound:10}  {where}"
              f"{' (still open)' if still_open else ''}")

    # Name every missed target
    for name, run, kind, count, top, high in rows:
        l2_hits, l2_p99, l2_target = run.l2_after[kind_base(kind)]
        checks = [("max", top, target(kind)), ("p99", high, target(kind))]
        if l2_target != "none":
            checks.append(("L2 p99", l2_p99, L2_TARGET))
        missed = [label for label, value, limit in checks if value > limit or value < 0]
        if missed:
            print(f"fence_figures: {name} {kind} misses its target on {', '.join(missed)} "
                  f"(test {run.test[0]}, seed {run.test[1]}, {run.test[2]} cores, "
                  f"{run.test[3]} slices)")
    for name, run in runs:
        longest, still_open, bound, where = run.response
        if still_open or longest > bound:
            print(f"fence_figures: {name} longest response {longest} cycles misses the bound of "
                  f"{bound} cycles")
    print(f"fence_figures: {len(rows)} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
