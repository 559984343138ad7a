#!/usr/bin/env python3
"""Compare the decoder testbench's jobs with the bit-exact model decoder."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cvt_decoder  # noqa: E402

# Staleness K of each build, as given in the decoder design description
K_BY_LANES = {16: 6, 4: 2}


def read_dump(path):
    header = None
    jobs = []
    end_count = None
    with open(path) as dump:
        lines = dump.read().splitlines()
    i = 0
    while i < len(lines):
        fields = lines[i].split()
        i += 1
        if not fields:
            continue
        if fields[0] == "H":
            header = {"ports": int(fields[1]), "lanes": int(fields[2]), "test": fields[3]}
        elif fields[0] == "J":
            if i >= len(lines) or not lines[i].startswith("L"):
                raise ValueError(f"job record without LLRs at line {i}")
            llr = [int(v) for v in lines[i].split()[1:]]
            i += 1
            if len(llr) != 256:
                raise ValueError(f"job {fields[1]}: {len(llr)} LLRs")
            jobs.append({
                "id": int(fields[1]),
                "port": int(fields[2]),
                "kind": int(fields[3]),
                "max_iter": int(fields[4]),
                "et": bool(int(fields[5])),
                "iterations": int(fields[6]),
                "syn_ok": bool(int(fields[7])),
                "seq": int(fields[8]),
                "payload": int(fields[9], 16),
                "llr": llr,
            })
        elif fields[0] == "E":
            end_count = int(fields[1])
        else:
            raise ValueError(f"unknown record {fields[0]!r}")
    if header is None:
        raise ValueError("no header record")
    if end_count is None:
        raise ValueError("dump ends without its end record (simulation cut short)")
    if end_count != len(jobs):
        raise ValueError(f"end record counts {end_count} jobs, dump holds {len(jobs)}")
    return header, jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", help="folder of the simulation, holding dec_jobs.txt")
    parser.add_argument("--min-jobs", type=int, default=1, help="fewest jobs the dump must hold")
    args = parser.parse_args()

    path = os.path.join(args.outdir, "dec_jobs.txt")
    try:
        header, jobs = read_dump(path)
    except (OSError, ValueError) as err:
        print(f"check_dec: {path}: {err}")
        return 1

    lanes = header["lanes"]
    if lanes not in K_BY_LANES:
        print(f"check_dec: no K known for {lanes} lanes")
        return 1
    k = K_BY_LANES[lanes]
    if len(jobs) < args.min_jobs:
        print(f"check_dec: {len(jobs)} jobs in the dump, at least {args.min_jobs} expected")
        return 1

    mismatches = 0
    iterations_run = 0
    for job in jobs:
        bits, iterations, syn_ok = cvt_decoder.decode(np.array(job["llr"]), job["max_iter"], job["et"], k)
        payload = np.array([(job["payload"] >> i) & 1 for i in range(cvt_decoder.INFO_BITS)], dtype=np.uint8)
        faults = []
        if not np.array_equal(payload, bits):
            faults.append(f"{int(np.count_nonzero(payload != bits))} payload bits differ")
        if iterations != job["iterations"]:
            faults.append(f"iterations {job['iterations']}, model {iterations}")
        if syn_ok != job["syn_ok"]:
            faults.append(f"SYN_OK {int(job['syn_ok'])}, model {int(syn_ok)}")
        if faults:
            mismatches += 1
            if mismatches <= 20:
                print(f"check_dec: frame {job['id']} (port {job['port']}, sequence {job['seq']}, "
                      f"MAX_ITER {job['max_iter']}, ET {int(job['et'])}): {'; '.join(faults)}")
        iterations_run += job["iterations"]

    print(f"check_dec: {header['test']}, {lanes} lanes, K = {k}: {len(jobs)} jobs, "
          f"{iterations_run} iterations, {mismatches} mismatches against the model")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
