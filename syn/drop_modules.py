#!/usr/bin/env python3
"""Copy a netlist without the named module definitions, which then read as black boxes, and list their instances."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)")
END = re.compile(r"\s*endmodule\b")
INSTANCE = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(?:\\(\S+)|([A-Za-z_][A-Za-z0-9_$]*))\s*\(")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source", type=Path)
    parser.add_argument("target", type=Path)
    parser.add_argument("modules", nargs="+")
    parser.add_argument("--instances", type=Path, help="list the instances of the dropped modules here")
    arguments = parser.parse_args()

    dropped = set()
    kept = []
    inside = None
    for line in arguments.source.read_text().splitlines(keepends=True):
        if inside is None:
            match = MODULE.match(line)
            if match and match.group(1) in arguments.modules:
                inside = match.group(1)
        if inside is None:
            kept.append(line)
        elif END.match(line):
            dropped.add(inside)
            inside = None

    missing = sorted(set(arguments.modules) - dropped)
    if inside is not None or missing:
        print(f"{arguments.source}: no complete module {' '.join(missing or [inside])}", file=sys.stderr)
        return 1
    arguments.target.write_text("".join(kept))

    if arguments.instances:
        found = []
        for line in kept:
            match = INSTANCE.match(line)
            if match and match.group(1) in arguments.modules:
                found.append(f"{match.group(1)} {match.group(2) or match.group(3)}\n")
        arguments.instances.write_text("".join(found))
    return 0


if __name__ == "__main__":
    sys.exit(main())
