#!/usr/bin/env python3
"""Payload whose QPSK frame carries the Barker header, or the idle header, inside its payload."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))
import cvt_model  # noqa: E402


def barker_payload(first_symbol, seed, idle=False):
    """175 information bits whose whitened coded bits put B(1+j), or A(1+j), on payload symbols first_symbol..+12."""
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8)
    white = cvt_model.whitening_sequence()
    wanted = (1 - (cvt_model.IDLE_HEADER if idle else cvt_model.BARKER)) // 2
    for k, bit in enumerate(wanted):
        for rail in range(2):
            position = 2 * (first_symbol + k) + rail
            if position >= cvt_model.INFO_BITS:
                raise ValueError("the pattern must lie in the information bits")
            payload[position] = bit ^ white[position]
    return payload


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--symbol", type=int, default=40, help="first payload symbol of the pattern")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--idle", action="store_true", help="place the idle header instead")
    args = parser.parse_args()

    payload = barker_payload(args.symbol, args.seed, args.idle)

    # The model's encoder and mapping must show the header at the chosen place
    symbols = cvt_model.frame_symbols(payload, cvt_model.QPSK)
    start = cvt_model.HEADER_SYMBOLS + args.symbol
    header = cvt_model.header_symbols(cvt_model.QPSK)
    placed = cvt_model.header_symbols(cvt_model.QPSK, args.idle)
    if not np.array_equal(symbols[start:start + 13], placed):
        sys.exit("barker_payload: the model's frame does not carry the header at the chosen place")
    if not np.array_equal(symbols[:13], header):
        sys.exit("barker_payload: the model's frame lost its own header")

    words = cvt_model.payload_words(payload)
    with open(args.output, "w") as sink:
        sink.write(f"{cvt_model.HEADER_SYMBOLS + args.symbol}\n")
        sink.write(" ".join(f"{word:08x}" for word in words) + "\n")


if __name__ == "__main__":
    main()
