#!/usr/bin/env python3
"""Frames to the first good frame through the floating-point loops, per trial, at a frequency offset.
The model runs its earlier loops (loops "tracking")."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import cvt_chain  # noqa: E402

MODES = {"BPSK": 0, "QPSK": 1, "OQPSK": 2}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--foff", type=float, default=0.01, help="offset in cycles per symbol, sign alternates")
    parser.add_argument("--ebn0", type=float, default=6.0)
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--frames", type=int, default=10)
    parser.add_argument("--mod", default="OQPSK")
    parser.add_argument("--k", type=int, default=2)
    parser.add_argument("--lags", type=int, default=cvt_chain.LAGS)
    parser.add_argument("--cfc-gains", default="",
                        help="coarse loop gain with its tracking gear, or per-block gains of which the last holds")
    parser.add_argument("--ffc-scale", type=float, default=1.0, help="factor on both phase-loop gains")
    parser.add_argument("--tim-scale", type=float, default=1.0, help="factor on both timing-loop gains")
    parser.add_argument("--sync", choices=("search", "aided"), default="search",
                        help="search runs the back end's search, verify and lock; aided looks in the true slot")
    parser.add_argument("--delay", default="20,200",
                        help="range of the signal's arrival after reset, in samples (noise only before it)")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    schedule = [float(v) for v in args.cfc_gains.split(",")] if args.cfc_gains else []
    gains = {"cfc": schedule[0] if len(schedule) == 1 else schedule} if schedule else {}
    gains["ffc_kp"] = cvt_chain.DEFAULT_GAINS["ffc_kp"] * args.ffc_scale
    gains["ffc_ki"] = cvt_chain.DEFAULT_GAINS["ffc_ki"] * args.ffc_scale
    gains["tim_kp"] = cvt_chain.DEFAULT_GAINS["tim_kp"] * args.tim_scale
    gains["tim_ki"] = cvt_chain.DEFAULT_GAINS["tim_ki"] * args.tim_scale
    earliest, latest = (float(v) for v in args.delay.split(","))
    needed = []
    for trial in range(args.trials):
        offset = args.foff if trial % 2 == 0 else -args.foff
        result = cvt_chain.link(args.frames, MODES[args.mod], args.ebn0, rng, delay=rng.uniform(earliest, latest),
                                offset=offset, lags=args.lags, gains=gains, decode_k=args.k, sync=args.sync,
                                loops="tracking")
        if args.sync == "search":
            needed.append(cvt_chain.first_good_delivered(result))
        else:
            needed.append(cvt_chain.frames_to_first_good(result))
    needed = np.array(needed)
    within = np.mean((needed > 0) & (needed <= 8))
    low, high = cvt_chain.cvt_fer.fer_bound(int(((needed > 0) & (needed <= 8)).sum()), len(needed))
    print(f"model acq: {args.mod} Eb/N0 {args.ebn0} dB, offset +-{args.foff:.4f} of the symbol rate, M {args.lags}, "
          f"arrival {earliest:g} to {latest:g} samples, coarse gains {args.cfc_gains or 'default'}, phase-loop gains x{args.ffc_scale}, timing-loop gains x{args.tim_scale}, frame sync {args.sync}")
    for count in range(1, args.frames + 1):
        print(f"model acq: {count:3d} frames: {int((needed == count).sum())}")
    print(f"model acq: never within {args.frames} frames: {int((needed < 0).sum())}")
    print(f"model acq: {100 * within:.1f}% within eight frames (95% interval {100 * low:.1f} to {100 * high:.1f}%, "
          f"target at least 95%)")


if __name__ == "__main__":
    main()
