#!/usr/bin/env python3
"""Check that every RTL task and function reads only its own arguments and locals."""

import concurrent.futures
import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
WAIVERS = ROOT / "scripts" / "subroutine_waivers.txt"
TOP = "dz_top"
CONSTANT_KINDS = {"Parameter", "Genvar", "EnumValue", "Specparam"}
REFERENCE_KEYS = {"symbol", "subroutine", "block"}
REFERENCE = re.compile(r"^(\d{5,}) (.*)$")
SELECT_KINDS = {"ElementSelect", "RangeSelect", "MemberAccess"}
DECLARATION = re.compile(r"\b(function|task)\b([^;(]*?)([A-Za-z_][A-Za-z0-9_$]*)\s*[;(]")


def symbol_table(node, table):
    """Map the address of every symbol in the AST to its kind and name."""
    stack = [node]
    while stack:
        item = stack.pop()
        if isinstance(item, dict):
            if "addr" in item and "kind" in item:
                table[item["addr"]] = (item["kind"], item.get("name", ""))
            stack.extend(item.values())
        elif isinstance(item, list):
            stack.extend(item)


def own_symbols(subroutine):
    """Addresses declared inside a subroutine: arguments, return value, locals, nested blocks."""
    owned = {subroutine["addr"]}
    stack = list(subroutine.get("members", [])) + list(subroutine.get("arguments", []))
    while stack:
        item = stack.pop()
        if isinstance(item, dict) and "addr" in item:
            owned.add(item["addr"])
            stack.extend(item.get("members", []))
    return owned


def references(node, mode, found):
    """Collect (reference, line, mode) for every symbol named under node; mode is read or write."""
    if isinstance(node, list):
        for item in node:
            references(item, mode, found)
        return
    if not isinstance(node, dict):
        return
    kind = node.get("kind")
    line = node.get("source_line_start", node.get("source_line"))

    # Split an assignment into its target and its value
    if kind == "Assignment":
        references(node.get("left"), "write", found)
        if "op" in node:
            references(node.get("left"), "read", found)
        for key, value in node.items():
            if key != "left":
                references(value, "read", found)
        return

    # Record the names this node refers to
    for key, value in node.items():
        if isinstance(value, str):
            match = REFERENCE.match(value)
            if match:
                found.append((key, int(match.group(1)), match.group(2), line, mode))
        elif isinstance(value, (dict, list)):
            target = mode == "write" and (
                kind == "Concatenation" or (kind in SELECT_KINDS and key == "value")
            )
            references(value, "write" if target else "read", found)


def subroutines(node, found):
    """Collect every Subroutine node of the elaborated design."""
    stack = [node]
    while stack:
        item = stack.pop()
        if isinstance(item, dict):
            if item.get("kind") == "Subroutine":
                found.append(item)
            else:
                stack.extend(item.values())
        elif isinstance(item, list):
            stack.extend(item)


def relative(path):
    """Path of a source file relative to the repository."""
    return os.path.relpath(os.path.join(ROOT, path), ROOT)


def check_tree(tree):
    """Check each subroutine instance of an AST dump; return declarations, faults and count."""
    # Index every symbol, then check each subroutine instance
    table = {}
    symbol_table(tree, table)
    instances = []
    subroutines(tree.get("design", {}), instances)
    declared = set()
    faults = []
    for subroutine in instances:
        source = relative(subroutine.get("source_file", "?"))
        kind = subroutine.get("subroutineKind", "Subroutine").lower()
        name = subroutine["name"]
        declared.add((source, subroutine.get("source_line"), kind, name))
        owned = own_symbols(subroutine)
        found = []
        references(subroutine.get("members", []), "read", found)
        references(subroutine.get("body"), "read", found)
        for key, address, symbol, line, mode in found:
            if address in owned:
                continue

            # A task may set the outputs of the block that calls it
            if mode == "write" and kind == "task":
                continue
            target_kind = table.get(address, (None, symbol))[0]
            if target_kind in CONSTANT_KINDS or target_kind == "Subroutine":
                continue
            if target_kind is None and key not in REFERENCE_KEYS:
                continue
            what = "unknown symbol" if target_kind is None else "outside " + target_kind.lower()
            verb = "reads" if mode == "read" else "writes"
            faults.append((source, line, kind, name, f"{verb} {what} {symbol}"))
    return declared, faults, len(instances)


def check_build(build):
    """Elaborate one build with slang and check each subroutine instance in it."""
    file_list = ROOT / "rtl" / "builds" / f"{build}.f"
    if not file_list.is_file():
        return build, f"no file list {relative(file_list)}", set(), [], 0
    with tempfile.TemporaryDirectory(prefix="subroutines_") as folder:
        dump = Path(folder) / "ast.json"
        command = ["slang", "-q", "-f", str(file_list.relative_to(ROOT)), "--top", TOP,
                   "--ast-json", str(dump), "--ast-json-source-info"]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or not dump.is_file():
            return build, "slang failed: " + (result.stdout + result.stderr)[-2000:], set(), [], 0
        tree = json.loads(dump.read_text())

    declared, faults, count = check_tree(tree)
    return build, None, declared, faults, count


def source_declarations():
    """Find every function and task declared in the RTL text, by file, line and name."""
    declared = set()
    for path in sorted((ROOT / "rtl").rglob("*")):
        if path.suffix not in (".v", ".vh", ".sv", ".svh"):
            continue
        text = path.read_text(errors="replace")

        # Blank out comments and strings, keeping line breaks
        def blank(match):
            return re.sub(r"[^\n]", " ", match.group(0))

        text = re.sub(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\\n])*"', blank, text, flags=re.S)
        for match in DECLARATION.finditer(text):
            line = text.count("\n", 0, match.start(3)) + 1
            declared.add((relative(path), line, match.group(1), match.group(3)))
    return declared


def main(builds):
    """Check the named builds and print one line per fault."""
    if not builds:
        print("subroutines: no build named")
        return 1
    print(f"subroutines: elaborating {', '.join(builds)} with slang")
    errors = 0
    checked = set()
    faults = {}
    workers = min(len(builds), os.cpu_count() or 1)
    with concurrent.futures.ProcessPoolExecutor(max_workers=workers) as pool:
        for build, error, declared, found, count in pool.map(check_build, builds):
            if error:
                print(f"subroutines {build}: {error}")
                errors += 1
                continue
            if not declared:
                print(f"subroutines {build}: no task or function found in the elaborated design")
                errors += 1
                continue
            checked |= declared
            for fault in found:
                faults.setdefault(fault, []).append(build)
            bad = len({(fault[0], fault[2], fault[3]) for fault in found})
            print(f"subroutines {build}: {count} instances of {len(declared)} tasks and functions, "
                  f"{bad} touching outside names")

    # Require every declaration in the text to have been elaborated somewhere
    declared = source_declarations()
    seen = {(source, line, name) for source, line, _, name in checked}
    print(f"subroutines: {len(declared)} tasks and functions declared in rtl/")
    for source, line, kind, name in sorted(declared):
        if (source, line, name) not in seen:
            print(f"subroutines: {source}:{line}: {kind} {name} is elaborated in no build named, "
                  "so its body is not checked")
            errors += 1

    # Read the waived names, each with its reason
    waivers = {}
    if WAIVERS.is_file():
        for number, text in enumerate(WAIVERS.read_text().splitlines(), 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split(None, 4)
            if len(fields) < 5:
                print(f"subroutines: {relative(WAIVERS)}:{number}: cannot parse the waiver")
                errors += 1
                continue
            waivers[tuple(fields[:4])] = [fields[4], False]

    # Report each outside name once, with the builds it occurs in
    for (source, line, kind, name, what), where in sorted(faults.items(), key=fault_order):
        builds_named = "every build" if set(where) == set(builds) else ", ".join(sorted(set(where)))
        verb, *_, symbol = what.split()
        waiver = waivers.get((source, name, verb, symbol))
        if waiver:
            waiver[1] = True
            print(f"subroutines: {source}:{line}: {kind} {name} {what} ({builds_named}), "
                  f"waived: {waiver[0]}")
            del faults[(source, line, kind, name, what)]
            continue
        print(f"subroutines: {source}:{line}: {kind} {name} {what} ({builds_named})")
    for (source, name, verb, symbol), (reason, used) in sorted(waivers.items()):
        if not used:
            print(f"subroutines: the waiver of {name} {verb} {symbol} in {source} matches nothing")
            errors += 1
    failed = len({(source, kind, name) for source, _, kind, name, _ in faults})
    passed = len({(source, kind, name) for source, _, kind, name in checked}) - failed
    print(f"subroutines: {passed} tasks and functions passed, {failed} failed, {errors} errors")
    return 1 if failed or errors else 0


def fault_order(item):
    """Sort faults by file, line and text."""
    source, line, _, _, what = item[0]
    return source, line or 0, what


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
