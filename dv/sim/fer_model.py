#!/usr/bin/env python3
"""FER of the decoder models with ideal synchronization: bit-exact fixed point, min-sum and sum-product."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import cvt_fer  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ebn0", default="3.5:0.25:5.5")
    parser.add_argument("--frames", type=int, default=5000)
    parser.add_argument("--max-iter", type=int, default=16)
    parser.add_argument("--k", type=int, required=True, help="staleness constant of the build")
    parser.add_argument("--source", choices=("exact", "demap"), default="exact")
    parser.add_argument("--mod", choices=("BPSK", "QPSK"), default="QPSK")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    names = ("fixed", "minsum", "bp")
    curves = {name: [] for name in names}
    print(f"ideal synchronization, {args.mod}, {args.frames} frames a point, MAX_ITER {args.max_iter}, ET on, "
          f"K {args.k}, LLRs {args.source}")
    print(f"{'Eb/N0':>6} " + " ".join(f"{name + ' FER':>26} {'iter':>5}" for name in names))
    for ebn0 in cvt_fer.parse_range(args.ebn0):
        result = cvt_fer.fer_point(ebn0, args.frames, args.max_iter, args.k, rng, source=args.source,
                                   mod=0 if args.mod == "BPSK" else 1)
        cells = []
        for name in names:
            low, high = cvt_fer.fer_bound(result[name]["errors"], args.frames)
            curves[name].append((ebn0, result[name]["fer"]))
            cells.append(f"{result[name]['fer']:9.2e} [{low:7.1e},{high:7.1e}] {result[name]['mean_iterations']:5.2f}")
        print(f"{ebn0:6.2f} " + " ".join(cells), flush=True)
    for name in names:
        point = cvt_fer.crossing(curves[name])
        print(f"{name}: FER 1e-2 at " + (f"{point:.2f} dB" if point is not None else "no crossing in range"))


if __name__ == "__main__":
    main()
