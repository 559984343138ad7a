#!/usr/bin/env python3
"""Self-test of the bit-exact demapper model against the demapper arithmetic's own statements."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from selftest import SelfTest  # noqa: E402

import cvt_demap  # noqa: E402
import cvt_model  # noqa: E402

selftest = SelfTest("model_demap", quiet=True)
check = selftest.check


rng = np.random.default_rng(int(sys.argv[1]) if len(sys.argv) > 1 else 7)

# Worked example
state = cvt_demap.Demapper()
state.amp_reg = 8192 << 8
state.var_reg = 4096 ** 2
mantissa, shift = state.scale()
check((mantissa, shift) == (2032, 20), f"worked example scale {(mantissa, shift)}")
check(state.code(8192, mantissa, shift) == 16, "worked example code 16")
state.reset()
mantissa, shift = state.scale()
check((mantissa, shift) == (1497, 20) and state.code(11180, mantissa, shift) == 16, "reset state scale and code")

# Reciprocal table
table = cvt_demap.RECIPROCAL
check(table[0] == 2032 and table[63] == 1028 and all(a >= b for a, b in zip(table, table[1:])), "table ends")
worst = 0.0
for j in range(64):
    for low_bits in range(0, 1 << 6):
        v = ((64 + j) << 6) | low_bits
        worst = max(worst, abs(table[j] / 2 ** (11 + 12) * v - 1))
check(worst < 0.008, f"reciprocal error {worst:.4f} exceeds 0.8%")

# Code against the real-valued formula 4 a16 y / v
bad = 0
for _ in range(3000):
    state.amp_reg = int(rng.integers(1 << 8, 1 << 23))
    state.var_reg = int(rng.integers(1, 1 << 30))
    y = int(rng.integers(-32768, 32768))
    mantissa, shift = state.scale()
    got = state.code(y, mantissa, shift)
    ideal = 4 * (state.amp_reg >> 8) * y / max(state.var_reg, 1)
    expected = min(63.0, max(-63.0, ideal))
    bad += int(abs(got - expected) > 0.5 + 0.0081 * abs(expected) + 1e-9)

    # Unclamped shift gives the same result
    v = max(state.var_reg, 1)
    p = v.bit_length() - 1
    product = table[((v << 6) >> p) & 63] * (state.amp_reg >> 8)
    q = max(product.bit_length() - 1, 10)
    raw = 19 + p - q
    x = y * (product >> (q - 10))
    r = x << -raw if raw < 0 else (x if raw == 0 else (x + (1 << (raw - 1))) >> raw)
    bad += int(max(-63, min(63, r)) != got)
check(bad == 0, f"{bad} codes off the real-valued LLR or changed by the shift clamp")

# Estimator tracks amplitude and variance of a steady signal
state.reset()
check((state.amp_reg, state.var_reg) == (2862080, 31248100), "reset values")
amplitude, sigma = 6000, 700
values = (amplitude * rng.choice([-1, 1], 20000) + sigma * rng.standard_normal(20000)).round().astype(int)
for y in values:
    state.update(int(y))
check(abs(state.amp_reg / 256 - amplitude) < 0.03 * amplitude, f"amplitude estimate {state.amp_reg / 256:.0f}")
deviation = np.sqrt(state.var_reg)
check(abs(deviation - sigma) < 0.15 * sigma, f"noise estimate {deviation:.0f} against {sigma}")

# Registers stay in range at full scale
state.reset()
in_range = True
for y in [32767, -32768, 0, 0, 0] * 2000 + [0] * 3000:
    state.update(y)
    in_range &= 0 <= state.amp_reg < 2 ** 23 and 0 <= state.var_reg < 2 ** 30
check(in_range, "registers leave their range")

# Frame scale is fixed at the header, de-whitening flips the LLR of w = 1
state.reset()
w = cvt_model.whitening_sequence()
i_values = np.full(128, 11180)
q_values = np.full(128, 11180)
llr, _ = cvt_demap.demap(i_values, q_values, cvt_model.QPSK, state)
check(np.array_equal(llr, np.where(w == 1, -16, 16)), "QPSK LLRs of a clean frame at the reset state")
first_scale = state.scale()
state_b = cvt_demap.Demapper()
llr_b, _ = cvt_demap.demap(i_values * 2 // 3, q_values, cvt_model.QPSK, state_b)
check(np.array_equal(np.abs(llr_b[1::2]), np.full(128, 16)), "the frame's own rails do not change its scale")
check(first_scale != cvt_demap.Demapper().scale(), "the estimator moves between frames")

# BPSK ignores the Q rail
state_c = cvt_demap.Demapper()
llr_c, _ = cvt_demap.demap(np.full(256, -11180), None, cvt_model.BPSK, state_c)
check(np.array_equal(llr_c, np.where(w == 1, 16, -16)), "BPSK LLRs")
try:
    cvt_demap.demap(np.full(255, 1), None, cvt_model.BPSK)
    check(False, "a short frame must be refused")
except ValueError:
    check(True, "")

# EVM sums
error, reference = cvt_demap.evm_sums(np.full(141, 11180), np.full(141, -11180), cvt_model.QPSK)
check((error, reference) == (0, 137391528), "EVM of an ideal QPSK frame")
error, reference = cvt_demap.evm_sums(np.full(269, -16170), np.full(269, -161), cvt_model.BPSK)
check((error, reference) == (269 * 100, 274406900), "EVM of BPSK with a Q residue")
error, _ = cvt_demap.evm_sums(np.full(141, 32767), np.full(141, -32768), cvt_model.OQPSK)
check(error == 141 * 2 * ((32767 - 11180) >> 4) ** 2, "EVM at full scale")
noisy_i = (11180 + 1118 * rng.standard_normal(141)).round().astype(int)
noisy_q = (-11180 + 1118 * rng.standard_normal(141)).round().astype(int)
error, reference = cvt_demap.evm_sums(noisy_i, noisy_q, cvt_model.QPSK)
check(abs(np.sqrt(error / reference) - 0.1) < 0.02, f"EVM of 10% noise reads {np.sqrt(error / reference):.3f}")

selftest.finish()
