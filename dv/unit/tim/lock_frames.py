#!/usr/bin/env python3
"""Frame by frame decision errors of timing-loop runs, and the frame from which each run holds lock."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_tim import ROTATION, rail_errors  # noqa: E402

FRAME_SYMBOLS = 141


def frame_error_rates(run):
    with open(os.path.join(run, "params.json")) as f:
        params = json.load(f)
    data = np.loadtxt(os.path.join(run, "symbols.txt"), ndmin=2)
    time_i = data[:, 2] + data[:, 3] / 65536.0
    time_q = data[:, 4] + data[:, 5] / 65536.0
    rotations = (0, 2) if params["mod"] == "bpsk" else (0, 1, 2, 3)
    rates = []
    for start in range(0, len(data) - FRAME_SYMBOLS + 1, FRAME_SYMBOLS):
        frame = slice(start, start + FRAME_SYMBOLS)
        best = 1.0
        # Frame synchronization resolves the phase afresh at every header
        for r in rotations:
            (src_i, sign_i), (src_q, sign_q) = ROTATION[r]
            wrong, _, _ = rail_errors(data[frame, 0], time_i[frame], src_i, sign_i, params)
            count, total = int(np.sum(wrong)), FRAME_SYMBOLS
            if params["mod"] != "bpsk":
                wrong, _, _ = rail_errors(data[frame, 1], time_q[frame], src_q, sign_q, params)
                count, total = count + int(np.sum(wrong)), 2 * FRAME_SYMBOLS
            best = min(best, count / total)
        rates.append(best)
    return np.array(rates)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", help="folders with params.json and symbols.txt")
    parser.add_argument("--threshold", type=float, default=0.03, help="rail error rate of a bad frame")
    args = parser.parse_args()
    locks = []
    for run in args.runs:
        rates = frame_error_rates(run)
        bad = np.nonzero(rates > args.threshold)[0]
        lock = 0 if len(bad) == 0 else int(bad[-1]) + 1
        locks.append(lock)
        print("%s: holds from frame %d, %s" % (run, lock, " ".join("%.1f" % (100 * r) for r in rates)))
    locks = np.array(locks)
    print("runs %d, holding from frame: %s, by frame 8: %.1f %%"
          % (len(locks), " ".join("%d:%d" % (f, n) for f, n in enumerate(np.bincount(locks)) if n),
             100 * np.mean(locks <= 8)))


if __name__ == "__main__":
    main()
