#!/usr/bin/env python3
"""Timestamp bias of the floating-point loops across the input level at the converter, with the AGC loop
against a settled AGC. The model runs its earlier loops (loops "tracking"), on which the verification plan's
figures were measured."""

import argparse
import concurrent.futures
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import cvt_chain  # noqa: E402

MODES = {"BPSK": 0, "QPSK": 1, "OQPSK": 2}


def level_run(job):
    level_db, frontend, args, seed = job
    rng = np.random.default_rng(seed)
    errors = []
    for _ in range(args.runs):
        result = cvt_chain.link(args.frames, MODES[args.mod], args.ebn0, rng, delay=rng.uniform(20, 200),
                                ppm=args.ppm, frontend=frontend, level=10 ** (level_db / 20), adc_bits=args.adc_bits,
                                loops="tracking")
        error = (result["stamps"] - result["truth"])[args.skip:] / cvt_chain.SAMPLES_PER_SYMBOL
        errors.extend(error[~np.isnan(error)])
    return np.array(errors)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--levels", default="-54,-48,-42,-36,-30,-24,-18,-15,-12,-9",
                        help="signal RMS per rail at the converter, dB of full scale")
    parser.add_argument("--ebn0", type=float, default=8.0)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--mod", default="OQPSK")
    parser.add_argument("--runs", type=int, default=6)
    parser.add_argument("--frames", type=int, default=20)
    parser.add_argument("--skip", type=int, default=8, help="frames left out while the loops settle")
    parser.add_argument("--adc-bits", type=int, default=12)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    levels = [float(v) for v in args.levels.split(",")]
    jobs = [(levels[0], "ideal", args, args.seed)] + [(level, "design", args, args.seed + 1 + i)
                                                       for i, level in enumerate(levels)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(level_run, jobs))
    print(f"model agc bias: {args.mod} Eb/N0 {args.ebn0} dB, {args.ppm} ppm, {args.runs} runs of {args.frames} frames "
          f"per level (first {args.skip} left out), random delay, {args.adc_bits}-bit converter, errors in symbols")
    print(f"{'level dBFS':>10} {'front end':>10} {'stamps':>7} {'bias':>9} {'95% +-':>8} {'RMS':>8}")
    for (level, frontend, _, _), errors in zip(jobs, results):
        bound = 1.96 * errors.std(ddof=1) / np.sqrt(len(errors))
        print(f"{level if frontend == 'design' else float('nan'):10.1f} {frontend:>10} {len(errors):7d} "
              f"{errors.mean():+9.5f} {bound:8.5f} {np.sqrt(np.mean(errors ** 2)):8.5f}", flush=True)


if __name__ == "__main__":
    main()
