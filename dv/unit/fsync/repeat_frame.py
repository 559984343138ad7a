#!/usr/bin/env python3
"""Symbol signs of one data frame that a stream repeats in every slot, with header-like windows planted in its payload."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import cvt_model  # noqa: E402

SEARCH = {cvt_model.BPSK: 26, cvt_model.QPSK: 20, cvt_model.OQPSK: 20}


def plant(payload, mod, first_symbol, idle, errors):
    """Put a header on payload symbols first_symbol..+12 through the information bits, with rail errors."""
    white = cvt_model.whitening_sequence()
    wanted = (1 - (cvt_model.IDLE_HEADER if idle else cvt_model.BARKER)) // 2
    rails = 1 if mod == cvt_model.BPSK else 2
    # Errors go on every third symbol from the second, the in-phase rail first
    flipped = [(1 + 3 * (n // rails), n % rails) for n in range(errors)]
    for k, bit in enumerate(wanted):
        for rail in range(rails):
            position = rails * (first_symbol + k) + rail
            if position >= cvt_model.INFO_BITS:
                raise ValueError("a planted window must lie in the information bits")
            payload[position] = (bit ^ ((k, rail) in flipped)) ^ white[position]


def window_metrics(symbols, mod):
    """Header metric of either kind at every window end of the repeated frame, as the correlators score it."""
    count = len(symbols)
    sign_i = np.where(symbols.real < 0, -1, 1)
    sign_q = np.where(symbols.imag < 0, -1, 1)
    found = []
    for kind, reference in (("data", cvt_model.BARKER), ("idle", cvt_model.IDLE_HEADER)):
        for end in range(count):
            index = [(end - 12 + k) % count for k in range(13)]
            corr_i = int(np.dot(sign_i[index], reference))
            if mod == cvt_model.BPSK:
                metric = 2 * abs(corr_i)
            else:
                corr_q = int(np.dot(sign_q[index], reference))
                metric = abs(corr_i) + abs(corr_q) if min(abs(corr_i), abs(corr_q)) >= 5 else 0
                late = int(np.dot(sign_q[[(n - 1) % count for n in index]], reference))
                if mod == cvt_model.OQPSK and min(abs(corr_i), abs(late)) >= 5:
                    metric = max(metric, abs(corr_i) + abs(late))
            found.append((metric, kind, end))
    return sorted(found, reverse=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--mod", type=int, default=cvt_model.QPSK)
    parser.add_argument("--words", help="six payload words in hex, comma separated")
    parser.add_argument("--seed", type=int, default=1, help="random payload when no words are given")
    parser.add_argument("--plant", action="append", default=[],
                        help="FIRST:KIND:ERRORS, a data or idle header on payload symbols FIRST to FIRST+12")
    args = parser.parse_args()

    if args.words:
        payload = cvt_model.words_payload([int(word, 16) for word in args.words.split(",")])
    else:
        payload = np.random.default_rng(args.seed).integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8)
    for item in args.plant:
        first, kind, errors = item.split(":")
        plant(payload, args.mod, int(first), kind == "idle", int(errors))

    symbols = cvt_model.frame_symbols(payload, args.mod)
    if args.mod == cvt_model.BPSK:
        symbols = symbols.real + 0j
    with open(args.output, "w") as sink:
        for value in symbols:
            rail_q = 0 if args.mod == cvt_model.BPSK else (1 if value.imag > 0 else -1)
            sink.write(f"{1 if value.real > 0 else -1} {rail_q}\n")

    words = " ".join(f"{word:08x}" for word in cvt_model.payload_words(payload))
    passing = [item for item in window_metrics(symbols, args.mod) if item[0] >= SEARCH[args.mod]]
    print(f"repeat_frame: payload {words}")
    print("repeat_frame: windows at the search threshold (metric, kind, last symbol): " +
          ", ".join(f"{metric} {kind} {end}" for metric, kind, end in passing))


if __name__ == "__main__":
    main()
