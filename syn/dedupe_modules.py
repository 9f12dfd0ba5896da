#!/usr/bin/env python3
"""Merge identical module copies of an RTLIL design into one module each."""

import hashlib
import re
import sys



def read_modules(path):
    """Module name to its body lines, in file order."""
    modules = {}
    name = None
    for line in open(path, errors="replace"):
        if line.startswith("module "):
            name = line.split()[1]
            modules[name] = []
        elif line.rstrip() == "end" and name is not None:
            name = None
        elif name is not None:
            modules[name].append(line)
    return modules


def canonical(name, lines, rename):
    """Key of one module: its source module and the sorted lines of its body, with cell names,
    generated numbers and source attributes dropped and submodules named by their kept copy.

    The elaborator lists the generated names of two equal copies in different orders, so the
    key compares sorted lines. Two copies with different parameters differ in a width, a
    constant or a parameter line and are kept apart."""
    text = []
    for line in lines:
        stripped = line.strip()
        if stripped.startswith("attribute \\src") or stripped.startswith("attribute \\hdlname"):
            continue
        if stripped.startswith("cell "):
            parts = stripped.split()
            parts[1] = rename.get(parts[1], parts[1])
            parts[2] = "_"
            stripped = " ".join(parts)
        text.append(re.sub(r"\$[0-9]+", "$", stripped))
    digest = hashlib.sha256("\n".join(sorted(text)).encode()).hexdigest()
    return name.split("$", 1)[0], digest


def main():
    modules = read_modules(sys.argv[1])
    rename = {}

    # Repeat until stable, since parents match only once their children do
    while True:
        groups = {}
        for name in modules:
            if name in rename:
                continue
            groups.setdefault(canonical(name, modules[name], rename), []).append(name)
        merged = False
        for names in groups.values():
            keep = min(names, key=lambda n: (len(n), n))
            for name in names:
                if name != keep:
                    rename[name] = keep
                    merged = True
        if not merged:
            break

    # Point every cell at the kept module; the copies are then unused and the
    # hierarchy pass that follows removes them
    for old in sorted(rename):
        new = rename[old]
        while new in rename:
            new = rename[new]
        print(f"chtype -map {old} {new}")
    sys.stderr.write(f"dedupe_modules: {len(modules)} modules, {len(rename)} copies merged\n")


if __name__ == "__main__":
    main()
