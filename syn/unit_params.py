#!/usr/bin/env python3
"""Write the layout units of a build, with the parameters each unit has there, as make lines."""

import argparse
import json
import subprocess
import sys
import tempfile


def instances(node, found):
    """Module name and parameter values of every instance body in an elaborated tree."""
    if isinstance(node, list):
        for item in node:
            instances(item, found)
        return
    if not isinstance(node, dict):
        return
    if node.get("kind") == "Instance" and isinstance(node.get("body"), dict):
        body = node["body"]
        params = tuple(
            (member["name"], member.get("value"))
            for member in body.get("members", [])
            if member.get("kind") == "Parameter" and not member.get("isLocal"))
        found.setdefault(body.get("name"), [])
        if params not in found[body.get("name")]:
            found[body.get("name")].append(params)
    for value in node.values():
        if isinstance(value, (list, dict)):
            instances(value, found)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("file_list", help="file list of the build, for example rtl/builds/pnr.f")
    parser.add_argument("units", nargs="+", help="module names")
    args = parser.parse_args()

    # Elaborate the build
    with tempfile.NamedTemporaryFile(suffix=".json") as ast:
        command = ["slang", "-q", "-f", args.file_list, "syn/fakeram_256x128_blackbox.v",
                   "syn/fakeram7_256x34_blackbox.v", "--top", "dz_top", "--ast-json", ast.name]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.stderr.write(result.stdout + result.stderr)
            sys.exit(f"unit_params: elaboration of {args.file_list} failed")
        found = {}
        instances(json.load(open(ast.name)), found)

    # Name a unit by its module, and number the sets when a module has several
    for module in args.units:
        sets = found.get(module)
        if not sets:
            sys.exit(f"unit_params: no instance of {module} in {args.file_list}")
        for number, params in enumerate(sets):
            unit = module if len(sets) == 1 else f"{module}_{number}"
            values = " ".join(f"{name} {value}" for name, value in params)
            print(f"PNR_UNITS += {unit}")
            print(f"{unit}_MODULE := {module}")
            print(f"{unit}_PARAMS := {values}")
    sys.stderr.write(f"unit_params: {len(args.units)} modules from {args.file_list}\n")


if __name__ == "__main__":
    main()
