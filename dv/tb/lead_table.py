#!/usr/bin/env python3
"""Turn the LEAD and FLUSH table of the interface specification into lines of
'modulation log2f lead flush' for the top-level testbench."""

import re
import sys

MODULATIONS = {"BPSK": 0, "QPSK": 1, "OQPSK": 2}


def columns(ruler):
    return [(m.start(), m.end()) for m in re.finditer(r"=+", ruler)]


def applies_to(header):
    found = re.search(r"\(([^)]*)\)", header)
    if not found:
        return set(MODULATIONS.values())
    return {MODULATIONS[name.strip()] for name in found.group(1).split(",") if name.strip() in MODULATIONS}


def parse(text):
    lines = text.splitlines()
    rulers = [n for n, line in enumerate(lines) if line.strip() and set(line.strip()) <= {"=", " "}]
    if len(rulers) < 3:
        raise ValueError("no table found")
    spans = columns(lines[rulers[0]])
    starts = [start for start, _ in spans] + [10**6]
    cell = lambda line, j: line[starts[j]:starts[j + 1]].strip()
    headers = [cell(lines[rulers[0] + 1], j) for j in range(len(spans))]
    table = {}
    for line in lines[rulers[1] + 1:rulers[2]]:
        if not line.strip():
            continue
        values = [cell(line, j) for j in range(len(spans))]
        log2f = int(values[headers.index("LOG2F")])
        for header, value in zip(headers, values):
            kind = header.split()[0]
            if kind not in ("LEAD", "FLUSH"):
                continue
            if not value.isdigit():
                raise ValueError(f"{header} for LOG2F {log2f} is not given")
            for modulation in applies_to(header):
                table.setdefault((modulation, log2f), {})[kind] = int(value)
    return table


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: lead_table.py LEAD_TABLE.rst OUTPUT")
    with open(sys.argv[1]) as source:
        table = parse(source.read())
    with open(sys.argv[2], "w") as output:
        for (modulation, log2f), entry in sorted(table.items()):
            if "LEAD" in entry and "FLUSH" in entry:
                output.write(f"{modulation} {log2f} {entry['LEAD']} {entry['FLUSH']}\n")
    if len(table) != 15:
        sys.exit(f"lead table gives {len(table)} of 15 modes")


if __name__ == "__main__":
    main()
