#!/usr/bin/env python3
"""Floating-point block estimates on the stimuli of the cfc_offset test.

The stimuli are rebuilt from the test's own seeds without quantization, and the
Luise estimator of the coarse unit (M = 10 symbol-spaced lags, blocks of 512
samples, all weights 1/512) runs on them in double precision. The spread it gives
is what the estimator itself reaches on that noise, with no hardware rounding.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import sync_channel as ch  # noqa: E402

BLOCK = 512
LAGS = 10
SPACING = 4


def estimates(x, power):
    """Per-block estimates in cycles per symbol, with zero history before the first sample."""
    z = x ** power
    padded = np.concatenate((np.zeros(LAGS * SPACING, dtype=complex), z))
    values = []
    for b in range(len(z) // BLOCK):
        k = LAGS * SPACING + b * BLOCK + np.arange(BLOCK)
        acc = 0j
        for m in range(1, LAGS + 1):
            acc += np.sum(padded[k] * np.conj(padded[k - m * SPACING]))
        angle = np.angle(acc) / (2 * np.pi)
        values.append(angle / (power * SPACING * (LAGS + 1) / 2) * ch.SPS)
    return np.array(values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=7, help="the test's SEED")
    parser.add_argument("--seeds", type=int, default=1, help="run this many seeds from --seed on")
    args = parser.parse_args()

    # The cases of run-cfc_offset: name, modulation, phase, offset, seed step, spread bound
    cases = (("qpsk +1 %", "qpsk", 30.0, 0.01, 0, 0.2),
             ("qpsk -1 %", "qpsk", 75.0, -0.01, 1, 0.2),
             ("bpsk +1 %", "bpsk", 10.0, 0.01, 2, 0.1),
             ("oqpsk -1 %", "oqpsk", 50.0, -0.01, 3, 0.3))
    print("case        seed  blocks  bias %   spread %  bound %")
    for seed in range(args.seed, args.seed + args.seeds):
        for name, mod, phase, foff, step, bound in cases:
            rng = np.random.default_rng(seed + step + 1000)
            delay = float(rng.uniform(0.0, 4.0))
            wave = ch.channel(mod, 10400, 6.0, foff, phase, 0.0, delay, 0.0, seed + step,
                              quantize=False)
            x = (wave["i"] + 1j * wave["q"]) / ch.FULL_SCALE
            power = 2 if mod == "bpsk" else 4
            values = estimates(x, power)[1:]
            print("%-11s %4d  %6d  %7.4f  %8.4f  %6.2f" % (
                name, seed + step, len(values), 100 * (np.mean(values) - foff),
                100 * np.std(values), bound))
    return 0


if __name__ == "__main__":
    sys.exit(main())
