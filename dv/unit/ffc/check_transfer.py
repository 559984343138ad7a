#!/usr/bin/env python3
"""Hand-over of the phase loop's integrator to the coarse word: the total derotation phase with
transfers against the same stimulus without them."""

import argparse
import sys

import numpy as np

CYCLE = 2 ** 32


def read(path):
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return rows[:, 0], rows[:, 1], rows[:, 2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("with_transfer")
    parser.add_argument("without_transfer")
    parser.add_argument("--max-deg", type=float, required=True,
                        help="largest difference of the total phase after the first transfer")
    args = parser.parse_args()
    tags, total, flags = read(args.with_transfer)
    tags_plain, total_plain, flags_plain = read(args.without_transfer)
    failures = []
    if len(tags) != len(tags_plain) or np.any(tags != tags_plain):
        failures.append("the two runs saw different samples")
    if flags_plain.any():
        failures.append("a transfer in the run without transfers")
    count = int(flags.sum())
    if count == 0:
        failures.append("no transfer took place")
    if failures:
        print("check_transfer: " + "; ".join(failures))
        sys.exit(1)

    # Up to the first transfer and for three samples after it the runs are the same loop. The
    # hand-over reaches the split of the phase from the second sample after the carrying one, and the
    # requantized rotation reaches the total two samples later, so any jump before that is the
    # transfer's own.
    first = int(np.flatnonzero(flags)[0])
    same = slice(0, min(first + 4, len(total)))
    mismatched = np.flatnonzero(total[same] != total_plain[same])
    difference = ((total - total_plain + CYCLE // 2) % CYCLE - CYCLE // 2) * 360.0 / CYCLE
    largest = float(np.max(np.abs(difference[first:])))
    print(f"check_transfer: {count} transfers, first at sample {first}; total phase equal through sample "
          f"{first + 3}: {'yes' if len(mismatched) == 0 else 'no, first difference at ' + str(mismatched[0])}; "
          f"largest difference afterwards {largest:.3f} degrees (bound {args.max_deg})")
    if len(mismatched) or largest > args.max_deg:
        sys.exit(1)


if __name__ == "__main__":
    main()
