#!/usr/bin/env python3
"""Line, branch and cover-point figures of a merged Verilator coverage file, against goals."""

import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    """Yield (fields, count) of every coverage point; fail on a line that does not parse."""
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = POINT.match(text)
        if not match:
            sys.exit(f"coverage: {path}:{number} does not parse")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        yield fields, int(match.group(2))


def line_numbers(fields, kind):
    """Source lines of a point: its S ranges, else for a line point its own line."""
    lines = set()
    for part in fields.get("S", fields.get("l", "") if kind == "line" else "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Excluded (file, line, kind) with a reason: FILE LINE[-LINE] line|branch REASON."""
    excluded = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split(None, 3)
        if len(parts) < 4 or parts[2] not in ("line", "branch"):
            sys.exit(f"coverage: {path}:{number} needs FILE LINE kind REASON")
        first, _, last = parts[1].partition("-")
        for line in range(int(first), int(last or first) + 1):
            excluded[(parts[0], line, parts[2])] = parts[3]
    return excluded


def read_goals(path):
    """Cover-point goals: COVERPOINT MINIMUM, every bin of it at least MINIMUM."""
    goals = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split()
        if len(parts) < 2 or not parts[1].isdigit():
            sys.exit(f"coverage: {path}:{number} needs COVERPOINT MINIMUM")
        goals.append((parts[0], int(parts[1])))
    return goals


def read_known_short(path):
    """Cover-point bins known to fall short, as full bin names: COVERPOINT BIN REASON."""
    known = set()
    if not path.exists():
        return known
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"coverage: {path}:{number} needs COVERPOINT BIN REASON")
        known.add(f"{parts[0]}.{parts[1]}")
    return known


def main():
    merged = sys.argv[1]
    report = Path(sys.argv[2]) if len(sys.argv) > 2 else None
    excluded = read_exclusions(ROOT / "dv/cover/exclusions.txt")
    goals = read_goals(ROOT / "dv/cover/goals.txt")
    known_short = read_known_short(ROOT / "dv/cover/known_short.txt")
    lines, branches, bins = defaultdict(int), defaultdict(int), defaultdict(int)
    used = set()
    for fields, count in read_points(merged):
        kind, source = fields.get("t", ""), fields.get("f", "")
        if kind == "covergroup":
            bins[fields["h"]] += count
            continue
        if not source.startswith("rtl/"):
            continue
        if kind not in ("line", "branch"):
            continue

        # Count a source line as run when any line or branch point over it ran
        for line in line_numbers(fields, kind):
            if (source, line, "line") in excluded:
                used.add((source, line, "line"))
                continue
            lines[(source, line)] = max(lines[(source, line)], count)
        if kind == "branch":
            line = int(fields["l"])
            if (source, line, "branch") in excluded:
                used.add((source, line, "branch"))
                continue
            branches[(source, line, fields.get("n", ""), fields.get("o", ""))] += count

    # Report figures and misses
    failures = passes = 0
    out = open(report, "w") if report else None
    for name, table, goal in (("line", lines, LINE_GOAL), ("branch", branches, BRANCH_GOAL)):
        if not table:
            print(f"coverage: no {name} points of rtl/ in {merged}")
            failures += 1
            continue
        hit = sum(1 for count in table.values() if count)
        percent = 100.0 * hit / len(table)
        verdict = "met" if percent >= goal else "below goal"
        print(f"coverage: {name} {hit} of {len(table)} ({percent:.1f}%), goal {goal:.0f}%, {verdict}")
        failures += percent < goal
        passes += percent >= goal
        for key in sorted(k for k, count in table.items() if not count):
            if out:
                out.write(f"missed {name} {' '.join(str(part) for part in key)}\n")
    stale = {(f, l, k) for f, l, k in excluded} - used
    for source, line, kind in sorted(stale):
        print(f"coverage: exclusion {source}:{line} {kind} matches no point")
        failures += 1

    # Cover points
    used_short = set()
    for name, minimum in goals:
        matched = {h: count for h, count in bins.items() if h.startswith(name + ".")}
        short = sorted(h for h, count in matched.items() if count < minimum)
        if not matched:
            print(f"coverage: cover point {name} not found")
            failures += 1
            continue
        met = len(matched) - len(short)
        print(f"coverage: cover point {name} {met} of {len(matched)} bins at {minimum} or more")
        unlisted = []
        for h in short:
            listed = h in known_short
            if listed:
                used_short.add(h)
            else:
                unlisted.append(h)
            print(f"coverage:   short {h} {matched[h]} of {minimum}"
                  + (" (listed in dv/cover/known_short.txt)" if listed else ""))
        failures += bool(unlisted)
        passes += not unlisted
    for h in sorted(known_short - used_short):
        print(f"coverage: known-short bin {h} is not short; remove it from dv/cover/known_short.txt")
        failures += 1
    print(f"coverage: {passes} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
