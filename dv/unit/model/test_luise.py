#!/usr/bin/env python3
"""Coarse frequency estimator at +-1% of the symbol rate and 6 dB, with its error bound."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from selftest import SelfTest  # noqa: E402

import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402

parser = argparse.ArgumentParser()
parser.add_argument("seed", type=int, nargs="?", default=7)
parser.add_argument("--lags", type=int, default=cvt_chain.LAGS)
parser.add_argument("--blocks", type=int, default=160)
args = parser.parse_args()

# Limits per 512-sample block, in fractions of the symbol rate
BIAS_LIMIT = 0.001
SPREAD_LIMIT = {cvt_model.QPSK: 0.0035, cvt_model.OQPSK: 0.0055}

selftest = SelfTest("model_luise")
check = selftest.check


def estimates(offset, ebn0, mod, lags, lag_step, rng):
    values = []
    while len(values) < args.blocks:
        values.extend(cvt_chain.luise_trial(offset, ebn0, lags, rng, mod, blocks=8, lag_step=lag_step,
                                              weights="spanning"))
    return np.array(values[:args.blocks])


rng = np.random.default_rng(args.seed)
lags = args.lags
check(cvt_chain.luise_range(lags) > 0.015, f"range {cvt_chain.luise_range(lags):.4f} of {lags} lags covers 1% with margin")

# Noise-free gain of the estimate
for offset in (-0.01, 0.01):
    value = estimates(offset, 80.0, cvt_model.QPSK, lags, 4, rng)[:32].mean()
    check(abs(value / offset - 1) < 0.05, f"noise-free estimate of {offset:+.2%} reads {value:+.4%}")

# Bias and spread at 6 dB
for mod, name in ((cvt_model.QPSK, "QPSK"), (cvt_model.OQPSK, "OQPSK")):
    for offset in (-0.01, 0.01):
        error = estimates(offset, 6.0, mod, lags, 4, rng) - offset
        bound = 1.96 * error.std(ddof=1) / np.sqrt(len(error))
        bias = error.mean()
        check(abs(bias) - bound < BIAS_LIMIT,
              f"{name} {offset:+.0%}: bias {bias:+.4%} +- {bound:.4%} within {BIAS_LIMIT:.2%}")
        check(error.std(ddof=1) < SPREAD_LIMIT[mod],
              f"{name} {offset:+.0%}: spread {error.std(ddof=1):.4%} below {SPREAD_LIMIT[mod]:.2%}")

# The sample-spaced lags of the original estimator are biased towards zero
error = estimates(0.01, 6.0, cvt_model.QPSK, 3, 1, rng) - 0.01
check(error.mean() < -0.002, f"1, 2 and 3-sample lags read {error.mean():+.4%} low at +1%")

selftest.finish(f", M = {lags}")
