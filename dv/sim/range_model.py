#!/usr/bin/env python3
"""Timestamp bias and RMS error of the floating-point loops, for comparison with the range run.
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
    parser.add_argument("--ebn0", type=float, default=8.0)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--delay", type=float, default=-1.0, help="samples; negative draws 20 to 200 per run")
    parser.add_argument("--foff", type=float, default=0.0, help="cycles per symbol")
    parser.add_argument("--mod", default="OQPSK")
    parser.add_argument("--runs", type=int, default=6)
    parser.add_argument("--frames", type=int, default=20)
    parser.add_argument("--skip", type=int, default=8, help="frames left out while the loops settle")
    parser.add_argument("--ffc-scale", type=float, default=1.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    gains = {"ffc_kp": cvt_chain.DEFAULT_GAINS["ffc_kp"] * args.ffc_scale,
             "ffc_ki": cvt_chain.DEFAULT_GAINS["ffc_ki"] * args.ffc_scale}
    errors = []
    missing = 0
    for run in range(args.runs):
        delay = args.delay if args.delay >= 0 else rng.uniform(20, 200)
        result = cvt_chain.link(args.frames, MODES[args.mod], args.ebn0, rng, delay=delay, ppm=args.ppm,
                                offset=args.foff, gains=gains, loops="tracking")
        error = (result["stamps"] - result["truth"])[args.skip:] / cvt_chain.SAMPLES_PER_SYMBOL
        missing += int(np.isnan(error).sum())
        errors.extend(error[~np.isnan(error)])
    errors = np.array(errors)
    if len(errors) == 0:
        sys.exit("range_model: no timestamp measured")
    bias = errors.mean()
    rms = np.sqrt(np.mean(errors ** 2))
    bound = 1.96 * errors.std(ddof=1) / np.sqrt(len(errors))
    print(f"model range: {args.mod} Eb/N0 {args.ebn0:.2f} dB, {args.ppm:.1f} ppm, {len(errors)} timestamps "
          f"({missing} headers missed), phase-loop gains x{args.ffc_scale}")
    print(f"model range: timestamp bias {bias:+.5f} +- {bound:.5f} symbols (target at most 0.01), "
          f"RMS error {rms:.5f} symbols (target at most 0.03)")


if __name__ == "__main__":
    main()
