#!/usr/bin/env python3
"""Timestamp targets of the requirements predicted by the floating-point loops with the default gains."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from selftest import SelfTest  # noqa: E402

import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402

selftest = SelfTest("model_chain_targets")
check = selftest.check


rng = np.random.default_rng(int(sys.argv[1]) if len(sys.argv) > 1 else 7)

# Timestamp targets at 8 dB, -180 ppm, random delay
for mod, name in ((cvt_model.QPSK, "QPSK"), (cvt_model.OQPSK, "OQPSK")):
    errors = []
    for run in range(4):
        result = cvt_chain.link(20, mod, 8.0, rng, delay=rng.uniform(20, 200), ppm=-180.0)
        error = (result["stamps"] - result["truth"])[8:] / 4
        errors.extend(error[~np.isnan(error)])
    errors = np.array(errors)
    bias = errors.mean()
    rms = np.sqrt(np.mean(errors ** 2))
    bound = 1.96 * errors.std() / np.sqrt(len(errors))
    check(len(errors) >= 30, f"{name}: {len(errors)} timestamps")
    check(abs(bias) <= 0.01, f"{name}: timestamp bias {bias:+.4f} +- {bound:.4f} symbols, target at most 0.01")
    check(rms <= 0.03, f"{name}: timestamp RMS {rms:.4f} symbols, target at most 0.03")

selftest.finish()
