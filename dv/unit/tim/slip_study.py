#!/usr/bin/env python3
"""Floating-point study of the half-symbol slip detector of cvt_tim.

The unit tests' matched-filter stimulus is interpolated (cubic) on time and half a
symbol off, and the running mean L / 32 of the detector's per-symbol difference is
reported with its standard deviation.
"""

import argparse
import os
import sys

import numpy as np
from scipy.interpolate import CubicSpline

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cfc"))
import sync_channel as ch  # noqa: E402

SHIFT = 4


def level(mod, ebn0, error, symbols, seed):
    wave = ch.channel(mod, symbols, ebn0, 0.0, 0.0, 0.0, 0.0, 0.0, seed, quantize=False)
    n = np.arange(len(wave["i"]))
    rail_i = CubicSpline(n, wave["i"])
    rail_q = CubicSpline(n, wave["q"])
    k = np.arange(50, symbols - 50)
    # Symbol k peaks at sample 4 k + 16 of the stream when the delay is zero
    strobe = ch.SPS * k + 4 * ch.SPAN + error
    middle = strobe + ch.SPS / 2
    strobe_i, strobe_q = np.abs(rail_i(strobe)), np.abs(rail_q(strobe))
    middle_i, middle_q = np.abs(rail_i(middle)), np.abs(rail_q(middle))
    if mod == "bpsk":
        x = middle_i - strobe_i
    elif mod == "oqpsk":
        x = middle_i + strobe_q - strobe_i - middle_q
    else:
        x = middle_i + middle_q - strobe_i - strobe_q
    running = np.zeros(len(x))
    value = 0.0
    for j, term in enumerate(x):
        value = value - value / (1 << SHIFT) + term
        running[j] = value / (1 << SHIFT)
    running = running[5 << SHIFT:]
    return float(np.mean(running)), float(np.std(running))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    print("mod    Eb/N0  on time: mean, std   half a symbol off: mean, std")
    for mod in ("qpsk", "oqpsk", "bpsk"):
        for ebn0 in (3.5, 6.0, 8.0):
            on = level(mod, ebn0, 0.0, args.symbols, args.seed)
            off = level(mod, ebn0, ch.SPS / 2, args.symbols, args.seed)
            print("%-6s %5.1f  %7.0f %5.0f          %7.0f %5.0f" % (mod, ebn0, on[0], on[1], off[0], off[1]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
