#!/usr/bin/env python3
"""Copy a netlist without the named module definitions, which then read as black boxes."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)")
END = re.compile(r"\s*endmodule\b")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source", type=Path)
    parser.add_argument("target", type=Path)
    parser.add_argument("modules", nargs="+")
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
    return 0


if __name__ == "__main__":
    sys.exit(main())
