#!/usr/bin/env python3
"""Deliberate test bugs of the decoder, applied to a copy of the tree, never to the design itself."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]

# name: (file, text, faulty text, test, what the check must report)
FAULTS = {
    "saturation": ("rtl/dec/cvt_dec_post.v",
                   "localparam signed [SUM_W-1:0] POST_MAX = 255;",
                   "localparam signed [SUM_W-1:0] POST_MAX = 254;",
                   "dec_random",
                   "state mismatches with every packet matching"),
}


def copy_tree(target):
    listed = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                            capture_output=True, text=True, check=True).stdout.splitlines()
    if target.exists():
        shutil.rmtree(target)
    for name in listed:
        source = ROOT / name
        if name.startswith("build/") or not source.is_file():
            continue
        (target / name).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, target / name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("fault", choices=sorted(FAULTS))
    parser.add_argument("--build", default="small")
    parser.add_argument("--seed", default="7")
    args = parser.parse_args()

    path, text, faulty, test, expectation = FAULTS[args.fault]
    copy = ROOT / "build" / "planted" / args.fault
    copy_tree(copy)
    source = copy / path
    content = source.read_text()
    if content.count(text) != 1:
        print(f"planted_fault: {path} holds {content.count(text)} copies of {text!r}, expected one")
        return 1
    source.write_text(content.replace(text, faulty))

    result = subprocess.run(["make", "-s", "--no-print-directory", f"run-{test}", f"BUILD={args.build}",
                             f"SEED={args.seed}", "OUT=build/planted"], cwd=copy, capture_output=True,
                            text=True)
    output = result.stdout + result.stderr
    (copy / "planted.log").write_text(output)
    packets = re.search(r"(\d+) packet mismatches", output)
    states = re.search(r"(\d+) state mismatches", output)
    print(f"planted_fault: {args.fault} in a copy of {path}, {test} in the {args.build} build")
    for line in output.splitlines():
        if line.startswith("check_dec:") and "mismatches" in line:
            print(f"  {line}")
    if packets is None or states is None:
        print(f"planted_fault: the check did not report its figures (log in {copy}/planted.log)")
        return 1
    caught = result.returncode != 0 and int(states.group(1)) > 0
    decisions_unchanged = int(packets.group(1)) == 0
    print(f"planted_fault: {'caught' if caught else 'NOT caught'}, "
          f"{'no decision changed' if decisions_unchanged else 'decisions changed'} "
          f"(expected: {expectation})")
    return 0 if caught and decisions_unchanged else 1


if __name__ == "__main__":
    sys.exit(main())
