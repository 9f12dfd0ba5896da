#!/usr/bin/env python3
"""Map every design module of an RTLIL file with ABC, several modules at a time."""

import argparse
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path


def design_modules(path):
    """Name, text and line count of every module that is not a library cell."""
    modules = []
    header = []
    attributes = []
    body = None
    name = None
    for line in open(path, errors="replace"):
        if body is None:
            if line.startswith("autoidx"):
                header.append(line)
            elif line.startswith("attribute"):
                attributes.append(line)
            elif line.startswith("module "):
                name = line.split()[1]
                body = attributes + [line]
                attributes = []
            continue
        body.append(line)
        if line.rstrip() == "end":
            library = any(item.split()[1] in ("\\blackbox", "\\whitebox", "\\liberty_cell")
                          for item in body if item.startswith("attribute"))
            if not library:
                modules.append((name, "".join(header + body), len(body)))
            body = None
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("design", type=Path, help="RTLIL file of the whole design")
    parser.add_argument("abc_args", type=Path, help="file holding the arguments of the abc pass")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    work = args.design.parent
    abc_args = args.abc_args.read_text().strip()
    modules = design_modules(args.design)

    # Write one input and one script per module, the largest first so that it starts early
    jobs = []
    for number, (name, text, lines) in enumerate(sorted(modules, key=lambda item: -item[2])):
        stem = work / f"module_{number}"
        Path(f"{stem}_in.il").write_text(text)
        Path(f"{stem}.ys").write_text(
            f"read_rtlil {stem}_in.il\nabc {abc_args}\nwrite_rtlil {stem}_out.il\n")
        jobs.append((name, stem, lines))
    print(f"map_modules: {len(jobs)} modules, {args.jobs} at a time", flush=True)

    def run(job):
        name, stem, lines = job
        start = time.time()
        result = subprocess.run([args.yosys, "-q", "-l", f"{stem}.log", f"{stem}.ys"],
                                capture_output=True, text=True)
        seconds = time.time() - start
        status = "mapped" if result.returncode == 0 else "FAILED"
        print(f"map_modules: {status} {name} ({lines} lines) in {seconds:.0f} s", flush=True)
        return result.returncode == 0

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run, jobs))
    if not all(results):
        sys.exit("map_modules: a module failed to map, see the module logs in " + str(work))
    (work / "mapped.txt").write_text("".join(f"{stem}_out.il\n" for _, stem, _ in jobs))


if __name__ == "__main__":
    main()
