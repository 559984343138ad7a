#!/usr/bin/env python3
"""Residual carrier phase of the phase-locked loop against the injected channel."""

import argparse
import json
import os
import sys

import numpy as np


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="folder with params.json and phase.txt")
    parser.add_argument("--skip", type=int, default=4000, help="samples left to settle")
    parser.add_argument("--rms", type=float, required=True, help="bound on the RMS error, degrees")
    parser.add_argument("--bias", type=float, required=True, help="bound on the mean error, degrees")
    args = parser.parse_args()

    with open(os.path.join(args.run, "params.json")) as f:
        params = json.load(f)
    path = os.path.join(args.run, "phase.txt")
    data = np.loadtxt(path, dtype=np.int64, ndmin=2) if os.path.exists(path) else np.zeros((0, 2))
    if len(data) < params["samples"] or len(data) <= args.skip + 1000:
        print("check_ffc: %d phase records for %d samples" % (len(data), params["samples"]))
        return 1

    factor = 1 << params["log2f"]
    tag = data[:, 0].astype(float) / factor
    nco = data[:, 1].astype(float) / 2.0 ** 32
    t = tag * (1 + params["ppm"] * 1e-6) / 4
    truth = 2 * np.pi * (params["foff"] * t + 0.5 * params["ramp"] * t ** 2) + np.deg2rad(params["phase"])
    if params.get("slip_symbol") is not None:
        truth = truth + np.deg2rad(params["slip_deg"]) * (t >= params["slip_symbol"])
    order = 2 if params["mod"] == "bpsk" else 4
    error = np.unwrap(order * (truth - 2 * np.pi * nco)) / order
    error = error[args.skip:]
    error -= 2 * np.pi / order * np.round(np.median(error) / (2 * np.pi / order))
    error = np.rad2deg(error)
    mean = float(np.mean(error))
    rms = float(np.sqrt(np.mean((error - mean) ** 2)))
    span = float(np.max(error) - np.min(error))
    slip = span > 360.0 / order / 2
    print("check_ffc: %s phase %.1f foff %.4f ramp %.2e: mean %.2f deg, rms %.2f deg, span %.1f deg"
          % (params["mod"], params["phase"], params["foff"], params["ramp"], mean, rms, span))
    failed = False
    if abs(mean) > args.bias:
        print("check_ffc: mean error above %.2f deg" % args.bias)
        failed = True
    if rms > args.rms:
        print("check_ffc: rms error above %.2f deg" % args.rms)
        failed = True
    if slip:
        print("check_ffc: cycle slip (span %.1f deg)" % span)
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
