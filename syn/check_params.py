#!/usr/bin/env python3
"""Check that every unit is laid out with the parameters of its instances in cvt_top."""

import argparse
import json
import subprocess
import sys
import tempfile
from pathlib import Path


def elaborate(module, overrides, file_list, work):
    """Elaborate one top with the front end of slang and return its design tree."""
    target = work / f"{module}.json"
    command = ["slang", "-q", "-Irtl/include", "-f", file_list, "--top", module, "--ast-json", str(target)]
    command += [f"-G{setting}" for setting in overrides]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not target.is_file():
        raise RuntimeError(f"slang could not elaborate {module}: {result.stdout}{result.stderr}".strip())
    return json.loads(target.read_text())["design"]


def top_body(design):
    return next(member["body"] for member in design["members"] if member.get("kind") == "Instance")


def parameters(body):
    """Values of the parameters that an instance can be given, local ones left out."""
    return {
        member["name"]: member.get("value")
        for member in body.get("members", [])
        if member.get("kind") == "Parameter" and not member.get("isLocal", False)
    }


def bodies(node, found):
    """Instance bodies by address, because slang writes a body once and refers to it after."""
    if isinstance(node, dict):
        if node.get("kind") == "InstanceBody" and "addr" in node:
            found[str(node["addr"])] = node
        for value in node.values():
            if isinstance(value, (dict, list)):
                bodies(value, found)
    elif isinstance(node, list):
        for item in node:
            bodies(item, found)
    return found


def instances(node, known, path="", found=None):
    """Every instance under node, as (hierarchical path, module, body)."""
    if found is None:
        found = []
    if isinstance(node, dict):
        if node.get("kind") == "Instance":
            body = node.get("body", {})
            if isinstance(body, str):
                body = known[body.split()[0]]
            here = f"{path}.{node['name']}" if path else node["name"]
            found.append((here, body.get("name"), body))
            for member in body.get("members", []):
                instances(member, known, here, found)
            return found
        if node.get("isUninstantiated", False):
            return found
        step = path
        if node.get("kind") == "GenerateBlockArray" and node.get("name"):
            step = f"{path}.{node['name']}"
        elif node.get("kind") == "GenerateBlock":
            if node.get("branchKind") == "LoopIteration":
                step = f"{path}[{node.get('constructIndex')}]"
            elif node.get("name"):
                step = f"{path}.{node['name']}"
        for key, value in node.items():
            if isinstance(value, (dict, list)):
                instances(value, known, step, found)
    elif isinstance(node, list):
        for item in node:
            instances(item, known, path, found)
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--file-list", default="rtl/cvt.f")
    parser.add_argument("--top-params", nargs="*", default=[], help="NAME=VALUE settings of cvt_top")
    parser.add_argument(
        "--unit",
        action="append",
        default=[],
        help="UNIT:NAME=VALUE ...:PART ..., the unit's layout parameters and its parts",
    )
    arguments = parser.parse_args()

    faults = []
    with tempfile.TemporaryDirectory() as folder:
        work = Path(folder)
        try:
            top = elaborate("cvt_top", arguments.top_params, arguments.file_list, work)
        except RuntimeError as error:
            print(error, file=sys.stderr)
            return 1
        placed = instances(top, bodies(top, {}))

        for text in arguments.unit:
            fields = text.split(":")
            if len(fields) != 3 or not fields[0]:
                print(f"cannot read unit '{text}'", file=sys.stderr)
                return 1
            unit, overrides, parts = fields[0], fields[1].split(), fields[2].split()
            try:
                built = parameters(top_body(elaborate(unit, overrides, arguments.file_list, work)))
            except (RuntimeError, KeyError, StopIteration) as error:
                print(f"{unit}: {error}", file=sys.stderr)
                return 1

            ones = [(path, body) for path, module, body in placed if module == unit]
            if not ones:
                faults.append(f"{unit}: no instance in cvt_top")
            for path, body in ones:
                used = parameters(body)
                if used != built:
                    faults.append(f"{unit}: layout {built}, instance {path} {used}")
                else:
                    print(f"{unit}: {path} {' '.join(f'{k}={v}' for k, v in sorted(used.items())) or 'no parameters'}")

                # A part is built with its defaults, so each instance inside the unit must use them
                for part in parts:
                    defaults = parameters(top_body(elaborate(part, [], arguments.file_list, work)))
                    inside = [(where, inner) for where, module, inner in placed if module == part and where.startswith(path + ".")]
                    if not inside:
                        faults.append(f"{unit}: part {part} has no instance in {path}")
                    for where, inner in inside:
                        if parameters(inner) != defaults:
                            faults.append(f"{unit}: part {part} built with {defaults}, instance {where} {parameters(inner)}")
                        else:
                            print(f"{unit}: part {where} with its defaults")

    for fault in faults:
        print(f"FAIL {fault}")
    print(f"unit parameters: {'FAIL' if faults else 'PASS'} ({len(arguments.unit)} units, cvt_top {' '.join(arguments.top_params)})")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
