#!/usr/bin/env python3
"""Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs its test."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import test_sets  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ACTIVE = ROOT / "dv" / "mutants" / "active_tests.txt"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
TIMEOUT_S = 900


def listed(path):
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition("\t" if "\t" in line else " ")
            entries[key] = reason.strip()
    return entries


def tree_files():
    result = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    return [name for name in result.stdout.splitlines() if not name.startswith("build/")]


def make_copy(row, work):
    copy = work / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    for name in tree_files():
        source = ROOT / name
        if source.is_file():
            target = copy / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)
    return copy


def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run_row(row, work, known):
    # A test that already fails on the design cannot show a kill
    if row["test"] in known:
        return row, "its test is a known issue"
    copy = make_copy(row, work)
    if not apply(row, copy):
        return row, "line gone"
    build = subprocess.run(["slang", "-q", "-Irtl/include", "-f", "rtl/cvt.f", "--top", "cvt_top"],
                           cwd=copy, capture_output=True, text=True)
    if build.returncode != 0:
        return row, "build error"
    # The test runs in its own process group, so that a time-out also ends the
    # simulator and not only make.
    test = subprocess.Popen(["make", "-s", "--no-print-directory", f"run-{row['test']}",
                             "OUT=build/mutant", "SEED=7"], cwd=copy, stdout=subprocess.DEVNULL,
                            stderr=subprocess.DEVNULL, start_new_session=True)
    try:
        test.wait(timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        os.killpg(test.pid, signal.SIGKILL)
        test.wait()
        return row, "timed out"
    shutil.rmtree(copy, ignore_errors=True)
    return row, "killed" if test.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--all", action="store_true", help="run every row, active or not")
    parser.add_argument("--ids", nargs="*", default=None, help="run only these rows")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    active = set(listed(ACTIVE))
    waivers = listed(WAIVERS)
    # A known issue of either build keeps its mutant rows from counting
    known = {name: reason for (_, name), reason in
             test_sets.read_known_issues([KNOWN_ISSUES] if KNOWN_ISSUES.exists() else []).items()}
    if len(waivers) > 2:
        sys.exit("at most two mutants may be waived")
    chosen = [row for row in rows if args.all or row["test"] in active]
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
    if not chosen:
        sys.exit("no mutant rows are active")

    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    outcome = {"killed": 0, "survived": 0, "waived": 0, "other": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status in pool.map(lambda r: run_row(r, work, known), chosen):
            if status == "survived" and row["id"] in waivers:
                status = f"survived, waived: {waivers[row['id']]}"
                outcome["waived"] += 1
            elif status in outcome:
                outcome[status] += 1
            else:
                outcome["other"] += 1
            print(f"{row['id']:>3} {row['file']}:{row['line']} {row['test']}: {status}", flush=True)

    print(f"mutants: {outcome['killed']} killed, {outcome['survived']} survived, "
          f"{outcome['waived']} waived, {outcome['other']} not run to a verdict "
          f"(of {len(chosen)} active, {len(rows)} in the table)")
    sys.exit(0 if outcome["survived"] == 0 and outcome["other"] == 0 else 1)


if __name__ == "__main__":
    main()
