#!/usr/bin/env python3
"""Offset that DC removal leaves on the symbols of a frame repeated in every slot, and its cost at 10 dB.

A frame sent in every slot has a spectral line at the carrier offset whose size is the mean of the
frame's symbols. DC removal (y = x - d, d <- d + y / 4096 at F = 1) cannot tell that line from a
converter offset, so it takes out part of it and the symbols are left offset by the rest. We send the
model's ideal waveform of the repeated frame, without noise, at a carrier offset, remove DC as the front
end does, take the matched filter at the symbol instants and derotate by the known carrier. The offset
per rail is the difference to the same stream without DC removal, in units of the symbol amplitude. The
hard-decision frame failure then follows from a Gaussian rail at the given Eb/N0, for each frame from its
own offsets.
"""

import argparse
import os
import sys

import numpy as np
from scipy.stats import norm

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import cvt_fer  # noqa: E402
import cvt_model  # noqa: E402

DC_SHIFT = 12
MF_DELAY = 16
# Data headers at payload symbols 3, 17, 31 and 74 and idle headers at 45 and 60, all upright
COPIES_WORDS = "a912e1c5,070375ec,08e175ea,c68794b3,182d7da4,000041ae"


def words_info(text):
    words = [int(word, 16) for word in text.split(",")]
    return np.array([(words[i // 32] >> (i % 32)) & 1 for i in range(cvt_model.INFO_BITS)], dtype=np.uint8)


def remove_dc(samples):
    estimate = 0j
    out = np.empty_like(samples)
    for n, value in enumerate(samples):
        out[n] = value - estimate
        estimate += out[n] / (1 << DC_SHIFT)
    return out


def symbol_offsets(info, offset, frames):
    """Offset per frame and rail, (frames, 2), and the frame's symbols."""
    symbols = cvt_model.frame_symbols(info, cvt_model.QPSK)
    length = len(symbols)
    stream = np.tile(symbols, frames)
    samples, reference = cvt_model.shape_symbols(stream, cvt_model.QPSK, 0)
    carrier = np.exp(2j * np.pi * offset / cvt_model.SAMPLES_PER_SYMBOL * np.arange(len(samples)))
    instants = reference + MF_DELAY + cvt_model.SAMPLES_PER_SYMBOL * np.arange(len(stream))
    taps = cvt_model.rrc_taps()

    def received(x):
        return np.convolve(x / carrier, taps)[instants]

    plain = received(samples * carrier)
    removed = received(remove_dc(samples * carrier))
    amplitude = np.mean(plain * np.conj(stream)) / 2
    difference = ((removed - plain) / amplitude).reshape(frames, length)
    return np.stack([difference.real.mean(axis=1), difference.imag.mean(axis=1)], axis=1), symbols


def frame_failure(symbols, offsets, ebn0_db):
    """Probability that a payload's hard decisions hold an error, one value per frame."""
    margin = np.sqrt(2 * 10 ** (ebn0_db / 10) * cvt_fer.CODE_RATE)
    payload = symbols[cvt_model.HEADER_SYMBOLS:]
    rails = np.stack([payload.real, payload.imag])
    failures = []
    for offset in offsets:
        error = norm.sf(margin * (1 + rails * offset[:, None]))
        failures.append(1 - np.prod(1 - error))
    return np.array(failures)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--words", default=COPIES_WORDS, help="six payload words, lowest first")
    parser.add_argument("--offsets", default="0,0.000147,0.0005,0.001,0.002,0.005",
                        help="carrier offsets as fractions of the symbol rate")
    parser.add_argument("--ebn0", type=float, default=10.0)
    parser.add_argument("--frames", type=int, default=24)
    parser.add_argument("--random", type=int, default=0, help="also this many random payloads at each offset")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    info = words_info(args.words)
    symbols = cvt_model.frame_symbols(info, cvt_model.QPSK)
    clean = frame_failure(symbols, np.zeros((1, 2)), args.ebn0)[0]
    print(f"payload {args.words}: frame mean {symbols.real.mean():+.3f} I {symbols.imag.mean():+.3f} Q "
          f"of the symbol amplitude, hard-decision frame failure {clean:.3f} without an offset at {args.ebn0} dB")
    print("offset    offset after 12 slots   last slot        failure in slots 4 to 15")
    for offset in [float(value) for value in args.offsets.split(",")]:
        offsets, _ = symbol_offsets(info, offset, args.frames)
        failure = frame_failure(symbols, offsets, args.ebn0)
        print(f"{offset:8.6f}  {offsets[11, 0]:+.3f} {offsets[11, 1]:+.3f}           "
              f"{offsets[-1, 0]:+.3f} {offsets[-1, 1]:+.3f}    {failure[4:16].mean():.3f}")

    if args.random:
        rng = np.random.default_rng(args.seed)
        payloads = [rng.integers(0, 2, cvt_model.INFO_BITS).astype(np.uint8) for _ in range(args.random)]
        print(f"{args.random} random payloads: share whose failure in slots 4 to 15 exceeds 0.1, 0.2 and 0.4")
        for offset in [float(value) for value in args.offsets.split(",")]:
            means = []
            for payload in payloads:
                offsets, frame = symbol_offsets(payload, offset, 16)
                means.append(frame_failure(frame, offsets, args.ebn0)[4:16].mean())
            means = np.array(means)
            print(f"{offset:8.6f}  {np.mean(means > 0.1):.3f} {np.mean(means > 0.2):.3f} {np.mean(means > 0.4):.3f}")


if __name__ == "__main__":
    main()
