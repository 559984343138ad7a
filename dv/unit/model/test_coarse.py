#!/usr/bin/env python3
"""Coarse frequency loop of the model through the AGC and matched filter: line test, acquisition, return."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from selftest import SelfTest  # noqa: E402

import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402

selftest = SelfTest("model_coarse")
check = selftest.check


rng = np.random.default_rng(int(sys.argv[1]) if len(sys.argv) > 1 else 7)
BLOCK = cvt_chain.LUISE_BLOCK


def front_end(samples):
    """Converter samples through the AGC and the front end's matched filter, full-scale units."""
    return cvt_chain.design_matched_filter(cvt_chain.agc(samples * 0.25 / 0.5))


def signal(offsets, ebn0_db, mod=cvt_model.QPSK):
    """Random frames with the carrier offset of each block (cycles per symbol), phase continuous."""
    count = len(offsets) * BLOCK
    symbols = []
    while len(symbols) * 4 < count + 400:
        symbols.extend(cvt_model.frame_symbols(rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8), mod))
    samples, _ = cvt_model.shape_symbols(np.array(symbols), mod, 0)
    samples = samples[:count]
    frequency = np.repeat(np.asarray(offsets) / 4, BLOCK)
    samples = samples * np.exp(2j * np.pi * (np.cumsum(frequency) + rng.uniform()))
    return cvt_chain.add_awgn(samples, ebn0_db, 0, rng)


# Noise alone: the line test keeps W near zero
noise = cvt_chain.add_awgn(np.zeros(40 * BLOCK, dtype=complex), 6.0, 0, rng)
coarse = cvt_chain.CoarseFrequency(cvt_model.QPSK)
coarse.run(front_end(noise))
# The study in the synchronization design passes 0.2% of QPSK noise blocks, so three passes in 40 are
# already unlikely (about 1e-5), and each passed block moves W by at most half the estimator's range
passed = 40 - coarse.rejected
check(passed <= 2 and abs(coarse.word * 4) <= passed * 0.5 * cvt_chain.luise_range(cvt_chain.LAGS) + 1e-12,
      f"noise alone: {coarse.rejected} of 40 blocks rejected, W {100 * coarse.word * 4:+.3f}% of the symbol rate")

# A signal at +1%: acquisition from the first applied block, W within 0.2% after 12 blocks
coarse = cvt_chain.CoarseFrequency(cvt_model.QPSK)
coarse.run(front_end(signal([0.01] * 14, 6.0)))
check(len(coarse.acquire_starts) == 1 and coarse.acquire_starts[0] <= 3 * BLOCK,
      f"one acquisition, started at sample {coarse.acquire_starts}")
check(abs(coarse.words[-1] * 4 - 0.01) < 0.002, f"W {100 * coarse.words[-1] * 4:.3f}% for a 1% offset")

# A step from +1% to -0.5% is tracked at the limited rate, noticed after six limited blocks, and acquired
# again. A step of 2% would leave a residual near the edge of the estimator's range, where blocks alias.
coarse = cvt_chain.CoarseFrequency(cvt_model.QPSK)
coarse.run(front_end(signal([0.01] * 16 + [-0.005] * 20, 6.0)))
check(len(coarse.acquire_starts) == 2 and 21 * BLOCK < coarse.acquire_starts[1] < 28 * BLOCK,
      f"return to acquisition six to twelve blocks after the step: starts at {coarse.acquire_starts}")
check(abs(coarse.words[-1] * 4 + 0.005) < 0.002, f"W {100 * coarse.words[-1] * 4:.3f}% after the step to -0.5%")

# A restart clears W and starts a new acquisition at once
coarse = cvt_chain.CoarseFrequency(cvt_model.QPSK)
coarse.run(front_end(signal([0.01] * 16, 6.0)), restarts=[10 * BLOCK + 100])
check(len(coarse.acquire_starts) == 2 and coarse.acquire_starts[1] == 11 * BLOCK + 100 + coarse.update_delay,
      f"restart at {10 * BLOCK + 100}: acquisitions start at {coarse.acquire_starts}")

selftest.finish()
