#!/usr/bin/env python3
"""Runs every registered test of one build in parallel and prints the tally."""

import argparse
import concurrent.futures
import json
import os
import pathlib
import subprocess
import sys
import time

import test_sets

ROOT = pathlib.Path(__file__).resolve().parents[1]
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
TEST_TIMES = ROOT / "dv" / "test_times.txt"
TEST_TIMEOUT_S = 1200
# A test never timed is taken to be as long as this, so that it starts among the long ones
UNTIMED_S = 60.0


def known_issues(build):
    """Tests listed as known issues of this build, with their reasons."""
    listed = test_sets.read_known_issues([KNOWN_ISSUES] if KNOWN_ISSUES.exists() else [])
    return {name: reason for (where, name), reason in listed.items() if where == build}


def test_times(build, out):
    """Seconds of each test, from this output folder's last run or else from dv/test_times.txt."""
    times = {}
    if TEST_TIMES.exists():
        for line in TEST_TIMES.read_text().splitlines():
            fields = line.split()
            if len(fields) == 3 and not line.startswith("#") and fields[0] == build:
                times[fields[1]] = float(fields[2])
    try:
        times.update(json.loads((pathlib.Path(out) / "durations.json").read_text()))
    except (OSError, ValueError):
        pass
    return times


def save_times(build, seconds):
    """Writes the times of this run into dv/test_times.txt, keeping those of tests not run."""
    header = ["# Seconds of each test of make test, written by dv/regress.py --save-times from its "
              "last run; the regression starts the slowest first"]
    kept = []
    if TEST_TIMES.exists():
        kept = [line for line in TEST_TIMES.read_text().splitlines()
                if line.strip() and not line.startswith("#")
                and not (line.split()[0] == build and line.split()[1] in seconds)]
    kept += [f"{build} {name} {value:.1f}" for name, value in seconds.items()]
    kept.sort(key=lambda line: (line.split()[0], line.split()[1]))
    TEST_TIMES.write_text("\n".join(header + kept) + "\n")


def list_tests(build, regress_set):
    result = subprocess.run(
        ["make", "-s", "--no-print-directory", "list-tests", f"BUILD={build}", f"REGRESS_SET={regress_set}"],
        cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"make list-tests BUILD={build} REGRESS_SET={regress_set} failed:\n{result.stderr.strip()}")
    names = result.stdout.split()
    if not names:
        sys.exit("no tests are registered")
    return list(dict.fromkeys(names))


def run_test(name, args):
    log = pathlib.Path(args.out) / name / "make.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    command = ["make", "-s", "--no-print-directory", f"run-{name}", f"BUILD={args.build}",
               f"SEED={args.seed}", f"OUT={args.out}"]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                timeout=TEST_TIMEOUT_S)
        passed = result.returncode == 0
        text = result.stdout + result.stderr
    except subprocess.TimeoutExpired as expired:
        passed = False
        text = f"timed out after {TEST_TIMEOUT_S} s\n{expired.stdout or ''}"
    log.write_text(text)
    return name, passed, time.monotonic() - start, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small")
    parser.add_argument("--set", default="ci", choices=("ci", "release"),
                        help="release adds the tests of dv/release_tests.txt")
    parser.add_argument("--seed", default="7")
    parser.add_argument("--out", default=None)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--save-times", action="store_true",
                        help="write this run's times into dv/test_times.txt")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    if args.out is None:
        args.out = f"build/{args.build}"
    args.out = str((ROOT / args.out).resolve())

    start = time.monotonic()
    names = args.tests or list_tests(args.build, args.set)
    issues = known_issues(args.build)
    times = test_times(args.build, args.out)
    # Slowest first, so that no long test starts while the others run out
    names.sort(key=lambda name: -times.get(name, UNTIMED_S))
    seconds_of = {}
    passed, failed, known = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_test, name, args) for name in names]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, text = future.result()
            seconds_of[name] = seconds
            if ok:
                note = "  (listed as a known issue; it now passes)" if name in issues else ""
                print(f"PASS  {name:32s} {seconds:7.1f} s{note}", flush=True)
                passed.append(name)
            elif name in issues:
                print(f"KNOWN {name:32s} {seconds:7.1f} s  {issues[name]}", flush=True)
                known.append(name)
            else:
                print(f"FAIL  {name:32s} {seconds:7.1f} s", flush=True)
                print("      " + "\n      ".join(text.strip().splitlines()[-15:]), flush=True)
                failed.append(name)

    durations = pathlib.Path(args.out) / "durations.json"
    try:
        recorded = json.loads(durations.read_text())
    except (OSError, ValueError):
        recorded = {}
    recorded.update(seconds_of)
    durations.write_text(json.dumps(recorded, indent=1, sort_keys=True))
    if args.save_times:
        save_times(args.build, dict(sorted(seconds_of.items())))
    if known:
        print(f"known issues: {len(known)} tests failed as listed in dv/known_issues.txt: "
              + ", ".join(known))
    print(f"{len(passed)} passed, {len(failed)} failed, {time.monotonic() - start:.0f} s with "
          f"{args.jobs} jobs")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
