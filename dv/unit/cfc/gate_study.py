#!/usr/bin/env python3
"""Floating-point study of the carrier line test of the coarse estimator and of the AGC's step detector."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import cvt_chain as chain  # noqa: E402
import cvt_model as model  # noqa: E402

BLOCK = chain.LUISE_BLOCK
LAGS = chain.LAGS
SPS = chain.SAMPLES_PER_SYMBOL
# Line thresholds of cvt_cfc in units of the block sum (see the synchronization design)
THRESHOLD = {4: 6144, 2: 65536}
# Scale of the hardware block sum: z and S are Q3.13 taken >>> 4, products >>> 3
SUM_SCALE = 2.0 ** 15


def converter_stream(mod, ebn0_db, offset, samples, rng, signal=True, level=0.25):
    """AGC output at four samples per symbol for random frames with a carrier offset (cycles per symbol)."""
    symbols = []
    while len(symbols) * SPS < samples + 400:
        symbols.extend(model.frame_symbols(rng.integers(0, 2, model.INFO_BITS, dtype=np.uint8), mod))
    x, _ = model.shape_symbols(np.array(symbols), mod, 0)
    x = chain.fractional_resample(x, np.arange(len(x)) - rng.uniform(0, SPS))
    x = chain.frequency_offset(x, offset / SPS, phase=rng.uniform(0, 2 * np.pi))
    if not signal:
        x = np.zeros_like(x)
    x = chain.add_awgn(x, ebn0_db, 0, rng, energy=1.0)
    return chain.agc(x * level / np.sqrt(1.0 / SPS))


def block_sums(y, power):
    """Magnitude estimate max + 0.3125 min of the rails of each block's lag correlation."""
    z = y ** 4 if power == 4 else y ** 2 / 2
    values = []
    for b in range(1, len(z) // BLOCK):
        block = z[b * BLOCK:(b + 1) * BLOCK]
        lagged = sum(z[b * BLOCK - SPS * m:(b + 1) * BLOCK - SPS * m] for m in range(1, LAGS + 1))
        r = np.sum(block * np.conj(lagged)) * SUM_SCALE
        a, c = abs(r.real), abs(r.imag)
        values.append(max(a, c) + 0.3125 * min(a, c))
    return np.array(values)


def line_study(blocks, rng):
    print("carrier line test: fraction of blocks that pass")
    for mod, name in ((model.QPSK, "QPSK"), (model.OQPSK, "OQPSK"), (model.BPSK, "BPSK")):
        power = chain.power_of(mod)
        threshold = THRESHOLD[power]
        noise = block_sums(chain.design_matched_filter(converter_stream(mod, 6, 0, BLOCK * (blocks + 1), rng,
                                                                         signal=False)), power)
        print("  %-5s noise alone      %.4f (largest %.0f, threshold %d)" %
              (name, np.mean(noise >= threshold), noise.max(), threshold))
        for ebn0 in (3.5, 6.0):
            for offset in (0.0, 0.01):
                sums = block_sums(chain.design_matched_filter(
                    converter_stream(mod, ebn0, offset, BLOCK * (blocks // 4 + 1), rng)), power)
                print("  %-5s %.1f dB, %.0f %%     %.4f" % (name, ebn0, 100 * offset, np.mean(sums >= threshold)))


def step_study(samples, rng):
    print("signal steps of the AGC on a steady OQPSK signal, per million samples")
    for ebn0 in (3.5, 6.0, 10.0):
        regulated = converter_stream(model.OQPSK, ebn0, 0.0, samples, rng)
        for high in (0.625, 1.0):
            steps = chain.signal_steps(regulated, high=high)
            print("  %.1f dB, high threshold %.3f: %.1f" % (ebn0, high, len(steps) * 1e6 / len(regulated)))
    print("steps up found within 100 samples (of 20 each)")
    for step_db in (6.0, 10.0, 20.0):
        for high in (0.625, 1.0):
            found = 0
            for _ in range(20):
                x = converter_stream(model.OQPSK, 6.0, 0.0, 4000, rng, level=0.02)
                x = chain.power_step(x, 2000, step_db)
                regulated = chain.agc(x / np.mean(np.abs(x[:2000])) * 0.4)
                steps = chain.signal_steps(regulated, high=high)
                found += any(2000 <= s < 2100 for s in steps)
            print("  %.0f dB, high threshold %.3f: %d" % (step_db, high, found))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", type=int, default=1000, help="noise-alone blocks per modulation")
    parser.add_argument("--samples", type=int, default=400000, help="samples per steady-signal run")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    line_study(args.blocks, rng)
    step_study(args.samples, rng)


if __name__ == "__main__":
    main()
