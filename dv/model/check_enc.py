#!/usr/bin/env python3
"""Checks the encoder dump: zero syndrome under the full H and equality with the generator encoding."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cvt_code  # noqa: E402
import cvt_model  # noqa: E402

INFO_BITS = cvt_code.K
PARITY_BITS = cvt_code.ROWS


def bits_of(value, width):
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def read_dump(path):
    frames = []
    declared = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "end":
            declared = int(fields[1])
            continue
        frames.append((int(fields[0], 16), int(fields[1], 16)))
    return frames, declared


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--min-frames", type=int, default=1)
    args = parser.parse_args()

    path = args.outdir / "enc_dump.txt"
    if not path.is_file():
        sys.exit(f"check_enc: {path} missing")
    frames, declared = read_dump(path)
    if declared is None or declared != len(frames):
        sys.exit(f"check_enc: dump cut short ({len(frames)} frames, end line {declared})")
    if len(frames) < args.min_frames:
        sys.exit(f"check_enc: {len(frames)} frames, expected at least {args.min_frames}")

    h = cvt_code.full_h()
    info = np.array([bits_of(value, INFO_BITS) for value, _ in frames])
    parity = np.array([bits_of(value, PARITY_BITS) for _, value in frames])
    words = np.concatenate([info, parity, np.zeros((len(frames), 1), dtype=np.uint8)], axis=1)

    syndromes = np.array(h @ cvt_code.GF2(words[:, : cvt_code.N].T), dtype=np.uint8)
    bad_syndrome = np.flatnonzero(syndromes.any(axis=0))

    expected = cvt_model.encode_generator_batch(info)
    bad_generator = np.flatnonzero((expected != words).any(axis=1))

    for index in bad_syndrome[:5]:
        print(f"check_enc: frame {index} has nonzero syndrome")
    for index in bad_generator[:5]:
        print(f"check_enc: frame {index} differs from the generator encoding")
    print(
        f"check_enc: {len(frames)} codewords, {len(bad_syndrome)} with nonzero syndrome, "
        f"{len(bad_generator)} differing from the generator encoding"
    )
    if len(bad_syndrome) or len(bad_generator):
        sys.exit(1)


if __name__ == "__main__":
    main()
