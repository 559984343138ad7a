#!/usr/bin/env python3
"""Symbol decisions and interpolant times of the timing loop against the injected channel."""

import argparse
import json
import os
import sys

import numpy as np

# Receive rail from transmit rail under a carrier rotation of r quarter turns:
# (rail, sign) for the in-phase and the quadrature output
ROTATION = {
    0: (("i", 1), ("q", 1)),
    1: (("q", -1), ("i", 1)),
    2: (("i", -1), ("q", -1)),
    3: (("q", 1), ("i", -1)),
}


def rail_errors(values, times, source, sign, params):
    """Decision mismatches and timing errors (symbols) of one output rail."""
    factor = 1 << params["log2f"]
    offset = 2.0 if (source == "q" and params["mod"] == "oqpsk") else 0.0
    u = times / factor * (1 + params["ppm"] * 1e-6) - params["delay"] - offset
    k = np.round(u / 4).astype(int)
    timing = u / 4 - k
    symbols = np.array(params["sym_" + source])
    inside = (k >= 0) & (k < len(symbols))
    expected = sign * symbols[np.clip(k, 0, len(symbols) - 1)]
    wrong = (np.sign(values) != expected) & inside
    return wrong, timing, inside


def best_rotation(data, params, chosen=None):
    """Carrier rotation with the fewest rail decision errors over the chosen symbols.

    Returns the error count of both rails, the rotation in quarter turns, the
    timing error (symbols) of the output rail that carries the transmitted
    in-phase symbols and the symbols whose in-phase output lies inside the
    stimulus.
    """
    if chosen is None:
        chosen = np.ones(len(data), dtype=bool)
    time_i = data[:, 2] + data[:, 3] / 65536.0
    time_q = data[:, 4] + data[:, 5] / 65536.0
    rotations = (0, 2) if params["mod"] == "bpsk" else (0, 1, 2, 3)
    best = None
    for r in rotations:
        (src_i, sign_i), (src_q, sign_q) = ROTATION[r]
        wrong, timing, inside = rail_errors(data[:, 0], time_i, src_i, sign_i, params)
        count = int(np.sum(wrong & chosen))
        if params["mod"] != "bpsk":
            wrong_q, timing_q, _ = rail_errors(data[:, 1], time_q, src_q, sign_q, params)
            count += int(np.sum(wrong_q & chosen))
            if src_i != "i":
                timing = timing_q
        if best is None or count < best[0]:
            best = (count, r, timing, inside)
    return best


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="folder with params.json and symbols.txt")
    parser.add_argument("--skip", type=int, default=1000, help="symbols left to settle")
    parser.add_argument("--errors", type=int, default=0, help="decision errors allowed")
    parser.add_argument("--bias", type=float, required=True, help="bound on the mean time error, % of a symbol")
    parser.add_argument("--rms", type=float, required=True, help="bound on the RMS time error, % of a symbol")
    args = parser.parse_args()

    with open(os.path.join(args.run, "params.json")) as f:
        params = json.load(f)
    path = os.path.join(args.run, "symbols.txt")
    data = np.loadtxt(path, ndmin=2) if os.path.exists(path) else np.zeros((0, 6))
    if len(data) < params["samples"] // 4 - 16 or len(data) <= args.skip + 200:
        print("check_tim: %d symbols for %d samples" % (len(data), params["samples"]))
        return 1
    data = data[args.skip:]
    wrong, rotation, timing, inside = best_rotation(data, params)
    timing = 100 * timing[inside]
    bias = float(np.mean(timing))
    rms = float(np.sqrt(np.mean(timing ** 2)))
    print("check_tim: %s phase %.0f delay %.3f ppm %.0f ebn0 %.1f: %d symbols, rotation %d, "
          "%d decision errors, time bias %.3f %%, rms %.3f %% of a symbol"
          % (params["mod"], params["phase"], params["delay"], params["ppm"], params["ebn0"],
             len(data), 90 * rotation, wrong, bias, rms))
    failed = False
    if wrong > args.errors:
        print("check_tim: more than %d decision errors" % args.errors)
        failed = True
    if abs(bias) > args.bias:
        print("check_tim: time bias above %.2f %%" % args.bias)
        failed = True
    if rms > args.rms:
        print("check_tim: rms time error above %.2f %%" % args.rms)
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
