#!/usr/bin/env python3
"""Coarse frequency estimates and the frequency word against the injected offset."""

import argparse
import json
import os
import sys

import numpy as np

LAGS = 10


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="folder with params.json and blocks.txt")
    parser.add_argument("--mode", choices=("estimate", "loop"), required=True,
                        help="open-loop block estimates (CFC gain 0) or the closed-loop frequency word")
    parser.add_argument("--skip", type=int, default=1, help="blocks left out at the start")
    parser.add_argument("--bias", type=float, required=True, help="bound, % of the symbol rate")
    parser.add_argument("--spread", type=float, required=True, help="bound, % of the symbol rate")
    args = parser.parse_args()

    with open(os.path.join(args.run, "params.json")) as f:
        params = json.load(f)
    path = os.path.join(args.run, "blocks.txt")
    data = np.loadtxt(path, ndmin=2) if os.path.exists(path) else np.zeros((0, 2))
    if len(data) < params["samples"] // 512 or len(data) <= args.skip + 4:
        print("check_cfc: %d block records for %d samples" % (len(data), params["samples"]))
        return 1

    power = 2 if params["mod"] == "bpsk" else 4
    if args.mode == "estimate":
        # Angle of the block sum, in cycles per symbol
        values = data[:, 0] / 65536.0 / (2 * power * (LAGS + 1)) * 4
    else:
        # Frequency word as left by each block, in cycles per symbol
        values = data[:, 1] / 2.0 ** 32 * 4
    values = values[args.skip:]
    truth = params["foff"]
    bias = 100 * float(np.mean(values) - truth)
    spread = 100 * float(np.std(values))
    print("check_cfc: %s %s offset %.3f %% at %.1f dB: %d blocks, bias %.4f %%, spread %.4f %%, worst %.3f %%"
          % (args.mode, params["mod"], 100 * truth, params["ebn0"], len(values), bias, spread,
             100 * float(np.max(np.abs(values - truth)))))
    failed = False
    if abs(bias) > args.bias:
        print("check_cfc: bias above %.3f %%" % args.bias)
        failed = True
    if spread > args.spread:
        print("check_cfc: spread above %.3f %%" % args.spread)
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
