#!/usr/bin/env python3
"""Receiver FER next to the model's decoders with ideal synchronization, and the 1e-2 crossings."""

import argparse
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))
import cvt_fer  # noqa: E402

TARGET_FER = 1e-2
TARGET_GAP_DB = 0.3


def _model_point(job):
    ebn0, frames, max_iter, k, seed = job
    decoders = ("minsum", "fixed") if k is not None else ("minsum",)
    return cvt_fer.fer_point(ebn0, frames, max_iter, k or 0, np.random.default_rng(seed), decoders=decoders)


def read_rows(path):
    """(Eb/N0, errors, frames) per point, merged over the file's lines."""
    return [row[:3] for row in read_counts(path)]


def read_counts(path):
    """(Eb/N0, errors, frames, undetected, syndrome failed) per point, merged over the file's
    lines. A line of an older run has no counts of its own, and a point with one such line
    gets None for both."""
    rows = {}
    with open(path) as source:
        for line in source:
            if not line.strip():
                continue
            fields = line.split()
            if len(fields) not in (3, 5):
                raise ValueError(f"{path}: cannot read line {line.strip()!r}")
            key = round(float(fields[0]), 4)
            counts = [int(value) for value in fields[1:]] + ([None, None] if len(fields) == 3 else [])
            old = rows.get(key, [0, 0, 0, 0])
            rows[key] = [old[0] + counts[0], old[1] + counts[1]] + [
                None if a is None or b is None else a + b for a, b in zip(old[2:], counts[2:])]
    return [(ebn0, *values) for ebn0, values in sorted(rows.items())]


def report(rows, k=None, model_frames=5000, max_iter=16, jobs=1, seed=1):
    """Print the table and the crossings; returns True when the gap target is met. Rows of five
    fields add the SYN_OK packets with a payload not sent and the packets that failed their
    syndrome."""
    if not rows:
        print("fer: no Eb/N0 point was measured")
        return False
    counts = [tuple(row[3:5]) if len(row) >= 5 else (None, None) for row in rows]
    rows = [tuple(row[:3]) for row in rows]
    jobs_list = [(ebn0, max(model_frames, frames), max_iter, k, seed + index)
                 for index, (ebn0, _, frames) in enumerate(rows)]
    with multiprocessing.Pool(max(1, jobs)) as pool:
        models = pool.map(_model_point, jobs_list)

    print(f"{'Eb/N0':>6} {'frames':>7} {'errors':>7} {'FER':>9} {'95% interval':>19} {'model frames':>12} "
          f"{'model float':>12}" + (f" {'model fixed':>12}" if k is not None else "")
          + f" {'undetected':>10} {'syn failed':>10}")
    receiver, model = [], []
    for (ebn0, errors, frames), result, job, (undetected, failed) in zip(rows, models, jobs_list, counts):
        low, high = cvt_fer.fer_bound(errors, frames)
        fer = errors / max(frames, 1)
        receiver.append((ebn0, fer))
        model.append((ebn0, result["minsum"]["fer"]))
        line = (f"{ebn0:6.2f} {frames:7d} {errors:7d} {fer:9.4g} [{low:8.2e},{high:8.2e}] {job[1]:12d} "
                f"{result['minsum']['fer']:12.4g}")
        if k is not None:
            line += f" {result['fixed']['fer']:12.4g}"
        line += "".join(f" {'-' if value is None else value:>10}" for value in (undetected, failed))
        print(line)

    known = [value for value, _ in counts if value is not None]
    print("fer: SYN_OK packets with a payload not sent (undetected frames): "
          + (f"{sum(known)}" if known else "not counted")
          + ("" if len(known) == len(counts) else f", {len(counts) - len(known)} points not counted"))
    receiver_point = cvt_fer.crossing(receiver, TARGET_FER)
    model_point = cvt_fer.crossing(model, TARGET_FER)
    print("fer: receiver FER 1e-2 at " + (f"{receiver_point:.2f} dB" if receiver_point is not None
                                          else "no crossing in the range (FER at or above 1e-2 at its last point)"))
    print("fer: model with ideal synchronization FER 1e-2 at " + (f"{model_point:.2f} dB" if model_point is not None
                                                                 else "no crossing in the range"))
    if receiver_point is None or model_point is None:
        print(f"fer: gap not measured in this range, target at most {TARGET_GAP_DB} dB: missed")
        return False
    gap = receiver_point - model_point
    met = gap <= TARGET_GAP_DB
    print(f"fer: gap {gap:.2f} dB, target at most {TARGET_GAP_DB} dB: {'met' if met else 'missed'}")
    return met


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("fer_file")
    parser.add_argument("--k", default="")
    parser.add_argument("--model-frames", type=int, default=5000)
    parser.add_argument("--max-iter", type=int, default=16)
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    report(read_counts(args.fer_file), int(args.k) if args.k else None, args.model_frames, args.max_iter, args.jobs)


if __name__ == "__main__":
    main()
