#!/usr/bin/env python3
"""Figures of the small build's top layout: the layout's own, the router's, and the timing across the hierarchy."""

import argparse
import re
import sys
from pathlib import Path

from pnr import SLACKS, Missing, number, read_json, read_pairs, router_violations, top_check

PEAK = re.compile(r"Peak memory: (\d+)KB")


def layout_figures(out):
    layout = out / "layout"
    reports = layout / "reports" / "asap7" / "cvt_top" / "base"
    logs = layout / "logs" / "asap7" / "cvt_top" / "base"

    signoff_path = reports / "signoff.txt"
    signoff = read_pairs(signoff_path, SLACKS + ["nets", "unrouted", "untimed"])
    figures = {key: number(signoff, key, signoff_path) for key in SLACKS}
    for key in ("nets", "unrouted", "untimed"):
        figures[key] = int(number(signoff, key, signoff_path))

    figures["drc"] = router_violations(reports, logs)

    supply_path = reports / "supply.txt"
    supply = read_pairs(supply_path, ["supply_VDD", "supply_VSS"])
    for key in ("supply_VDD", "supply_VSS"):
        if supply[key][0] not in ("connected", "open"):
            raise Missing(f"{supply_path}: cannot read {key} {supply[key][0]}")
    figures["open_supplies"] = [key.split("_")[1] for key in ("supply_VDD", "supply_VSS") if supply[key][0] == "open"]
    figures["cells"] = read_json(logs / "6_report.json", "finish__design__instance__count__stdcell")
    figures["blocks"] = read_json(logs / "6_report.json", "finish__design__instance__count__macros")

    peaks = [int(match.group(1)) for log in sorted(logs.glob("*.log")) for match in PEAK.finditer(log.read_text())]
    if not peaks:
        raise Missing(f"no peak memory in {logs}")
    figures["peak_mb"] = max(peaks) // 1024
    wall_path = out / "wall.txt"
    figures["wall_s"] = int(number(read_pairs(wall_path, ["wall_s"]), "wall_s", wall_path))
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--instances", type=int, required=True, help="unit instances of the top")
    arguments = parser.parse_args()

    try:
        figures = layout_figures(arguments.out)
    except Missing as error:
        print(f"top layout: FAIL, {error}")
        return 1

    lines = [
        f"standard cells of the top {figures['cells']}, units {figures['blocks']}, nets {figures['nets']}",
        f"wall time {figures['wall_s']} s, peak memory of a step {figures['peak_mb']} MB",
        "",
        "timing of the layout with the units' models",
        " ".join(f"{key.replace('_', ' '):>9}" for key in SLACKS),
        " ".join(f"{figures[key]:>9.1f}" for key in SLACKS),
        "",
    ]
    found = [f"with the units' models: {key} slack {figures[key]} ps" for key in SLACKS if figures[key] < 0]
    if figures["blocks"] != arguments.instances:
        found.append(f"{figures['blocks']} units placed, {arguments.instances} expected")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} router violations")
    for net in figures["open_supplies"]:
        found.append(f"supply {net} does not reach every unit")
    if figures["untimed"]:
        found.append(f"{figures['untimed']} port delays untimed, listed in untimed_ports.txt")
    lines.append(f"router violations {figures['drc']}, unrouted nets {figures['unrouted']}, untimed port delays {figures['untimed']}")
    lines.append("open supplies " + (" ".join(figures["open_supplies"]) or "none"))

    print("\n".join(lines))
    print("timing across the hierarchy, with the parasitics of the top and of every unit")
    hierarchy = top_check(arguments.out / "timing" / "report.txt", arguments.instances)
    timing_summary = arguments.out / "timing" / "summary.txt"
    if hierarchy != 0:
        found.append("timing across the hierarchy")

    text = "\n".join(lines) + "\n\ntiming across the hierarchy\n"
    text += timing_summary.read_text() if timing_summary.is_file() else "no summary\n"
    text += "".join(f"top layout: FAIL, {item}\n" for item in found)
    text += "top layout: " + ("FAIL" if found else "PASS") + "\n"
    (arguments.out / "summary.txt").write_text(text)
    print("".join(f"top layout: FAIL, {item}\n" for item in found), end="")
    print("top layout: " + ("FAIL" if found else "PASS"))
    return 1 if found else 0


if __name__ == "__main__":
    sys.exit(main())
