#!/usr/bin/env python3
"""Sign-off figures of the unit layouts."""

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACKS = [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]


class Missing(Exception):
    pass


def read_pairs(path, keys):
    """Lines of a key and its words; an unknown, repeated or missing key fails."""
    if not path.is_file():
        raise Missing(f"{path} is missing")
    pairs = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if len(words) < 2 or words[0] not in keys or words[0] in pairs:
            raise Missing(f"{path}: cannot read '{line}'")
        pairs[words[0]] = words[1:]
    for key in keys:
        if key not in pairs:
            raise Missing(f"{path}: no figure for {key}")
    return pairs


def number(pairs, key, path):
    try:
        return float(pairs[key][0])
    except ValueError as error:
        raise Missing(f"{path}: cannot read {key} {pairs[key][0]}") from error


def read_json(path, key):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    values = json.loads(path.read_text())
    if key not in values:
        raise Missing(f"{path}: no {key}")
    return int(values[key])


# Router violations, from its metrics and from its report
def router_violations(reports, logs):
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise Missing(f"{drc_report} is missing")
    listed = sum(1 for line in drc_report.read_text().splitlines() if line.startswith("violation type"))
    counted = read_json(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    return max(counted, listed)


def unit_figures(out, unit):
    layout = out / unit / "layout"
    reports = layout / "reports" / "asap7" / unit / "base"
    logs = layout / "logs" / "asap7" / unit / "base"

    synth_path = out / unit / "synth" / "figures.txt"
    synth = read_pairs(synth_path, ("cells", "estimated_slack", "estimated_path"))
    figures = {"cells": int(number(synth, "cells", synth_path))}

    signoff_path = reports / "signoff.txt"
    signoff = read_pairs(signoff_path, SLACKS + ["nets", "unrouted", "untimed"])
    for key in SLACKS:
        figures[key] = number(signoff, key, signoff_path)
        if len(signoff[key]) != 3:
            raise Missing(f"{signoff_path}: no path for {key}")
        figures[key + "_path"] = " to ".join(signoff[key][1:3])
    figures["nets"] = int(number(signoff, "nets", signoff_path))
    figures["unrouted"] = int(number(signoff, "unrouted", signoff_path))
    figures["untimed"] = int(number(signoff, "untimed", signoff_path))

    figures["drc"] = router_violations(reports, logs)
    figures["placed"] = read_json(logs / "6_report.json", "finish__design__instance__count__stdcell")

    verdict_path = out / unit / "equivalence" / "verdict.txt"
    figures["equivalence"] = "not run"
    if verdict_path.is_file():
        figures["equivalence"] = verdict_path.read_text().split(":", 1)[-1].strip()
    return figures


def faults(figures, with_equivalence):
    found = [f"{key} slack {figures[key]} ps" for key in SLACKS if figures[key] < 0]
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    if figures["untimed"]:
        found.append(f"{figures['untimed']} port delays untimed, listed in untimed_ports.txt")
    if figures["drc"]:
        found.append(f"{figures['drc']} router violations")
    if with_equivalence and figures["equivalence"] != "equal":
        found.append(f"equivalence {figures['equivalence']}")
    return found


TOP_GROUPS = ("", "cross_", "pins_", "pins_out_")
TOP_NAMES = {
    "": "every path",
    "cross_": "register to register through the top",
    "pins_": "from the chip's inputs",
    "pins_out_": "to the chip's outputs",
}


def top_check(report, instances):
    """Figures of the timing of the whole build; a missing or negative one fails."""
    keys = ["units", "unit_nets", "glue_nets"] + [f"{group}{key}" for group in TOP_GROUPS for key in SLACKS]
    try:
        pairs = read_pairs(report, keys)
        units = int(number(pairs, "units", report))
        nets = [int(number(pairs, key, report)) for key in ("unit_nets", "glue_nets")]
        if units != instances:
            raise Missing(f"{report}: {units} units read, {instances} expected")
        if not all(nets):
            raise Missing(f"{report}: no nets of the top")
        lines = [f"units {units}, nets reaching a unit {nets[0]}, other nets of the top {nets[1]}", ""]
        lines.append(f"{'paths':<40} " + " ".join(f"{key.replace('_', ' '):>9}" for key in SLACKS))
        found = []
        worst = []
        for group in TOP_GROUPS:
            slacks = []
            for key in SLACKS:
                words = pairs[group + key]
                if len(words) != 3:
                    raise Missing(f"{report}: no path for {group}{key}")
                slack = number(pairs, group + key, report)
                slacks.append(slack)
                if slack < 0:
                    found.append(f"{TOP_NAMES[group]}: {key} slack {slack} ps, {words[1]} to {words[2]}")
                if group == "cross_":
                    worst.append(f"worst {key} through the top: {words[1]} to {words[2]}")
            lines.append(f"{TOP_NAMES[group]:<40} " + " ".join(f"{slack:>9.1f}" for slack in slacks))
    except Missing as error:
        print(f"top timing: FAIL, {error}")
        return 1
    text = "\n".join(lines + [""] + worst + [f"top timing: FAIL, {item}" for item in found])
    text += "\ntop timing: " + ("FAIL" if found else "PASS") + "\n"
    (report.parent / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if found else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=("check", "summary", "top"))
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--instances", type=int, help="unit instances that the timing of the whole build reads")
    parser.add_argument("units", nargs="*")
    arguments = parser.parse_intermixed_args()
    if arguments.action == "top":
        return top_check(arguments.out / "report.txt", arguments.instances)
    if not arguments.units:
        parser.error("no units")
    summary = arguments.action == "summary"

    header = (
        f"{'unit':<10} {'cells':>6} {'placed':>6} {'nets':>6} {'unrouted':>8} {'drc':>4} {'untimed':>7} "
        f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8}  equivalence"
    )
    lines = [header, "-" * len(header)]
    paths = []
    status = 0
    for unit in arguments.units:
        try:
            figures = unit_figures(arguments.out, unit)
        except Missing as error:
            lines.append(f"{unit:<10} FAIL: {error}")
            status = 1
            continue
        lines.append(
            f"{unit:<10} {figures['cells']:>6} {figures['placed']:>6} {figures['nets']:>6} "
            f"{figures['unrouted']:>8} {figures['drc']:>4} {figures['untimed']:>7} "
            + " ".join(f"{figures[key]:>{len(key) + 1}.1f}" for key in SLACKS)
            + f"  {figures['equivalence']}"
        )
        paths.append(f"{unit}: worst setup path (WC) {figures['setup_WC_path']}")
        found = faults(figures, summary)
        if found:
            paths.append(f"{unit}: FAIL, " + ", ".join(found))
            status = 1

    text = "\n".join(lines + [""] + paths + ["pnr: " + ("PASS" if status == 0 else "FAIL")]) + "\n"
    if summary:
        (arguments.out / "summary.txt").write_text(text)
    print(text, end="")
    return status


if __name__ == "__main__":
    sys.exit(main())
