#!/usr/bin/env python3
"""Runs every registered test of one build in parallel and prints the tally."""

import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
TEST_TIMEOUT_S = 1200


def known_issues():
    """Test names listed as known issues, with their reasons."""
    issues = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            issues[name] = reason.strip()
    return issues


def list_tests(build):
    result = subprocess.run(
        ["make", "-s", "--no-print-directory", "list-tests", f"BUILD={build}"],
        cwd=ROOT, capture_output=True, text=True, check=True)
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
    parser.add_argument("--seed", default="7")
    parser.add_argument("--out", default=None)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    if args.out is None:
        args.out = f"build/{args.build}"
    args.out = str((ROOT / args.out).resolve())

    names = args.tests or list_tests(args.build)
    issues = known_issues()
    passed, failed, known = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, ok, seconds, text in pool.map(lambda n: run_test(n, args), names):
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

    if known:
        print(f"known issues: {len(known)} tests failed as listed in dv/known_issues.txt: "
              + ", ".join(known))
    print(f"{len(passed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
