#!/usr/bin/env python3
"""Frame error rate of the floating-point receive chain with its own loops and frame synchronization,
counted as the FER run counts it: from the first good frame of each link, a frame not delivered being an error.
The model runs its earlier loops (loops "tracking"), on which the verification plan's figures were measured.
dv/sim/loss_budget.py runs the specified loops."""

import argparse
import concurrent.futures
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import cvt_chain  # noqa: E402
import cvt_fer  # noqa: E402

MODES = {"BPSK": 0, "QPSK": 1, "OQPSK": 2}


def one_link(job):
    ebn0, frames, mod, k, rule, seed = job
    rng = np.random.default_rng(seed)
    result = cvt_chain.link(frames, MODES[mod], ebn0, rng, delay=rng.uniform(1148, 1328), decode_k=k, sync="search",
                            restart_rule=rule, loops="tracking")
    first = cvt_chain.first_good_delivered(result)
    if first < 0:
        return frames, frames, result["losses"]
    counted = frames - (first - 1)
    good = int(result["decoded"][first - 1:].sum())
    return counted - good, counted, result["losses"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ebn0", default="3.75,4.0,4.25,4.5")
    parser.add_argument("--links", type=int, default=4)
    parser.add_argument("--frames", type=int, default=100, help="frames per link")
    parser.add_argument("--mod", default="OQPSK")
    parser.add_argument("--k", type=int, default=2)
    parser.add_argument("--restart-rule", default="search", choices=("every", "search", "never"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    points = cvt_fer.parse_range(args.ebn0)
    jobs = [(ebn0, args.frames, args.mod, args.k, args.restart_rule, args.seed * 1000 + i * 100 + j)
            for i, ebn0 in enumerate(points) for j in range(args.links)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(one_link, jobs))
    print(f"model chain FER: {args.mod}, {args.links} links of {args.frames} frames from reset per point, signal "
          f"1148 to 1328 samples after reset, restarts on {args.restart_rule} signal step, K {args.k}")
    print(f"{'Eb/N0':>6} {'frames':>7} {'errors':>7} {'FER':>9} {'95% interval':>19} {'losses':>6}")
    for i, ebn0 in enumerate(points):
        rows = results[i * args.links:(i + 1) * args.links]
        errors, frames, losses = (sum(r[c] for r in rows) for c in range(3))
        low, high = cvt_fer.fer_bound(errors, frames)
        print(f"{ebn0:6.2f} {frames:7d} {errors:7d} {errors / frames:9.4g} [{low:8.2e},{high:8.2e}] {losses:6d}",
              flush=True)


if __name__ == "__main__":
    main()
