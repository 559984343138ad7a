#!/usr/bin/env python3
"""Check decoded packets of a top-level run against the model's decoder, run on
the LLR frames that entered the decoder in the same run."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))
import cvt_decoder  # noqa: E402


def read_llr_frames(path):
    frames = []
    with open(path) as source:
        for line in source:
            fields = line.split()
            if len(fields) != 5 + 256:
                raise ValueError(f"{path}: LLR frame with {len(fields) - 5} values")
            port, stamp, modulation, max_iter, et = fields[:5]
            frames.append({
                "port": int(port),
                "stamp": int(stamp, 16),
                "mod": int(modulation),
                "max_iter": int(max_iter),
                "et": bool(int(et)),
                "llr": np.array([int(v) if v not in ("x", "X") else 999 for v in fields[5:]], dtype=np.int64),
            })
    return frames


def read_packets(path):
    packets = []
    with open(path) as source:
        for line in source:
            fields = line.split()
            if len(fields) != 13:
                raise ValueError(f"{path}: packet with {len(fields) - 1} words")
            words = [int(v, 16) for v in fields[1:]]
            payload = np.zeros(175, dtype=np.uint8)
            for i in range(175):
                payload[i] = (words[6 + i // 32] >> (i % 32)) & 1
            packets.append({
                "tid": int(fields[0]),
                "stamp": (words[3] << 48) | (words[2] << 16) | (words[1] & 0xFFFF),
                "iterations": (words[0] >> 4) & 0x1F,
                "syn_ok": bool((words[0] >> 9) & 1),
                "payload": payload,
            })
    return packets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--k", default="", help="staleness constant K of the build")
    parser.add_argument("--min-packets", type=int, default=1)
    args = parser.parse_args()
    if args.k == "":
        sys.exit("check_top_dump: the decoder's staleness constant K is not given for this build")
    k = int(args.k)

    frames = read_llr_frames(os.path.join(args.outdir, "llr_frames.txt"))
    packets = read_packets(os.path.join(args.outdir, "rx_packets.txt"))
    if len(packets) < args.min_packets:
        sys.exit(f"check_top_dump: {len(packets)} packets in the dump, expected at least {args.min_packets}")

    by_key = {}
    for frame in frames:
        by_key.setdefault((frame["port"], frame["stamp"]), []).append(frame)

    mismatches = 0
    for number, packet in enumerate(packets):
        candidates = by_key.get((packet["tid"], packet["stamp"]), [])
        if not candidates:
            print(f"packet {number} (port {packet['tid']}): no LLR frame with its arrival time")
            mismatches += 1
            continue
        frame = candidates.pop(0)
        if np.any(np.abs(frame["llr"][:255]) > 63):
            print(f"packet {number}: LLR frame incomplete or out of range")
            mismatches += 1
            continue
        bits, iterations, syn_ok = cvt_decoder.decode(frame["llr"], frame["max_iter"], frame["et"], k)
        if not np.array_equal(np.asarray(bits, dtype=np.uint8), packet["payload"]):
            print(f"packet {number} (port {packet['tid']}): payload differs from the model's decoder")
            mismatches += 1
        if int(iterations) != packet["iterations"] or bool(syn_ok) != packet["syn_ok"]:
            print(f"packet {number}: iterations {packet['iterations']} SYN_OK {packet['syn_ok']}, "
                  f"model {iterations} {syn_ok}")
            mismatches += 1

    print(f"check_top_dump: {len(packets)} packets, {len(frames)} LLR frames, {mismatches} mismatches")
    sys.exit(1 if mismatches else 0)


if __name__ == "__main__":
    main()
