#!/usr/bin/env python3
"""Prints the tests of one build's CI run or release regression, from the tests it registers."""

import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[1]
RELEASE_TESTS = ROOT / "dv" / "release_tests.txt"
BUILDS = ("small", "large")


def read_release_tests():
    """(build, test) of every line of dv/release_tests.txt, with its line number."""
    moved = {}
    for number, line in enumerate(RELEASE_TESTS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or parts[0] not in BUILDS or not parts[1] or not parts[2]:
            raise ValueError(f"{RELEASE_TESTS.name}:{number}: expected 'small or large | test | reason'")
        if (parts[0], parts[1]) in moved:
            raise ValueError(f"{RELEASE_TESTS.name}:{number}: {parts[0]} {parts[1]} is listed twice")
        moved[(parts[0], parts[1])] = number
    return moved


def read_known_issues(paths):
    """Reasons of the listed known issues by (build, test). A line names the test alone for both
    builds, or small:NAME or large:NAME for one, and then its reason."""
    issues = {}
    for path in paths:
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                where, _, name = key.rpartition(":")
                for build in ((where,) if where else BUILDS):
                    issues[(build, name)] = reason.strip()
    return issues


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, choices=BUILDS)
    parser.add_argument("--set", required=True, choices=("ci", "release"))
    for build in BUILDS:
        parser.add_argument(f"--{build}", required=True, help=f"every test of the {build} build, in one word list")
    args = parser.parse_args()

    registered = {build: list(dict.fromkeys(getattr(args, build).split())) for build in BUILDS}
    for build in BUILDS:
        if not registered[build]:
            sys.exit(f"no tests are registered for the {build} build")
    try:
        moved = read_release_tests()
    except (OSError, ValueError) as error:
        sys.exit(f"release tests: {error}")

    # A moved test must still exist in its build, or the release regression would skip it unseen
    unknown = [f"{RELEASE_TESTS.name}:{number}: {name} is not a test of the {build} build"
               for (build, name), number in moved.items() if name not in registered[build]]
    if unknown:
        sys.exit("\n".join(unknown))

    registered = registered[args.build]
    ci = [name for name in registered if (args.build, name) not in moved]
    if not ci:
        sys.exit(f"every test of the {args.build} build is listed in {RELEASE_TESTS.name}")
    print(" ".join(registered if args.set == "release" else ci))


if __name__ == "__main__":
    main()
