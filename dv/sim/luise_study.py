#!/usr/bin/env python3
"""Bias and spread of the coarse frequency estimate against the number of symbol-spaced lags."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ebn0", type=float, default=6.0)
    parser.add_argument("--offsets", default="-0.01,0.01")
    parser.add_argument("--lags", default="3,6,8,10,12,14,16")
    parser.add_argument("--blocks", type=int, default=400, help="blocks per offset and lag count")
    parser.add_argument("--mod", default="QPSK,OQPSK")
    parser.add_argument("--weights", default="spanning", choices=("spanning", "block", "exact"))
    parser.add_argument("--sample-lags", action="store_true", help="also the 1, 2 and 3-sample lags")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    offsets = [float(v) for v in args.offsets.split(",")]
    configurations = [(int(m), cvt_model.SAMPLES_PER_SYMBOL) for m in args.lags.split(",")]
    if args.sample_lags:
        configurations.insert(0, (3, 1))
    modes = {"BPSK": cvt_model.BPSK, "QPSK": cvt_model.QPSK, "OQPSK": cvt_model.OQPSK}

    print(f"Eb/N0 {args.ebn0} dB, {args.blocks} blocks of {cvt_chain.LUISE_BLOCK} samples per row, "
          f"offsets and results in percent of the symbol rate")
    print(f"{'mod':6} {'lags':>4} {'step':>4} {'range':>6} {'offset':>7} {'mean':>7} {'bias':>7} {'std':>6} "
          f"{'p99|err|':>8} {'>0.5%':>6} {'bias bound':>10}")
    for name in args.mod.split(","):
        for lags, step in configurations:
            for offset in offsets:
                estimates = []
                while len(estimates) < args.blocks:
                    estimates.extend(cvt_chain.luise_trial(offset, args.ebn0, lags, rng, modes[name], blocks=8,
                                                           lag_step=step, weights=args.weights))
                estimates = np.array(estimates[:args.blocks])
                error = estimates - offset
                bound = 1.96 * error.std(ddof=1) / np.sqrt(len(error))
                print(f"{name:6} {lags:4d} {step:4d} {100 * cvt_chain.luise_range(lags, step):6.2f} "
                      f"{100 * offset:7.2f} {100 * estimates.mean():7.3f} {100 * error.mean():7.3f} "
                      f"{100 * error.std(ddof=1):6.3f} {100 * np.quantile(np.abs(error), 0.99):8.3f} "
                      f"{np.mean(np.abs(error) > 0.005):6.3f} {100 * bound:10.3f}", flush=True)


if __name__ == "__main__":
    main()
