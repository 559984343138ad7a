#!/usr/bin/env python3
"""Self-test of the bit-exact and floating-point decoder models."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from selftest import SelfTest  # noqa: E402

import cvt_decoder  # noqa: E402
import cvt_fer  # noqa: E402
import cvt_model  # noqa: E402
import reference_decoder  # noqa: E402

selftest = SelfTest("model_decoder", quiet=True)
check = selftest.check


seed = int(sys.argv[1]) if len(sys.argv) > 1 else 7
rng = np.random.default_rng(seed)

# Row-by-row reference against the batched model, noisy frames, several K
payloads = rng.integers(0, 2, (24, 175), dtype=np.uint8)
codes = cvt_fer.quantize_llr(cvt_fer.channel_llr(payloads, 3.0, rng))
codes[0, :40] = 63
codes[1, :40] = -63
codes = np.concatenate([codes, np.full((24, 1), 5)], axis=1)
mismatches = 0
differ_by_k = 0
for k in (0, 1, 2, 3, 6):
    for et in (True, False):
        bits, iterations, ok = cvt_decoder.decode_batch(codes, 8, et, k)
        for f in range(len(codes)):
            expected = reference_decoder.decode(codes[f], 8, et, k)
            got = (list(bits[f]), int(iterations[f]), bool(ok[f]))
            mismatches += int(got != (list(expected[0]), expected[1], expected[2]))
        if k:
            base = cvt_decoder.decode_batch(codes, 8, et, 0)[0]
            differ_by_k += int((bits != base).any())
check(mismatches == 0, f"{mismatches} frames differ between the batched and the row-by-row decoder")
single = cvt_decoder.decode(codes[3], 8, True, 2)
batched = cvt_decoder.decode_batch(codes[3:4], 8, True, 2)
check(np.array_equal(single[0], batched[0][0]) and single[1] == batched[1][0], "decode equals decode_batch")

# Decoder states after the load and every iteration against the row-by-row reference,
# on noisy, saturated and all-erased frames
saturated = np.where(cvt_model.encode_generator_batch(payloads[:6])[:, :255] == 1, -63, 63)
for f in range(6):
    flips = rng.integers(0, 255, 3 * f)
    saturated[f, flips] = -saturated[f, flips]
saturated = np.concatenate([saturated, np.full((6, 1), 63)], axis=1)
frames = np.concatenate([codes[:8, :256], saturated, np.zeros((2, 256), dtype=np.int64)])
state_mismatches = 0
states_compared = 0
saturated_seen = 0
for k in (2, 6):
    for et in (True, False):
        _, iterations, _, traces = cvt_decoder.decode_batch(frames, 6, et, k, trace=True)
        for f in range(len(frames)):
            expected = []
            reference_decoder.decode(frames[f], 6, et, k, expected)
            state_mismatches += int(len(traces[f]) != len(expected) or len(expected) != iterations[f] + 1)
            for state, (posterior, m1s, m2s, idx, sgn) in zip(traces[f], expected):
                states_compared += 1
                saturated_seen += int(np.count_nonzero(np.abs(state.posterior) == 255))
                same = (list(state.posterior) == posterior and list(state.min1) == m1s
                        and list(state.min2) == m2s and list(state.index) == idx
                        and state.signs.astype(int).tolist() == sgn)
                state_mismatches += int(not same)
check(state_mismatches == 0, f"{state_mismatches} decoder states differ from the row-by-row decoder")
check(states_compared > 100 and saturated_seen > 0, "decoder states compared, some at saturation")
_, _, _, traces = cvt_decoder.decode_batch(frames[-1:], 3, False, 6, trace=True)
check(all(not state.posterior.any() and not state.min1.any() and not state.signs.any() for state in traces[0]),
      "an erased frame keeps every posterior and message at zero")

# Decoder design document's example: a = (5, 3, 3, 9, ...) gives m1s = m2s = 2 with idx = 1
example = np.full(256, 40)
row0 = cvt_decoder.ROW_COLUMNS[0]
example[row0[:4]] = [5, 3, -3, 9]
bits, iterations, ok = cvt_decoder.decode(example, 1, False, 0)
expected = reference_decoder.decode(example, 1, False, 0)
check(list(bits) == expected[0], "design example frame")

# Clean codewords
coded = cvt_model.encode_generator_batch(payloads)
clean = np.where(coded == 1, -20, 20)
bits, iterations, ok = cvt_decoder.decode_batch(clean, 16, True, 2)
check((iterations == 0).all() and ok.all() and np.array_equal(bits, payloads), "clean frames stop at 0 iterations")
bits, iterations, ok = cvt_decoder.decode_batch(clean, 5, False, 2)
check((iterations == 5).all() and ok.all() and np.array_equal(bits, payloads), "without ET every iteration runs")

# Index 255 is ignored
modified = clean.copy()
modified[:, 255] = -63
check(np.array_equal(cvt_decoder.decode_batch(modified, 4, True, 2)[0], bits), "LLR 255 is ignored")

# Random errors at high SNR
errors = 0
fixed = 0
for trial in range(40):
    word = clean[trial % len(clean)].copy()
    positions = rng.choice(255, size=4, replace=False)
    word[positions] = -word[positions] // 2
    decoded, its, syn_ok = cvt_decoder.decode(word, 16, True, 2)
    errors += 1
    fixed += int(syn_ok and np.array_equal(decoded, payloads[trial % len(clean)]) and its >= 1)
check(fixed == errors, f"four strong errors corrected in {fixed} of {errors} frames")

# A frame that cannot converge reports MAX_ITER and a failed syndrome
noise = rng.integers(-63, 64, (4, 256))
_, iterations, ok = cvt_decoder.decode_batch(noise, 3, True, 2)
check((iterations == 3).all() and not ok.any(), "pure noise runs MAX_ITER and fails the syndrome")

# Saturation bounds
bits, iterations, ok = cvt_decoder.decode_batch(np.full((1, 256), 63), 2, False, 0)
check(ok.all() and not bits.any(), "all-zero word at full confidence")
try:
    cvt_decoder.decode(np.full(256, 64), 2, True, 0)
    check(False, "code 64 must be refused")
except ValueError:
    check(True, "")

# Floating-point min-sum and sum-product on clean frames
for algorithm in ("minsum", "bp"):
    bits, iterations, ok = cvt_decoder.decode_float_batch(np.where(coded == 1, -4.0, 4.0), 4, True, algorithm)
    check(ok.all() and (iterations == 0).all() and np.array_equal(bits, payloads), f"{algorithm} on clean frames")

# FER at two operating points
low = cvt_fer.fer_point(2.5, 300, 16, 2, rng)
high = cvt_fer.fer_point(4.5, 600, 16, 2, rng)
print("FER at 2.5 dB:", {name: value["fer"] for name, value in low.items()})
print("FER at 4.5 dB:", {name: value["fer"] for name, value in high.items()})
for name in ("fixed", "minsum", "bp"):
    check(low[name]["fer"] > 0.05, f"{name} FER at 2.5 dB must show errors, got {low[name]['fer']}")
    check(high[name]["fer"] < 0.02, f"{name} FER at 4.5 dB must be below 2%, got {high[name]['fer']}")
check(high["fixed"]["mean_iterations"] < 3, "mean iterations at 4.5 dB")
check(low["fixed"]["fer"] >= low["bp"]["fer"] - 0.05, "fixed point not better than sum-product")

selftest.finish(f", K variants differing {differ_by_k}")
