#!/usr/bin/env python3
"""Floorplan of the small build's top: the die and the place of each routed unit."""

import argparse
import math
import re
import sys
from pathlib import Path

# Units in rows from the bottom, each row from the left. The receive chain runs
# along the bottom, with the two frequency loops side by side, and back through
# the middle to the decoder. The time base sits in the middle under the
# transmit queue and the modulator, and the encoder lies between the registers
# and the queue, because its requests have only a few picoseconds of wire.
ROWS = [
    ["cvt_rxfe", "cvt_cfc", "cvt_ffc", "cvt_tim"],
    ["cvt_dec", "cvt_demap", "cvt_tbase", "cvt_fsync"],
    ["cvt_regs", "cvt_enc", "cvt_txq", "cvt_mod"],
]

# Every corner of a unit lands on this grid (microns), the least common
# multiple of the site width and of the track pitches up to M7, so that the
# unit's pins stay on the top's tracks.
GRID = 1.728

SIZE = re.compile(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)\s*;", re.MULTILINE)


def snap(value):
    return math.ceil(value / GRID - 1e-9) * GRID


def unit_size(lef):
    match = SIZE.search(lef.read_text())
    if not match:
        raise ValueError(f"{lef}: no SIZE")
    return float(match.group(1)), float(match.group(2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lef-dir", type=Path, required=True, help="folder of the units' LEF views")
    parser.add_argument("--channel", type=float, default=16.0, help="space between units and around them, microns")
    parser.add_argument("--margin", type=float, default=2.0, help="space between the die and the core, microns")
    parser.add_argument("--macros", type=Path, required=True, help="Tcl that places the units")
    parser.add_argument("--areas", type=Path, required=True, help="make settings of the die and core")
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    placed = [unit for row in ROWS for unit in row]
    if sorted(placed) != sorted(arguments.units):
        print(f"floorplan rows {sorted(placed)} differ from the units {sorted(arguments.units)}", file=sys.stderr)
        return 1
    sizes = {unit: unit_size(arguments.lef_dir / f"{unit}.lef") for unit in placed}

    # Width and height of each row, then the core that holds them all
    channel = snap(arguments.channel)
    row_widths = [sum(snap(sizes[unit][0]) for unit in row) + channel * (len(row) - 1) for row in ROWS]
    row_heights = [max(snap(sizes[unit][1]) for unit in row) for row in ROWS]
    core_width = max(row_widths) + 2 * channel
    core_height = sum(row_heights) + channel * (len(ROWS) + 1)
    margin = snap(arguments.margin)
    die = (snap(core_width + 2 * margin), snap(core_height + 2 * margin))

    # Each row centred across the core and each unit centred in its row
    lines = []
    y = margin + channel
    for row, width, height in zip(ROWS, row_widths, row_heights):
        x = margin + snap((core_width - width) / 2)
        for unit in row:
            unit_y = y + snap((height - snap(sizes[unit][1])) / 2)
            lines.append(f"    {unit} {{{x:.3f} {unit_y:.3f}}}")
            x += snap(sizes[unit][0]) + channel
        y += height + channel

    arguments.macros.write_text(
        "set places {\n" + "\n".join(lines) + "\n}\n"
        "set block [ord::get_db_block]\n"
        "set units [ord::microns_to_dbu 1]\n"
        "set done {}\n"
        "foreach instance [$block getInsts] {\n"
        "    set master [[$instance getMaster] getName]\n"
        "    if {$master in $done} {\n"
        "        error \"two instances of $master\"\n"
        "    }\n"
        "    if {![dict exists $places $master]} {\n"
        "        continue\n"
        "    }\n"
        "    lassign [dict get $places $master] x y\n"
        "    $instance setOrient R0\n"
        "    $instance setLocation [expr {round($x * $units)}] [expr {round($y * $units)}]\n"
        "    $instance setPlacementStatus FIRM\n"
        "    dict unset places $master\n"
        "    lappend done $master\n"
        "}\n"
        "if {[dict size $places] > 0} {\n"
        "    error \"no instance of [dict keys $places]\"\n"
        "}\n"
    )
    core = (margin, margin, die[0] - margin, die[1] - margin)
    arguments.areas.write_text(
        f"export DIE_AREA = 0 0 {die[0]:.3f} {die[1]:.3f}\n"
        f"export CORE_AREA = {' '.join(f'{value:.3f}' for value in core)}\n"
    )
    print(f"die {die[0]:.3f} x {die[1]:.3f} um, units {sum(w * h for w, h in sizes.values()):.0f} um2")
    return 0


if __name__ == "__main__":
    sys.exit(main())
