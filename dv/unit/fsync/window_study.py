#!/usr/bin/env python3
"""Floating-point study of the BPSK header window that stands in for presence in lock.

The EVM sum of cvt_fsync over 13 symbols, in the RTL's units ((|I| - 16170) / 16
and |Q| / 16, squared), is taken at every symbol of noise alone and of a BPSK
signal, with the matched filter and AGC of the presence study. The script gives
the share of windows on the wrong side of each bound, and how many symbols the
BPSK presence measure takes to rise after a signal returns from silence.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tim"))
sys.path.insert(0, os.path.join(HERE, "..", "cfc"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402
import presence_study  # noqa: E402
import sync_channel as ch  # noqa: E402

AMPLITUDE_BPSK = 16170
HEADER_SYMBOLS = 13
BOUNDS = (5.0e6, 5.5e6, 6.0e6)


def window_sums(symbols):
    deviation_i = (np.abs(symbols.real) - AMPLITUDE_BPSK) / 16
    deviation_q = np.abs(symbols.imag) / 16
    error = deviation_i ** 2 + deviation_q ** 2
    return np.convolve(error, np.ones(HEADER_SYMBOLS))[HEADER_SYMBOLS - 1:len(error)]


def bpsk_signal(symbols, ebn0, seed):
    wave = presence_study.full_scale(ch.channel("bpsk", symbols, ebn0, 0.0, 0.0, 0.0, 0.0, 0.0, seed,
                                                quantize=False)) * 32768
    # Strobes at the phase of the largest mean |I|
    phase = int(np.argmax([np.mean(np.abs(wave[1000 + k:-1000:ch.SPS].real)) for k in range(ch.SPS)]))
    return wave, wave[1000 + phase:-1000:ch.SPS]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=100000)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()

    noise = presence_study.full_scale(presence_study.noise_alone(args.symbols * ch.SPS, args.seed))
    sums = window_sums(noise[200::ch.SPS] * 32768)[100:]
    print("%-12s %6s %s" % ("input", "Eb/N0", "  ".join("%10s" % ("%.1fe6" % (b / 1e6)) for b in BOUNDS)))
    print("%-12s %6s %s   (%% of windows below)" % ("noise alone", "-",
                                                      "  ".join("%10.4f" % (100 * np.mean(sums < b)) for b in BOUNDS)))
    for ebn0 in (3.0, 4.0, 6.0, 8.0, 10.0):
        wave, strobes = bpsk_signal(args.symbols, ebn0, args.seed + 1)
        sums = window_sums(strobes)
        # Presence after silence: 300 symbols of noise alone, then the signal, 100 times
        rise = []
        for k in range(100):
            start = 2000 + 3000 * k
            tail = np.concatenate([noise[start:start + 1200], wave[start + 1200:start + 1200 + 800] / 32768])
            present = cvt_chain.presence(tail, cvt_model.BPSK)
            rise.append(np.argmax(present[1200:]) / ch.SPS)
        print("%-12s %6.1f %s   (%% of windows at or above), presence rises after %.0f to %.0f symbols, median %.0f" % (
            "BPSK", ebn0, "  ".join("%10.4f" % (100 * np.mean(sums >= b)) for b in BOUNDS),
            min(rise), max(rise), np.median(rise)))


if __name__ == "__main__":
    main()
