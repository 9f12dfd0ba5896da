#!/usr/bin/env python3
"""Draw and run one-line RTL mutants."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"
SEED = b"desenzano-tlb mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
HEADER = [
    "# Deliberate one-line RTL bugs (mutants). None of them is part of the design.",
    "# Each row is applied alone to a copy of rtl/ and the named test must fail on it.",
]

# Fixed operator list: name, pattern, replacement (first match on the line is changed)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("add_to_sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub_to_add", r"(?<=\s)-(?=\s)", "+"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("drop_not", r"!(?!=)|~(?=[\w({])", ""),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("swap_ternary", r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;", r"? \2 : \1;"),
]

CONTROL = re.compile(
    r"\b(always|if|else|case)\b|valid|ready|enable|_reg\b|_next\b|state|rst\b|credit|grant|"
    r"fire|done|ack|busy"
)
SKIP = re.compile(r"^\s*(//|/\*|\*|`|input\b|output\b|parameter\b|localparam\b|module\b|"
                  r"endmodule|function\b|endfunction|genvar\b|integer\b|for\b|(reg|wire)\b[^=]*;)")


def log(message):
    print(f"mutants: {message}", flush=True)


def random_source():
    """Write a fixed pseudo-random byte stream for shuf and return its path."""
    path = WORK / "random_source"
    WORK.mkdir(parents=True, exist_ok=True)
    with open(path, "wb") as out:
        for counter in range(1 << 15):
            out.write(hashlib.sha256(SEED + counter.to_bytes(4, "little")).digest())
    return path


def shuffled(items, source):
    text = "".join(item + "\n" for item in items)
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text, text=True,
                            capture_output=True, check=True)
    return result.stdout.splitlines()


def unit_files():
    """Map each unit to its RTL files, smallest file list first."""
    units = []
    for files in sorted(ROOT.glob("dv/unit/*/files.f")):
        rtl = [l.strip() for l in files.read_text().splitlines() if l.strip().startswith("rtl/")]
        if rtl:
            units.append((len(rtl), files.parent.name, set(rtl)))
    return sorted(units)


def owner(path, units):
    """Unit of an RTL file and the test named for it: its unit testbench, else the top level."""
    for _, unit, files in units:
        if path in files:
            return unit, f"unit_{unit}"
    return "top", "top"


def mutate(text, operator_index):
    """Apply the first operator, from operator_index on, that changes the line."""
    code, _, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(operator_index + step) % len(OPERATORS)]
        new = re.sub(pattern, replacement, code, count=1)
        if new != code:
            return name, new + ("//" + comment if comment else "")
    return None, None


def candidates(files, taken):
    control, other = [], []
    for path in files:
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            if not text.strip() or SKIP.match(text) or (path, number) in taken:
                continue
            if mutate(text, 0)[0] is None:
                continue
            key = f"{path}:{number}"
            (control if CONTROL.search(text.split("//")[0]) else other).append(key)
    return control, other


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def draw(args):
    rows = read_table()
    if rows and not args.add:
        sys.exit("mutants: the table exists; later draws only add rows (use --add N)")
    count = args.add or args.count
    files = sorted(str(p.relative_to(ROOT)) for glob in args.files for p in ROOT.glob(glob)
                   if "rtl/lib/" not in str(p))
    taken = {(r["file"], int(r["line"])) for r in rows}
    control, other = candidates(files, taken)
    log(f"{len(files)} files, {len(control)} control and {len(other)} other candidate lines")
    source = random_source()
    # Take the odd row from control logic, so that a single added row replaces a control line
    picked = shuffled(control, source)[:count - count // 2] + shuffled(other, source)[:count // 2]
    units = unit_files()
    new_rows = []
    first_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for index, key in enumerate(picked):
        path, number = key.rsplit(":", 1)
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        _, new = mutate(text, (len(rows) + index) % len(OPERATORS))
        unit, test = owner(path, units)
        new_rows.append({"id": f"M{first_id + index:03d}", "unit": unit, "file": path,
                         "line": number, "old": text.strip(), "new": new.strip(), "test": test})
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "a" if rows else "w") as out:
        if not rows:
            out.write("\n".join(HEADER) + "\n" + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            out.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
    log(f"wrote {len(new_rows)} rows to {TABLE}")


def test_command(test):
    """Return (top, file list, verilator args, plusargs, C++ optimization) of a test.

    A full name follows run_tests.sh (unit_<unit>_<name>, top_<name>). The short names
    unit_<unit> and top stand for the first test listed for that unit or the top level.
    """
    for tests in ROOT.glob("dv/unit/*/tests.txt"):
        unit = tests.parent.name
        for line in tests.read_text().splitlines():
            fields = line.split()
            if fields and test in (f"unit_{unit}_{fields[0]}", f"unit_{unit}"):
                return f"tb_{unit}", f"dv/unit/{unit}/files.f", [], fields[1:], "-O0"
    tests = ROOT / "dv/tb/tests.txt"
    for line in tests.read_text().splitlines() if tests.exists() else []:
        fields = line.split()
        if fields and test in (f"top_{fields[0]}", "top"):
            configs = (ROOT / "dv/tb/configs.txt").read_text().splitlines()
            config = next((c.split() for c in configs if c.split()[:1] == [fields[1]]), None)
            if config is None:
                return None
            defines = subprocess.run([str(ROOT / "scripts/test_defines.sh"), fields[1]],
                                     capture_output=True, text=True, check=True).stdout.split()
            return "tb_top", "dv/tb/files.f", config[2:] + defines, fields[2:], config[1]
    return None


def prepare(row):
    """Copy rtl/ for a row and apply its change; return the test command or a verdict."""
    scratch = WORK / row["id"]
    shutil.rmtree(scratch, ignore_errors=True)
    scratch.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", scratch / "rtl")
    for name in ("dv", "tests", "sw"):
        if (ROOT / name).exists():
            os.symlink(ROOT / name, scratch / name)
    target = scratch / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        matches = [i for i, l in enumerate(lines) if l.strip() == row["old"]]
        if len(matches) != 1:
            return "line-gone"
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    command = test_command(row["test"])
    if command is None:
        return "no-test"
    return command


def build_all(prepared):
    """Build every prepared copy with the shared parallel build script.

    Each copy is built with the Verilator arguments and C++ optimization of its testbench's
    coverage build, so that after `make coverage` ccache serves every object that a one-line change
    leaves alone. One copy of each testbench is built in a first round, and the others follow and
    take its unchanged objects from the cache as well.
    """
    first, rest, seen = {}, {}, set()
    for row_id, command in prepared.items():
        key = (command[0], command[1], tuple(command[2]))
        (rest if key in seen else first)[row_id] = command
        seen.add(key)
    environment = dict(os.environ, COVERAGE="1")
    for phase, builds in (("first", first), ("rest", rest)):
        if not builds:
            continue
        listing = WORK / f"builds_{phase}.txt"
        with open(listing, "w") as out:
            for row_id, (top, files, gargs, _, opt) in builds.items():
                out.write(f"{WORK / row_id}|obj|{top}|{files}|{' '.join(gargs)}|{opt}\n")
        log(f"building {len(builds)} copies ({phase} of each testbench)")
        subprocess.run([str(ROOT / "scripts/build_all.sh"), str(listing)], env=environment,
                       check=False)


def run_test(row, command, timeout):
    scratch = WORK / row["id"]
    top, plusargs = command[0], command[3]
    if not (scratch / "obj" / f"V{top}").exists():
        return "build-error"
    # Write the coverage data of the copy into its build folder, which is removed after the run
    plusargs = plusargs + ["+verilator+coverage+file+obj/coverage.dat"]
    try:
        with open(scratch / "run.log", "w") as out:
            code = subprocess.run([f"obj/V{top}"] + plusargs, cwd=scratch, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "timeout"
    finally:
        shutil.rmtree(scratch / "obj", ignore_errors=True)
    # Count a failed check, an assertion or the cycle watchdog as a kill, nothing else
    text = (scratch / "run.log").read_text(errors="replace")
    closing = re.findall(r"^\S+: \d+ passed, (\d+) failed", text, re.M)
    failed_check = re.search(r"Assertion failed|\bFAIL\b", text)
    watchdog = code != 0 and re.search(r"watchdog", text, re.I)
    if (closing and closing[-1] != "0") or failed_check or watchdog:
        return "killed"
    if code == 0 and closing:
        return "survived"
    return "no-verdict"


def run(args):
    rows = [r for r in read_table()
            if (not args.unit or r["unit"] in args.unit) and (not args.id or r["id"] in args.id)]
    if not rows:
        sys.exit("mutants: no rows to run")
    results, prepared = {}, {}
    for row in rows:
        outcome = prepare(row)
        if isinstance(outcome, str):
            results[row["id"]] = outcome
            log(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}")
        else:
            prepared[row["id"]] = outcome
    log(f"building {len(prepared)} mutant copies")
    build_all(prepared)
    log(f"running {len(prepared)} mutants with {args.jobs} jobs")
    by_id = {row["id"]: row for row in rows}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {pool.submit(run_test, by_id[i], c, args.timeout): i for i, c in prepared.items()}
        for future in concurrent.futures.as_completed(futures):
            row = by_id[futures[future]]
            results[row["id"]] = future.result()
            log(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {results[row['id']]}")
    waived = read_waivers()
    killed = sum(1 for r in results.values() if r == "killed")
    excused = [i for i, r in results.items() if r == "survived" and i in waived]
    for row_id in excused:
        log(f"{row_id} waived: {waived[row_id]}")
    survived = sum(1 for r in results.values() if r == "survived") - len(excused)
    other = len(results) - killed - survived - len(excused)
    log(f"{killed} killed, {len(excused)} waived, {survived} survived, "
        f"{other} not run to a verdict")
    print(f"mutants: {killed + len(excused)} passed, {survived + other} failed")
    return 0 if survived + other == 0 else 1


def read_waivers():
    """Waived survivors: one row id and its reason per line, at most two."""
    path = TABLE.parent / "waivers.txt"
    if not path.exists():
        return {}
    waivers = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            row_id, _, reason = line.partition(" ")
            waivers[row_id] = reason.strip()
    if len(waivers) > 2:
        sys.exit("mutants: at most two survivors may be waived")
    return waivers


def main():
    global TABLE
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser(
        "draw", help="draw lines with shuf, half in control logic, and write the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", type=int, default=0, help="add N rows to an existing table")
    draw_parser.add_argument("--files", nargs="*", default=["rtl/**/*.v"], help="RTL globs")
    run_parser = sub.add_parser(
        "run", help="apply each row to a copy of rtl/, run its test, report killed or survived")
    run_parser.add_argument("--unit", nargs="*", help="only rows of these units")
    run_parser.add_argument("--id", nargs="*", help="only these rows")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per test")
    parser.add_argument("--table", type=Path, default=TABLE, help="table file")
    args = parser.parse_args()
    TABLE = args.table.resolve()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
