#!/usr/bin/env python3
"""Print the frame error rate measured through the design next to the model's
floating-point decoder with ideal synchronization, at the same Eb/N0 points."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))
import cvt_fer  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("fer_file")
    parser.add_argument("--k", default="")
    parser.add_argument("--model-frames", type=int, default=2000)
    parser.add_argument("--max-iter", type=int, default=16)
    args = parser.parse_args()

    rows = []
    with open(args.fer_file) as source:
        for line in source:
            ebn0, errors, frames = line.split()
            rows.append((float(ebn0), int(errors), int(frames)))
    if not rows:
        sys.exit("fer_table: no Eb/N0 point was measured")

    decoders = ("minsum", "fixed") if args.k else ("minsum",)
    k = int(args.k) if args.k else 0
    rng = np.random.default_rng(1)
    print(f"{'Eb/N0':>6} {'frames':>7} {'FER':>10} {'model float':>12}" + (f" {'model fixed':>12}" if args.k else ""))
    for ebn0, errors, frames in rows:
        model = cvt_fer.fer_point(ebn0, max(args.model_frames, frames), args.max_iter, k, rng, decoders=decoders)
        line = f"{ebn0:6.2f} {frames:7d} {errors / max(frames, 1):10.4g} {model['minsum']['fer']:12.4g}"
        if args.k:
            line += f" {model['fixed']['fer']:12.4g}"
        print(line)


if __name__ == "__main__":
    main()
