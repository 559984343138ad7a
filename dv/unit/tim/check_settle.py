#!/usr/bin/env python3
"""Symbol times while the timing loop reports settled, against the injected channel."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check_tim import best_rotation  # noqa: E402

# Symbols either side of a cut whose pulses overlap it
EDGE = 8


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="folder with params.json and symbols.txt")
    parser.add_argument("--bound", type=float, default=0.1, help="time error allowed while settled, symbols")
    parser.add_argument("--min-settled", type=int, default=200,
                        help="settled symbols each part of the signal must have")
    parser.add_argument("--settle-within", type=int, default=None,
                        help="symbols from the end of the acquisition after the cut to the first settled one")
    args = parser.parse_args()

    with open(os.path.join(args.run, "params.json")) as f:
        params = json.load(f)
    path = os.path.join(args.run, "symbols.txt")
    data = np.loadtxt(path, ndmin=2) if os.path.exists(path) else np.zeros((0, 8))
    if data.shape[1] < 9 or len(data) < params["samples"] // 4 - 16:
        print("check_settle: %d symbols for %d samples" % (len(data), params["samples"]))
        return 1

    # Parts of the signal by the true time of each symbol
    factor = 1 << params["log2f"]
    true_symbol = ((data[:, 2] + data[:, 3] / 65536.0) / factor * (1 + params["ppm"] * 1e-6)
                   - params["delay"]) / 4
    # A stamp has TDRIFT clear only with the loop settled and, for OQPSK, the slip detector steady
    settled = (data[:, 6] != 0) & (data[:, 7] != 0)
    parts = [("before the cut", true_symbol < params["cut_start"] - EDGE),
             ("after the cut", true_symbol >= params["cut_start"] + params["cut_symbols"] + EDGE)]

    failed = False
    for name, part in parts:
        chosen = part & settled
        count = int(np.sum(chosen))
        if count < args.min_settled:
            print("check_settle: %s, %d settled symbols, fewer than %d" % (name, count, args.min_settled))
            failed = True
            continue
        wrong, rotation, timing, _ = best_rotation(data, params, chosen)
        first = int(np.argmax(chosen))
        worst = int(np.argmax(np.abs(timing) * chosen))
        print("check_settle: %s, %d settled symbols from symbol %.0f, rotation %d, %d decision errors, "
              "time error %.3f at the first, worst %.3f at symbol %.0f"
              % (name, count, true_symbol[first], 90 * rotation, wrong, timing[first], timing[worst],
                 true_symbol[worst]))
        if abs(timing[worst]) > args.bound:
            print("check_settle: %s, settled with the strobes %.3f symbol off, more than %.2f"
                  % (name, timing[worst], args.bound))
            failed = True
    # Settling time after the coarse loop's last block, which ends the acquisition after the cut
    if args.settle_within is not None:
        after = np.where(true_symbol >= params["cut_start"])[0]
        acquiring = data[:, 8] != 0
        started = after[acquiring[after]]
        ended = np.where(~acquiring[started[0]:])[0] if len(started) else []
        if len(ended) == 0:
            print("check_settle: no acquisition after the cut")
            failed = True
        else:
            done = started[0] + ended[0]
            settled_after = np.where(settled[done:])[0]
            if len(settled_after) == 0:
                print("check_settle: not settled after the acquisition that follows the cut")
                failed = True
            else:
                delay = int(settled_after[0])
                print("check_settle: settled %d symbols after the coarse loop's last block" % delay)
                if delay > args.settle_within:
                    print("check_settle: settled later than %d symbols after the last block" % args.settle_within)
                    failed = True
    print("check_settle: %s foff %.4f ppm %.0f delay %.3f ebn0 %.1f seed %d: %s"
          % (params["mod"], params["foff"], params["ppm"], params["delay"], params["ebn0"], params["seed"],
             "failed" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
