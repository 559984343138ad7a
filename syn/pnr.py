#!/usr/bin/env python3
"""Sign-off figures of the unit layouts."""

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_pairs(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    pairs = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if len(words) < 2:
            raise Missing(f"{path}: cannot read '{line}'")
        pairs[words[0]] = words[1:]
    return pairs


def number(pairs, key, path):
    try:
        return float(pairs[key][0])
    except (KeyError, ValueError) as error:
        raise Missing(f"{path}: no figure for {key}") from error


def unit_figures(out, unit):
    layout = out / unit / "layout"
    reports = layout / "reports" / "asap7" / unit / "base"
    logs = layout / "logs" / "asap7" / unit / "base"

    synth_path = out / unit / "synth" / "figures.txt"
    synth = read_pairs(synth_path)
    figures = {
        "unit": unit,
        "cells": int(number(synth, "cells", synth_path)),
        "estimated_slack": number(synth, "estimated_slack", synth_path),
    }

    signoff_path = reports / "signoff.txt"
    signoff = read_pairs(signoff_path)
    for corner in CORNERS:
        for check in ("setup", "hold"):
            key = f"{check}_{corner}"
            figures[key] = number(signoff, key, signoff_path)
            figures[key + "_path"] = " to ".join(signoff[key][1:3])
    figures["nets"] = int(number(signoff, "nets", signoff_path))
    figures["unrouted"] = int(number(signoff, "unrouted", signoff_path))

    # Router violations, from its metrics and from its report
    route_path = logs / "5_2_route.json"
    if not route_path.is_file():
        raise Missing(f"{route_path} is missing")
    route = json.loads(route_path.read_text())
    if "detailedroute__route__drc_errors" not in route:
        raise Missing(f"{route_path}: no violation count")
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise Missing(f"{drc_report} is missing")
    listed = sum(
        1 for line in drc_report.read_text().splitlines() if line.startswith("violation type")
    )
    figures["drc"] = max(int(route["detailedroute__route__drc_errors"]), listed)

    final_path = logs / "6_report.json"
    if not final_path.is_file():
        raise Missing(f"{final_path} is missing")
    final = json.loads(final_path.read_text())
    if "finish__design__instance__count__stdcell" not in final:
        raise Missing(f"{final_path}: no cell count")
    figures["final_cells"] = int(final["finish__design__instance__count__stdcell"])

    verdict_path = out / unit / "equivalence" / "verdict.txt"
    if verdict_path.is_file():
        figures["equivalence"] = verdict_path.read_text().split(":", 1)[-1].strip()
    else:
        figures["equivalence"] = "not run"
    return figures


def faults(figures):
    found = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            key = f"{check}_{corner}"
            if figures[key] < 0:
                found.append(f"{check} slack {figures[key]} ps at {corner}")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} router violations")
    return found


def check(out, units):
    status = 0
    for unit in units:
        try:
            figures = unit_figures(out, unit)
        except Missing as error:
            print(f"{unit}: FAIL, {error}")
            status = 1
            continue
        found = faults(figures)
        if found:
            print(f"{unit}: FAIL, " + ", ".join(found))
            status = 1
        else:
            print(
                f"{unit}: pass, setup {figures['setup_WC']} ps (WC), "
                f"hold {min(figures['hold_WC'], figures['hold_BC'])} ps, routed, no violations"
            )
    return status


def summary(out, units):
    status = 0
    header = (
        f"{'unit':<10} {'cells':>6} {'placed':>6} {'setup WC':>9} {'hold WC':>8} "
        f"{'setup BC':>9} {'hold BC':>8} {'drc':>4} {'unrouted':>8}  equivalence"
    )
    lines = [header, "-" * len(header)]
    paths = []
    for unit in units:
        try:
            figures = unit_figures(out, unit)
        except Missing as error:
            lines.append(f"{unit:<10} FAIL: {error}")
            status = 1
            continue
        lines.append(
            f"{unit:<10} {figures['cells']:>6} {figures['final_cells']:>6} "
            f"{figures['setup_WC']:>9.1f} {figures['hold_WC']:>8.1f} "
            f"{figures['setup_BC']:>9.1f} {figures['hold_BC']:>8.1f} "
            f"{figures['drc']:>4} {figures['unrouted']:>8}  {figures['equivalence']}"
        )
        paths.append(f"{unit}: worst setup path (WC) {figures['setup_WC_path']}")
        if faults(figures) or figures["equivalence"] != "equal":
            status = 1
    text = "\n".join(lines + [""] + paths) + "\n"
    (out / "summary.txt").write_text(text)
    print(text, end="")
    print("pnr: " + ("PASS" if status == 0 else "FAIL"))
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=("check", "summary"))
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()
    if arguments.action == "check":
        return check(arguments.out, arguments.units)
    return summary(arguments.out, arguments.units)


if __name__ == "__main__":
    sys.exit(main())
