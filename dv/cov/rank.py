#!/usr/bin/env python3
"""Ranks the tests of a finished coverage run and writes the coverage run's list of tests left out."""

import argparse
import datetime
import fnmatch
import json
import os
import pathlib
import re
import subprocess
import sys

import run_cov
from run_cov import PlanError

# Three points over the goal, so that a small later change of the RTL keeps CI above it
STOP_PERCENT = run_cov.TARGET_PERCENT + 3


# Data of the finished run

def run_origin(run):
    """The commit that the run's clone had checked out when the run started, and when the run ended."""
    summary = run / "summary.txt"
    wall = re.search(r"^Wall time ([0-9.]+) min", summary.read_text(), re.MULTILINE)
    if not wall:
        raise PlanError(f"{summary} gives no wall time")
    ended = summary.stat().st_mtime
    # The last commit before the start, so that commits made in the clone since then do not count
    started = int(ended - 60 * float(wall.group(1)))
    result = subprocess.run(["git", "-C", str(run), "log", "-1", f"--before=@{started}", "--format=%h", "HEAD"],
                            capture_output=True, text=True)
    top = subprocess.run(["git", "-C", str(run), "rev-parse", "--show-toplevel"], capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip() or top.returncode != 0:
        raise PlanError(f"{run} is not inside a clone with a commit before the run, so its commit is unknown")
    ended = datetime.datetime.fromtimestamp(ended, datetime.timezone.utc).strftime("%Y-%m-%d %H:%M UTC")
    return result.stdout.strip(), ended, os.path.relpath(run, top.stdout.strip())


def read_runs(runs, builds, seed, jobs):
    """Plans every test of make test and reads its result, time and points from the runs. A later
    run takes the place of the earlier ones for the tests it ran."""
    tests = [{"name": name, "build": build, "result": None}
             for build in builds for name in run_cov.list_tests(build, "ci")]
    run_cov.plan_tests(tests, seed, str(runs[0]), jobs)
    rules = run_cov.read_exclusions()
    build_seconds = {}
    for index, run in enumerate(runs):
        header = (run / "summary.txt").read_text().splitlines()[0]
        match = re.fullmatch(r"Coverage of the RTL in Verilator, seed (\S+), builds (.+)", header)
        run_builds = match.group(2).split() if match else []
        if not match or match.group(1) != seed or not set(run_builds) <= set(builds) \
                or (index == 0 and run_builds != builds):
            raise PlanError(f"{run}/summary.txt is of another seed or other builds: {header}")
        results = run_cov.read_test_results(run / "summary.txt")
        durations = json.loads((run / "durations.json").read_text())
        for name, model in json.loads((run / "models" / "models.json").read_text()).items():
            if name in build_seconds:
                continue
            if f"build {name}" not in durations or not model.get("built"):
                raise PlanError(f"{run}: no time or binary for the build of {name}")
            build_seconds[name] = durations[f"build {name}"]
        for test in tests:
            result = results.get((test["build"], test["name"]))
            if result and (not test["sims"] or result["sims"] == len(test["sims"])):
                test.update(result=result, run=run, durations=durations)

    for test in tests:
        if "same_as" in test:
            continue
        test["models"] = sorted({sim["model"] for sim in test["sims"]})
        if not test["result"] or test["result"]["label"] != "PASS":
            continue
        run = test["run"]
        key = f"test {test['build']} {test['name']}"
        if key not in test["durations"]:
            raise PlanError(f"{run}/durations.json has no time for {test['build']} {test['name']}")
        dats, processor, simulated = [], 0.0, 0.0
        for sim in test["sims"]:
            folder = run / test["build"] / "run" / sim["name"]
            record = json.loads((folder / "cov_result.json").read_text())
            if not record["passed"] or record.get("cpu") is None:
                raise PlanError(f"{folder} gives no pass or no processor time in a test that passed")
            dats.append(folder / "coverage.dat")
            processor += record["cpu"]
            simulated += record["seconds"]
        # Verilator's processor time, which the load of the machine does not stretch, and the rest of the recipe
        test["seconds"] = processor + max(0.0, test["durations"][key] - simulated)
        test["design"], test["user"] = run_cov.summarize(dats, rules)

    references = [run_cov.model_name("rtl/cvt.f", "cvt_top", run_cov.build_params(build)) for build in builds]
    zeros = [runs[0] / "reference" / name / "zero.dat" for name in references]
    reference, _ = run_cov.summarize(zeros, rules)
    return tests, reference, references, build_seconds


# Candidates: a test, or one unit test that runs the same recipe in both builds

def candidates(tests, issues):
    """Returns the tests that may be chosen, and a reason for each that may not (None when unmeasured)."""
    units, reasons = [], {}
    for test in tests:
        if "same_as" in test:
            continue
        copies = [other for other in tests if other.get("same_as") is test]
        names = [(test["build"], test["name"])] + [(copy["build"], copy["name"]) for copy in copies]
        result = test["result"]
        if not test["sims"]:
            reason = "its recipe runs no simulation that the coverage run can see"
        elif any(name in issues for name in names):
            reason = "a known issue, so its points would not count"
        elif result is None or result["label"] != "PASS":
            reason = None
        else:
            units.append({"names": names, "test": test})
            continue
        for name in names:
            reasons[name] = reason
    return units, reasons


def label(unit):
    builds = [build for build, _ in unit["names"]]
    return ("both" if len(builds) == 2 else builds[0]), unit["names"][0][1]


# Coverage of a set of tests, figured as the summary does

class Coverage:
    def __init__(self, reference, cover_points):
        self.total = dict.fromkeys(reference, False)
        self.bins = {}
        self.patterns = [point["pattern"] for point in cover_points]
        self.expected = sum(point["bins"] for point in cover_points)

    def planned(self, user):
        names = {}
        for (_, _, _, name), count in user.items():
            if any(fnmatch.fnmatchcase(name, pattern) for pattern in self.patterns):
                names[name] = names.get(name, 0) + count
        return names

    def gain(self, test):
        points = sum(1 for key, count in test["design"].items() if count and not self.total.get(key))
        return points, len(self.new_bins(test))

    def new_bins(self, test):
        return sorted(name for name, count in self.planned(test["user"]).items() if count and not self.bins.get(name))

    def add(self, test):
        for key, count in test["design"].items():
            self.total[key] = self.total.get(key, False) or count > 0
        for name, count in self.planned(test["user"]).items():
            self.bins[name] = self.bins.get(name, False) or count > 0

    def figures(self):
        result = {}
        for kind in ("line", "branch"):
            counted = [hit for key, hit in self.total.items() if key[3] == kind]
            result[kind] = 100.0 * sum(counted) / len(counted)
            result[f"{kind} points"] = (sum(counted), len(counted))
        result["bins"] = sum(self.bins.values())
        return result


def rank(units, reference, references, build_seconds, cover_points, stop_percent):
    """Greedy order by points added per second, and the number of tests kept by the stopping rule."""
    coverage = Coverage(reference, cover_points)
    # One missed bin outweighs every line and branch point together
    bin_weight = len(reference) + sum(len(unit["test"]["design"]) for unit in units)
    paid = set(references)
    cost = sum(build_seconds[name] for name in references)
    order, kept = [], None
    remaining = list(units)
    while remaining:
        scored = []
        for unit in remaining:
            points, bins = coverage.gain(unit["test"])
            builds = sum(build_seconds[name] for name in unit["test"]["models"] if name not in paid)
            seconds = unit["test"]["seconds"] + builds
            scored.append(((points + bin_weight * bins) / seconds, -seconds, label(unit), unit,
                           points, bins, builds))
        best = max(scored, key=lambda item: item[:3])
        _, _, _, unit, points, bins, builds = best
        if not points and not bins:
            break
        remaining.remove(unit)
        paid.update(unit["test"]["models"])
        cost += unit["test"]["seconds"] + builds
        coverage.add(unit["test"])
        figures = coverage.figures()
        order.append({"unit": unit, "points": points, "bins": bins, "builds": builds, "cost": cost,
                      "figures": figures})
        if kept is None and figures["line"] >= stop_percent and figures["branch"] >= stop_percent \
                and figures["bins"] == coverage.expected:
            kept = len(order)
    return order, kept, coverage.expected


def unique_gain(unit, others, reference, cover_points, names=False):
    """Points and bins of one test that no test of others reaches."""
    coverage = Coverage(reference, cover_points)
    for other in others:
        coverage.add(other["test"])
    points, bins = coverage.gain(unit["test"])
    return (points, coverage.new_bins(unit["test"])) if names else (points, bins)


# Output

def print_curve(order, kept, expected, stop_percent):
    print(f"{'step':>4s} {'build':5s} {'test':30s} {'points':>6s} {'bins':>4s} {'test s':>7s} "
          f"{'build s':>7s} {'total s':>8s} {'lines':>6s} {'branch':>6s} {'bins':>6s}")
    for step, entry in enumerate(order, 1):
        build, name = label(entry["unit"])
        figures = entry["figures"]
        print(f"{step:4d} {build:5s} {name:30s} {entry['points']:6d} {entry['bins']:4d} "
              f"{entry['unit']['test']['seconds']:7.0f} {entry['builds']:7.0f} {entry['cost']:8.0f} "
              f"{figures['line']:5.1f}% {figures['branch']:5.1f}% {figures['bins']:3d}/{expected}")
        if step == kept:
            print(f"---- stop: lines and branches at {stop_percent:.0f}% or more and every bin hit")
    if kept is None:
        print(f"---- no set of these tests reaches {stop_percent:.0f}% of lines and branches with every bin")


def plural(count, noun):
    return f"{count} {noun}" + ("" if count == 1 else "s")


def ranked_reasons(units, reasons, kept_units, reference, cover_points):
    """The reason of every test that the ranking leaves out, by build and name."""
    explained = {name: reason for name, reason in reasons.items() if reason}
    for unit in units:
        if unit in kept_units:
            continue
        points, bins = unique_gain(unit, kept_units, reference, cover_points)
        seconds = unit["test"]["seconds"]
        if points or bins:
            added = plural(points, "point") + (f" and {plural(bins, 'bin')}" if bins else "")
            reason = f"adds {added} beyond the kept tests at {seconds:.0f} s"
        else:
            reason = f"adds no point beyond the kept tests ({seconds:.0f} s)"
        for name in unit["names"]:
            explained[name] = reason
    return explained


def list_lines(tests, explained):
    """Lines of the list in the order of make list-tests, one for both builds where the reasons agree."""
    lines, done = [], set()
    for test in tests:
        name = (test["build"], test["name"])
        if name in done or name not in explained:
            continue
        other = ("large" if name[0] == "small" else "small", name[1])
        if explained.get(other) == explained[name]:
            lines.append(f"both | {name[1]} | {explained[name]}")
            done.add(other)
        else:
            lines.append(f"{name[0]} | {name[1]} | {explained[name]}")
        done.add(name)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", action="append", help="output folder of a finished coverage run "
                        "(build/release unless given); a later one replaces the earlier for the tests it ran")
    parser.add_argument("--builds", nargs="+", default=["small", "large"])
    parser.add_argument("--seed", default="7")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--stop", type=float, default=STOP_PERCENT,
                        help="lines and branches in percent at which the list stops")
    action = parser.add_mutually_exclusive_group()
    action.add_argument("--write", action="store_true", help="write the list into left_out.txt")
    action.add_argument("--check", action="store_true", help="fail when left_out.txt differs")
    args = parser.parse_args()
    runs = [(run_cov.ROOT / run).resolve() for run in args.run or ["build/release"]]

    try:
        origins = [run_origin(run) for run in runs]
        tests, reference, references, build_seconds = read_runs(runs, args.builds, args.seed, args.jobs)
        cover_points = run_cov.read_cover_points()
        earlier = run_cov.read_left_out(args.builds)
    except (PlanError, OSError, ValueError) as error:
        sys.exit(f"rank: {error}")
    units, reasons = candidates(tests, run_cov.known_issues())
    described = " and ".join(f"{where} of commit {commit} (ended {ended})" for commit, ended, where in origins)
    print(f"Ranked from {described}: {len(units)} passing tests to choose from, builds of the bare "
          f"design {sum(build_seconds[name] for name in references):.0f} s")

    # The first test pays a top-level testbench's build, which costs more than most tests, and so
    # decides the rest of a ranking over both builds. Each build is therefore also ranked alone.
    choices = [[build] for build in args.builds] + ([args.builds] if len(args.builds) > 1 else [])
    best = None
    for choice in choices:
        allowed = [unit for unit in units if any(build in choice for build, _ in unit["names"])]
        order, kept, expected = rank(allowed, reference, references, build_seconds, cover_points, args.stop)
        print(f"\nTests of the {' and '.join(choice)} build{'s' if len(choice) > 1 else ''}:")
        print_curve(order, kept, expected, args.stop)
        if kept is not None and (best is None or order[kept - 1]["cost"] < best[0][best[1] - 1]["cost"]):
            best = order, kept, choice
    print("")
    if best is None:
        sys.exit("rank: the stopping rule is never met, so no list is written")
    order, kept, choice = best
    print(f"Cheapest: the list of the {' and '.join(choice)} build{'s' if len(choice) > 1 else ''}")
    kept_units = [entry["unit"] for entry in order[:kept]]

    figures = order[kept - 1]["figures"]
    lines, branches = figures["line points"], figures["branch points"]
    print(f"Kept {len(kept_units)} tests: lines {lines[0]}/{lines[1]}, branches {branches[0]}/{branches[1]}, "
          f"bins {figures['bins']}/{expected}")
    print("What each kept test adds beyond the other kept tests:")
    for unit in kept_units:
        points, bins = unique_gain(unit, [other for other in kept_units if other is not unit],
                                   reference, cover_points, names=True)
        build, name = label(unit)
        print(f"  {build:5s} {name:30s} {unit['test']['seconds']:5.0f} s {points:3d} points {' '.join(bins)}")
    models = sorted({model for unit in kept_units for model in unit["test"]["models"]} | set(references))
    builds = sum(build_seconds[name] for name in models)
    seconds = sum(unit["test"]["seconds"] for unit in kept_units)
    print(f"Estimate: {builds + seconds:.0f} s, of which {builds:.0f} s builds of {len(models)} models "
          f"(wall time, up to four cores each) and {seconds:.0f} s tests")
    for name in models:
        print(f"  build {name:32s} {build_seconds[name]:6.0f} s")
    before = [unit for unit in units if not any(name in earlier for name in unit["names"])]
    models = {model for unit in before for model in unit["test"]["models"]} | set(references)
    print(f"The earlier list kept {len(before)} of these tests: "
          f"{sum(unit['test']['seconds'] for unit in before) + sum(build_seconds[name] for name in models):.0f} s "
          f"with {len(models)} builds")

    # A test that was not measured or failed stays left out if it was, and stays in the coverage run if not
    explained = ranked_reasons(units, reasons, kept_units, reference, cover_points)
    unmeasured, failed = {}, {}
    for test in tests:
        name = (test["build"], test["name"])
        if name in explained or any(name in unit["names"] for unit in kept_units):
            continue
        if name not in earlier:
            print(f"{name[0]} {name[1]} stays in the coverage run, not measured or failed in the ranked runs")
        elif test["result"]:
            failed[name] = f"fails under coverage: {test['result']['reason'].split('%Error: ')[-1]}"
        else:
            unmeasured[name] = earlier[name]["reason"]

    command = "python3 dv/cov/rank.py " + " ".join(f"--run {where}" for _, _, where in origins)
    if args.stop != STOP_PERCENT:
        command += f" --stop {args.stop:g}"
    text = "\n".join([
        "# Tests of make test that the coverage run leaves out: small, large or both | test | reason",
        "# make test runs every one of them in the simulator (with REGRESS_SET=release for those of "
        "dv/release_tests.txt), and make release-regress runs them under coverage.",
        f"# Written by {command} --write",
        f"# from these coverage runs at seed {args.seed}, a later one taking the place of the earlier for "
        "the tests it ran:"] + [f"#   {where}, commit {commit}, ended {ended}" for commit, ended, where in origins] + [
        f"# The {len(kept_units)} tests kept, of the {' and '.join(choice)} build{'s' if len(choice) > 1 else ''}, "
        f"reach {figures['line']:.1f}% of lines, {figures['branch']:.1f}% of branches and {figures['bins']} of "
        f"{expected} cover-point bins there. The points and seconds below are of those runs.",
        ""] + list_lines(tests, explained)) + "\n"
    if failed:
        text += "\n# Left out before and failed in those runs\n" + "\n".join(list_lines(tests, failed)) + "\n"
    if unmeasured:
        text += "\n# Left out before and not measured in those runs, so the earlier reasons stand\n"
        text += "\n".join(list_lines(tests, unmeasured)) + "\n"
    if args.write:
        run_cov.LEFT_OUT.write_text(text)
        print(f"Wrote {run_cov.LEFT_OUT.relative_to(run_cov.ROOT)}")
    elif args.check:
        if run_cov.LEFT_OUT.read_text() != text:
            sys.exit(f"rank: {run_cov.LEFT_OUT.relative_to(run_cov.ROOT)} differs from the ranking")
        print(f"{run_cov.LEFT_OUT.relative_to(run_cov.ROOT)} matches the ranking")


if __name__ == "__main__":
    main()
