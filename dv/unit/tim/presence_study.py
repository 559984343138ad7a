#!/usr/bin/env python3
"""Floating-point study of the signal-presence measure of cvt_tim.

The measure is the running mean, over about 64 input samples, of the matched
filter's magnitude estimate max(|I|, |Q|) + 0.3125 min(|I|, |Q|). The script
reports its spread for noise alone and for each modulation at the lowest Eb/N0
in use, with the front end's AGC modelled as in the unit tests' stimulus.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cfc"))
import sync_channel as ch  # noqa: E402

SHIFT = 6


def running_mean(wave):
    magnitude = ch.magnitude_estimate(np.asarray(wave["i"], float) + 1j * np.asarray(wave["q"], float))
    level = np.zeros(len(magnitude))
    value = 0.0
    for n, m in enumerate(magnitude):
        value = value - value / 2 ** SHIFT + m
        level[n] = value / 2 ** SHIFT
    # The first and last samples see the filter fill and drain
    return level[400:-400]


def noise_alone(samples, seed):
    rng = np.random.default_rng(seed)
    noise = rng.standard_normal(samples) + 1j * rng.standard_normal(samples)
    scale = ch.AGC_REFERENCE / np.mean(ch.magnitude_estimate(noise))
    mf = np.convolve(noise * scale * ch.FRONT_END_SCALE, ch.matched_taps())[:samples]
    return dict(i=mf.real, q=mf.imag)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()

    print("%-12s %6s %8s %8s %8s %8s" % ("input", "Eb/N0", "mean", "std", "min", "max"))
    level = running_mean(noise_alone(args.symbols * ch.SPS, args.seed))
    print("%-12s %6s %8.0f %8.0f %8.0f %8.0f" % ("noise alone", "-", level.mean(), level.std(), level.min(),
                                                 level.max()))
    for mod in ("bpsk", "qpsk", "oqpsk"):
        for ebn0 in (3.0, 6.0, 10.0):
            wave = ch.channel(mod, args.symbols, ebn0, 0.0, 0.0, 0.0, 0.0, 0.0, args.seed, quantize=False)
            level = running_mean(wave)
            print("%-12s %6.1f %8.0f %8.0f %8.0f %8.0f" % (mod, ebn0, level.mean(), level.std(), level.min(),
                                                           level.max()))


if __name__ == "__main__":
    main()
