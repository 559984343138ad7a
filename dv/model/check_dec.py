#!/usr/bin/env python3
"""Compare the decoder testbench's jobs and decoder states with the bit-exact model decoder."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cvt_decoder  # noqa: E402

# Staleness K of each build, as given in the decoder design description
K_BY_LANES = {16: 6, 4: 2}

# Frame kinds of tb_dec
KINDS = {0: "random", 1: "saturated", 2: "erased", 3: "noise"}

# Message word of a row, fields from the least significant bit: m1s, m2s, idx, sgn
MAG_W = 6
IDX_W = 4
WEIGHT = cvt_decoder.WEIGHT


def numbers(line, tag, count, base=10):
    fields = line.split()
    if not fields or fields[0] != tag:
        raise ValueError(f"expected a {tag} record, found {line[:20]!r}")
    values = [int(value, base) for value in fields[1:]]
    if len(values) != count:
        raise ValueError(f"{tag} record with {len(values)} values, {count} expected")
    return values


def read_dump(path):
    header = None
    jobs = []
    takes = {}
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
            if i >= len(lines):
                raise ValueError(f"job record without LLRs at line {i}")
            llr = numbers(lines[i], "L", 256)
            i += 1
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
        elif fields[0] == "T":
            if i >= len(lines):
                raise ValueError(f"take record without LLRs at line {i}")
            ident = int(fields[1])
            if ident in takes:
                raise ValueError(f"frame {ident} taken twice")
            takes[ident] = {
                "id": ident,
                "port": int(fields[2]),
                "kind": int(fields[3]),
                "max_iter": int(fields[4]),
                "et": bool(int(fields[5])),
                "llr": numbers(lines[i], "L", 256),
                "states": [],
                "finish": None,
            }
            i += 1
        elif fields[0] == "S":
            if i + 1 >= len(lines):
                raise ValueError(f"state record cut short at line {i}")
            ident = int(fields[1])
            if ident not in takes:
                raise ValueError(f"state of frame {ident}, which was never taken")
            posterior = numbers(lines[i], "P", cvt_decoder.N)
            words = numbers(lines[i + 1], "M", cvt_decoder.ROWS, base=16)
            i += 2
            takes[ident]["states"].append((int(fields[2]), np.array(posterior), np.array(words)))
        elif fields[0] == "F":
            ident = int(fields[1])
            if ident not in takes:
                raise ValueError(f"finish of frame {ident}, which was never taken")
            takes[ident]["finish"] = (int(fields[2]), bool(int(fields[3])))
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
    return header, jobs, takes


def unpack(words):
    min1 = words & ((1 << MAG_W) - 1)
    min2 = (words >> MAG_W) & ((1 << MAG_W) - 1)
    index = (words >> (2 * MAG_W)) & ((1 << IDX_W) - 1)
    signs = ((words[:, None] >> (2 * MAG_W + IDX_W + np.arange(WEIGHT)[None, :])) & 1).astype(bool)
    return min1, min2, index, signs


def state_faults(rtl, model):
    """Names each part of the state that differs, with its first difference."""
    iteration, posterior, words = rtl
    faults = []
    differ = np.nonzero(posterior != model.posterior)[0]
    if differ.size:
        column = differ[0]
        faults.append(f"posterior differs in {differ.size} columns (column {column}: "
                      f"{posterior[column]}, model {model.posterior[column]})")
    for name, seen, expected in zip(("m1s", "m2s", "idx"), unpack(words)[:3],
                                    (model.min1, model.min2, model.index)):
        rows = np.nonzero(seen != expected)[0]
        if rows.size:
            faults.append(f"{name} differs in {rows.size} rows (row {rows[0]}: {seen[rows[0]]}, "
                          f"model {expected[rows[0]]})")
    signs = unpack(words)[3]
    rows = np.nonzero((signs != model.signs).any(axis=1))[0]
    if rows.size:
        faults.append(f"sgn differs in {rows.size} rows (row {rows[0]})")
    return [f"iteration {iteration}: {fault}" for fault in faults]


def check_outputs(jobs, k):
    """Payload, iteration count and SYN_OK of every delivered packet."""
    mismatches = 0
    groups = {}
    for job in jobs:
        groups.setdefault((job["max_iter"], job["et"]), []).append(job)
    decoded = {}
    for (max_iter, et), group in groups.items():
        results = cvt_decoder.decode_batch(np.array([job["llr"] for job in group]), max_iter, et, k)
        for position, job in enumerate(group):
            decoded[id(job)] = tuple(result[position] for result in results)
    for job in jobs:
        bits, iterations, syn_ok = decoded[id(job)]
        iterations, syn_ok = int(iterations), bool(syn_ok)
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
    return mismatches


def check_states(jobs, takes, k):
    """Posterior and messages after the load and after every iteration of every job the core took."""
    mismatches = 0
    compared = {name: 0 for name in KINDS.values()}
    saturated_values = 0
    delivered = {job["id"]: job for job in jobs}
    for ident in delivered:
        if ident not in takes:
            mismatches += 1
            print(f"check_dec: frame {ident} was delivered, but its take is not in the dump")

    groups = {}
    for take in takes.values():
        groups.setdefault((take["max_iter"], take["et"]), []).append(take)
    for (max_iter, et), group in sorted(groups.items()):
        llr = np.array([take["llr"] for take in group])
        _, iterations, syn_ok, states = cvt_decoder.decode_batch(llr, max_iter, et, k, trace=True)
        for take, model_iterations, model_ok, model_states in zip(group, iterations, syn_ok, states):
            faults = []
            seen = take["states"]
            numbers_seen = [state[0] for state in seen]
            if numbers_seen != list(range(len(seen))):
                faults.append(f"states at iterations {numbers_seen}, expected 0 upwards")
            finished = take["finish"] is not None
            if finished and len(seen) != len(model_states):
                faults.append(f"{len(seen)} states, model {len(model_states)}")
            if len(seen) > len(model_states):
                faults.append(f"{len(seen)} states, model {len(model_states)}")
            if finished and take["finish"] != (int(model_iterations), bool(model_ok)):
                faults.append(f"finished with {take['finish'][0]} iterations and SYN_OK "
                              f"{int(take['finish'][1])}, model {model_iterations} and {int(model_ok)}")
            if not finished and take["id"] in delivered:
                faults.append("delivered, but the core's finish is not in the dump")
            for rtl, model in zip(seen, model_states):
                faults += state_faults(rtl, model)
                compared[KINDS.get(take["kind"], "random")] += 1
                saturated_values += int(np.count_nonzero(np.abs(rtl[1]) == cvt_decoder.POSTERIOR_MAX))
            if faults:
                mismatches += 1
                if mismatches <= 20:
                    print(f"check_dec: frame {take['id']} (port {take['port']}, MAX_ITER {max_iter}, "
                          f"ET {int(et)}) state: {'; '.join(faults[:4])}")
    return mismatches, compared, saturated_values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", help="folder of the simulation, holding dec_jobs.txt")
    parser.add_argument("--min-jobs", type=int, default=1, help="fewest jobs the dump must hold")
    parser.add_argument("--kinds", default="",
                        help="frame kinds (random, saturated, erased, noise) whose states must be compared")
    parser.add_argument("--saturation", action="store_true",
                        help="require compared posteriors that sit at the saturation level")
    args = parser.parse_args()

    path = os.path.join(args.outdir, "dec_jobs.txt")
    try:
        header, jobs, takes = read_dump(path)
    except (OSError, ValueError) as err:
        print(f"check_dec: {path}: {err}")
        return 1

    lanes = header["lanes"]
    if lanes not in K_BY_LANES:
        print(f"check_dec: no K known for {lanes} lanes")
        return 1
    k = K_BY_LANES[lanes]
    failed = False
    if len(jobs) < args.min_jobs:
        print(f"check_dec: {len(jobs)} jobs in the dump, at least {args.min_jobs} expected")
        failed = True
    if not takes:
        print("check_dec: no decoder state in the dump")
        failed = True

    output_mismatches = check_outputs(jobs, k)
    state_mismatches, compared, saturated_values = check_states(jobs, takes, k)
    for kind in filter(None, args.kinds.split(",")):
        if kind not in compared:
            print(f"check_dec: unknown frame kind {kind}")
            failed = True
        elif compared[kind] == 0:
            print(f"check_dec: no state of a {kind} frame was compared")
            failed = True
    if args.saturation and saturated_values == 0:
        print("check_dec: no compared posterior reached the saturation level")
        failed = True

    iterations_run = sum(job["iterations"] for job in jobs)
    states = sum(compared.values())
    print(f"check_dec: {header['test']}, {lanes} lanes, K = {k}: {len(jobs)} packets, {iterations_run} "
          f"iterations, {output_mismatches} packet mismatches against the model")
    print(f"check_dec: {len(takes)} jobs, {states} states compared ("
          + ", ".join(f"{count} {kind}" for kind, count in compared.items())
          + f"), {saturated_values} posteriors at saturation, {state_mismatches} state mismatches")
    return 1 if failed or output_mismatches or state_mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
