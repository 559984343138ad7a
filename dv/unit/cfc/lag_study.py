#!/usr/bin/env python3
"""Floating-point study of the Luise lag count for the coarse frequency estimator."""

import argparse
import sys

import numpy as np

sys.path.insert(0, __file__.rsplit("/", 1)[0])
import sync_channel as ch  # noqa: E402

BLOCK = 512


def luise(x, mod, lags, spacing, aligned=False):
    """Per-block estimates in cycles per symbol, lags m * spacing, m = 1..lags."""
    if aligned:
        x = np.concatenate(([0, 0], x.real[:-2])) + 1j * x.imag
    power = 2 if mod == "bpsk" else 4
    z = x ** power
    estimates = []
    start = lags * spacing
    for b in range((len(z) - start) // BLOCK):
        k = start + b * BLOCK + np.arange(BLOCK)
        acc = 0j
        for m in range(1, lags + 1):
            acc += np.sum(z[k] * np.conj(z[k - m * spacing]))
        angle = np.angle(acc) / (2 * np.pi)
        samples = angle / (power * spacing * (lags + 1) / 2)
        estimates.append(samples * ch.SPS)
    return np.array(estimates)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ebn0", type=float, default=6.0)
    parser.add_argument("--foff", type=float, default=0.01)
    parser.add_argument("--symbols", type=int, default=40000)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()

    print("mod      spacing  M  range%%   bias%%   spread%%  (offset %.2f%% at %.1f dB)"
          % (100 * args.foff, args.ebn0))
    cases = (("qpsk", "qpsk", False), ("oqpsk", "oqpsk", False), ("oqpsk-al", "oqpsk", True),
             ("bpsk", "bpsk", False))
    for name, mod, aligned in cases:
        for sign in (1, -1):
            wave = ch.channel(mod, args.symbols, args.ebn0, sign * args.foff, 30.0,
                              delay=1.3, seed=args.seed, quantize=False)
            x = (wave["i"] + 1j * wave["q"]) / ch.FULL_SCALE
            rows = [(1, 3)] + [(4, m) for m in (3, 8, 10, 12, 14)]
            for spacing, lags in rows:
                est = luise(x[200:], mod, lags, spacing, aligned)
                power = 2 if mod == "bpsk" else 4
                span = ch.SPS / (power * spacing * (lags + 1))
                print("%-9s %6d %2d %7.2f %7.3f %8.3f" % (
                    name if sign > 0 else "-" + name, spacing, lags, 100 * span,
                    100 * (np.mean(est) - sign * args.foff), 100 * np.std(est)))


if __name__ == "__main__":
    main()
