#!/usr/bin/env python3
"""Search hits and symbol signs of a QPSK stream that changes from random data frames to a repeated frame."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import cvt_model  # noqa: E402

THRESHOLD_SEARCH = 20
MIN_RAIL = 5


def header_hits(sign_i, sign_q):
    """Windows ending at each symbol whose data or idle header metric reaches the search threshold."""
    hits = np.zeros(len(sign_i), dtype=int)
    for end in range(12, len(sign_i)):
        rail_i = 1 - 2 * sign_i[end - 12:end + 1]
        rail_q = 1 - 2 * sign_q[end - 12:end + 1]
        for reference in (cvt_model.BARKER, cvt_model.IDLE_HEADER):
            corr_i = abs(int(rail_i @ reference))
            corr_q = abs(int(rail_q @ reference))
            if min(corr_i, corr_q) >= MIN_RAIL and corr_i + corr_q >= THRESHOLD_SEARCH:
                hits[end] = 1
    return hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("frame", help="the repeated frame, from repeat_frame.py")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--switch", type=int, default=3 * 141, help="first symbol of the repeated frame")
    parser.add_argument("--enter", type=int, default=13, help="frame symbol at which the repeated frame starts")
    parser.add_argument("--settle", type=int, default=6 * 141, help="symbol at which the loops count as settled")
    parser.add_argument("--slots", type=int, default=14)
    args = parser.parse_args()

    rails = np.loadtxt(args.frame, dtype=int, ndmin=2)
    repeated = rails[:, 0] + 1j * rails[:, 1]
    slot = len(repeated)
    if slot != cvt_model.frame_length_symbols(cvt_model.QPSK):
        raise ValueError("the repeated frame must be one QPSK slot")

    # Random data frames first, their headers ending at slot phase 12
    rng = np.random.default_rng(args.seed)
    total = args.slots * slot
    before = np.concatenate([
        cvt_model.frame_symbols(rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8), cvt_model.QPSK)
        for _ in range(-(-args.switch // slot))
    ])
    index = np.arange(args.switch, total)
    stream = np.concatenate([before[:args.switch], repeated[(index - args.switch + args.enter) % slot]])

    sign_i = (stream.real < 0).astype(int)
    sign_q = (stream.imag < 0).astype(int)
    hits = header_hits(sign_i, sign_q)

    # The new stream's true header ends at its frame symbol 12, and its first
    # whole frame starts at its next frame symbol 0
    true_end = args.switch + (12 - args.enter) % slot
    first_frame = args.switch + (-args.enter) % slot
    with open(args.output, "w") as sink:
        sink.write(f"{slot} {true_end % slot} {first_frame}\n")
        for k in range(total):
            sink.write(f"{hits[k]} {sign_i[k]} {sign_q[k]} {int(k >= args.settle)}\n")
    print(f"signal_change: true header at slot phase {true_end % slot}, first whole frame at symbol {first_frame}, "
          f"hits at phases {sorted(set(int(k) % slot for k in np.flatnonzero(hits[args.switch:]) + args.switch))}")


if __name__ == "__main__":
    main()
