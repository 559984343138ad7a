#!/usr/bin/env python3
"""Floating-point study of the signal-presence measure of cvt_tim.

The measure is the running mean of the matched filter's magnitude estimate
max(|I|, |Q|) + 0.3125 min(|I|, |Q|), over 64 input samples for QPSK and OQPSK
and 128 for BPSK, with a signal found above the upper threshold and lost below
the lower one, as the chain model's presence() has it. The script reports the mean and its spread for noise alone and
for each modulation, the share of time the rule reads the wrong way, and how
many symbols it takes to see the end of a signal. The front end's AGC is
modelled as in the unit tests' stimulus, a static gain for the signal and one
for the noise that follows it.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "cfc"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402
import sync_channel as ch  # noqa: E402

MODULATIONS = {"qpsk": cvt_model.QPSK, "oqpsk": cvt_model.OQPSK, "bpsk": cvt_model.BPSK}


def running_mean(magnitude, shift, start):
    level = np.zeros(len(magnitude))
    value = start
    for n, m in enumerate(magnitude):
        value += (m - value) / 2 ** shift
        level[n] = value
    return level


def full_scale(wave):
    return (np.asarray(wave["i"], float) + 1j * np.asarray(wave["q"], float)) / 32768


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

    noise = full_scale(noise_alone(args.symbols * ch.SPS, args.seed))
    print("%-12s %6s %7s %8s %8s %8s %8s %8s %12s" % ("input", "Eb/N0", "samples", "mean", "std", "min", "max",
                                                      "wrong %", "end, symbols"))
    # The first samples see the filter fill and the mean rise, the last ones the filter drain
    for mod in ("qpsk", "bpsk"):
        shift = cvt_chain.PRESENCE[MODULATIONS[mod]][0]
        magnitude = ch.magnitude_estimate(noise * 32768)
        level = running_mean(magnitude, shift, np.mean(magnitude[:64]))[800:-400]
        present = cvt_chain.presence(noise, MODULATIONS[mod])[800:-400]
        print("%-12s %6s %7d %8.0f %8.0f %8.0f %8.0f %8.3f %12s" % (
            "noise alone", "-", 2 ** shift, level.mean(), level.std(), level.min(), level.max(),
            100 * present.mean(), "-"))
    for mod, code in MODULATIONS.items():
        shift = cvt_chain.PRESENCE[code][0]
        for ebn0 in (3.0, 3.5, 4.0, 6.0, 10.0):
            signal = full_scale(ch.channel(mod, args.symbols, ebn0, 0.0, 0.0, 0.0, 0.0, 0.0, args.seed,
                                        quantize=False))
            magnitude = ch.magnitude_estimate(signal * 32768)
            level = running_mean(magnitude, shift, np.mean(magnitude[:64]))[800:-400]
            absent = ~cvt_chain.presence(signal, code)[800:-400]
            # End of the signal: 1,600 samples of it followed by noise alone, 20 times
            ends = []
            for k in range(20):
                start = 2000 + 3000 * k
                tail = np.concatenate([signal[start:start + 1600], noise[start:start + 2000]])
                present = cvt_chain.presence(tail, code)
                ends.append(np.argmax(~present[1600:]) / ch.SPS)
            print("%-12s %6.1f %7d %8.0f %8.0f %8.0f %8.0f %8.3f %5.0f to %3.0f" % (
                mod.upper(), ebn0, 2 ** shift, level.mean(), level.std(), level.min(), level.max(),
                100 * absent.mean(), min(ends), max(ends)))

if __name__ == "__main__":
    main()
