#!/usr/bin/env python3
"""Split a measurement run into simulations that run side by side, and print one merged result."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
import fer_table  # noqa: E402

MODES = {"BPSK": 0, "QPSK": 1, "OQPSK": 2}
FER_CHUNK = 250
RANGE_CHUNK = 5
GAP_CHUNK = 2000
# Shares of silent BPSK positions in a short gap at which noise opens a frame one symbol
# off the slot, and passes the lock threshold at the slot at most (interface
# specification, "Silent slots and gaps"), and the chance that a run at that rate
# exceeds the bound printed with the result
GAP_LOCK_RATE = 1.4e-4
GAP_SLOT_RATE = 6e-2
GAP_ALPHA = 1e-3
BIAS_TARGET = 0.01
RMS_TARGET = 0.03
# A checked range run wants the first good frame among the first eight sent (the
# acquisition target), so each port and trial stamps at least FRAMES - 7 frames
FIRST_GOOD_WITHIN = 8


def modulation(text):
    text = text.strip().upper()
    if text in MODES:
        return MODES[text]
    if text in ("0", "1", "2"):
        return int(text)
    sys.exit(f"sim_run: unknown modulation {text}")


def split(count, parts):
    """(first, count) of each part, as even as possible, empty parts left out."""
    base, extra = divmod(count, parts)
    result, first = [], 0
    for part in range(parts):
        size = base + (part < extra)
        if size:
            result.append((first, size))
        first += size
    return result


def plan(args):
    """Plusargs of every part."""
    common = [f"+mod={modulation(args.mod)}", f"+delay={args.delay}", f"+phase={args.phase}", f"+foff={args.foff}"]
    if args.rx_late:
        common.append(f"+rx_late={args.rx_late}")
    if args.ebn0 and args.test != "fer":
        common.append(f"+ebn0={args.ebn0}")
    if args.gain:
        common.append(f"+gain={args.gain}")
    parts = []
    if args.test == "acq":
        for first, count in split(int(args.seeds or 200), max(args.jobs, 1) * 2):
            parts.append(common + [f"+first_trial={first}", f"+seeds={count}"])
    elif args.test == "fer":
        frames = int(args.frames or 1000)
        for ebn0 in fer_table.cvt_fer.parse_range(args.ebn0 or "3.5:0.25:5.5"):
            for _, count in split(frames, max(1, -(-frames // FER_CHUNK))):
                parts.append(common + [f"+ebn0={ebn0}", f"+frames={count}"])
    elif args.test == "range":
        trials = int(args.seeds or 20)
        if args.check:
            common.append("+range_check")
        for ppm in (float(v) for v in str(args.ppm).split(",")):
            for first, count in split(trials, max(1, -(-trials // RANGE_CHUNK))):
                parts.append(common + [f"+ppm={ppm}", f"+first_trial={first}", f"+seeds={count}"]
                             + ([f"+frames={args.frames}"] if args.frames else []))
    elif args.test == "throughput":
        parts.append([f"+frames={args.frames or 2000}"])
    elif args.test == "gaps":
        gaps = int(args.gaps or 20000)
        for _, count in split(gaps, max(1, -(-gaps // GAP_CHUNK))):
            parts.append([f"+gaps={count}", f"+ebn0={args.ebn0 or 4}"])
    return parts


def run_part(args, index, plusargs):
    directory = pathlib.Path(args.out) / f"part{index:03d}"
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = [os.environ.get("MAKE", "make"), "--no-print-directory", "sim-part", f"BUILD={args.build}",
               f"SEED={args.seed * 1000 + index}", f"OUT={directory}", f"SIM_TEST=sim_{args.test}",
               "SIM_PART_ARGS=" + " ".join(plusargs)]
    if "SIM_MACRO" in os.environ:
        command.append("sim=" + os.environ["SIM_MACRO"])
    if args.dry_run:
        result = subprocess.run(command + ["-n"], capture_output=True, text=True, env=environment)
        print(result.stdout + result.stderr, end="", flush=True)
        return index, result.returncode, directory / f"sim_{args.test}"
    directory.mkdir(parents=True, exist_ok=True)
    with open(directory / "make.log", "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, env=environment)
    return index, code, directory / f"sim_{args.test}"


def lines(directories, prefix):
    result = []
    for directory in directories:
        path = directory / "sim.log"
        if path.exists():
            result.extend(line.rstrip("\n") for line in open(path) if line.startswith(prefix))
    return result


def report_acq(directories, args):
    trials = []
    for line in lines(directories, "acq: trial "):
        match = re.match(r"acq: trial (\d+): ", line)
        trials.append((int(match.group(1)), line))
    trials.sort()
    needed = []
    for _, line in trials:
        print(line)
        match = re.search(r"first good frame is frame (\d+)", line)
        needed.append(int(match.group(1)) if match else -1)
    with open(pathlib.Path(args.out) / "acq_trials.txt", "w") as merged:
        merged.write("\n".join(line for _, line in trials) + "\n")
    needed = np.array(needed)
    expected = int(args.seeds or 200)
    if len(needed) != expected:
        print(f"acq: {len(needed)} trials reported of {expected}")
        return False
    within = int(((needed > 0) & (needed <= 8)).sum())
    low, high = fer_table.cvt_fer.fer_bound(within, len(needed))
    histogram = ", ".join(f"{count}: {int((needed == count).sum())}" for count in range(1, 13))
    print(f"acq: first good frame per trial, frames {histogram}, none in 12: {int((needed < 0).sum())}")
    print(f"acq: {within} of {len(needed)} trials decoded within eight frames ({100 * within / len(needed):.1f}%, "
          f"95% interval {100 * low:.1f} to {100 * high:.1f}%), target at least 95%: "
          f"{'met' if within >= 0.95 * len(needed) else 'missed'}")
    return True


def report_fer(directories, args):
    rows = []
    for line in lines(directories, "fer: "):
        print(line)
    for directory in directories:
        path = directory / "fer.txt"
        if path.exists():
            for line in open(path):
                if line.strip():
                    ebn0, *counts = line.split()
                    rows.append((float(ebn0), *(int(value) for value in counts)))
    merged = pathlib.Path(args.out) / "fer.txt"
    with open(merged, "w") as output:
        output.write("".join(f"{row[0]:.4f} " + " ".join(str(value) for value in row[1:]) + "\n" for row in rows))
    points = fer_table.read_counts(merged)
    print(f"fer: {fer_table.cvt_fer.parse_range(args.ebn0 or '3.5:0.25:5.5').__len__()} points, "
          f"{args.mod}, links of up to {FER_CHUNK} frames from reset, acquisition frames not counted")
    fer_table.report(points, int(args.k) if args.k else None, jobs=args.jobs)
    return len(points) == len(fer_table.cvt_fer.parse_range(args.ebn0 or "3.5:0.25:5.5"))


def statistics(values):
    values = np.asarray(values)
    return len(values), float(values.mean()), float(np.sqrt(np.mean(values ** 2)))


def verdict(bias, rms):
    return "met" if abs(bias) <= BIAS_TARGET and rms <= RMS_TARGET else "missed"


def report_range(directories, args):
    samples = []
    for directory in directories:
        path = directory / "range.txt"
        if path.exists():
            for line in open(path):
                ppm, port, trial, error = line.split()
                samples.append((float(ppm), int(port), int(trial), float(error)))
    for line in lines(directories, "range: trial"):
        if "timestamps" in line:
            print(line)
    if not samples:
        print("range: no timestamp measured")
        return False
    data = np.array([(s[0], s[1], s[2], s[3]) for s in samples])
    print(f"range: {args.mod}, Eb/N0 {args.ebn0 or 8} dB, timing loop at 0.5% of the symbol rate, "
          f"{int(args.seeds or 20)} trials from reset per ppm value, errors in symbols, "
          f"targets bias at most {BIAS_TARGET} and RMS at most {RMS_TARGET}")
    print(f"{'ppm':>8} {'port':>5} {'trials':>6} {'stamps':>7} {'bias':>9} {'RMS':>8} verdict")
    met = True
    for ppm in sorted(set(data[:, 0])):
        for port in sorted(set(data[:, 1])):
            rows = data[(data[:, 0] == ppm) & (data[:, 1] == port)]
            count, bias, rms = statistics(rows[:, 3])
            met &= verdict(bias, rms) == "met"
            print(f"{ppm:8.1f} {int(port):5d} {len(set(rows[:, 2])):6d} {count:7d} {bias:9.5f} {rms:8.5f} "
                  f"{verdict(bias, rms)}")
        rows = data[data[:, 0] == ppm]
        count, bias, rms = statistics(rows[:, 3])
        print(f"{ppm:8.1f} {'all':>5} {len(set(rows[:, 2])):6d} {count:7d} {bias:9.5f} {rms:8.5f} {verdict(bias, rms)}")
    for port in sorted(set(data[:, 1])):
        count, bias, rms = statistics(data[data[:, 1] == port][:, 3])
        print(f"{'all':>8} {int(port):5d} {'':6} {count:7d} {bias:9.5f} {rms:8.5f} {verdict(bias, rms)}")
    flagged = {}
    for line in lines(directories, "range: trial"):
        match = re.search(r"port (\d+), (-?[\d.]+) ppm: .*TDRIFT (\d+)", line)
        if match:
            key = (float(match.group(2)), int(match.group(1)))
            flagged[key] = flagged.get(key, 0) + int(match.group(3))
    print(f"range: {sum(flagged.values())} arrival times flagged TDRIFT and left out"
          + "".join(f", {count} at {ppm:.1f} ppm port {port}" for (ppm, port), count in sorted(flagged.items()) if count))
    count, bias, rms = statistics(data[:, 3])
    print(f"range: overall {count} timestamps, bias {bias:.5f}, RMS {rms:.5f} symbols: {verdict(bias, rms)}"
          + ("" if met else ", and missed at one or more ports or ppm values above"))
    if args.check:
        return check_range(data, args, met and verdict(bias, rms) == "met")
    return True


def check_range(data, args, met):
    """Limits of a checked run: every port of every trial stamps enough frames, and every
    bias and RMS figure printed above meets its target."""
    frames = int(args.frames or 20)
    least = frames - (FIRST_GOOD_WITHIN - 1)
    trials = int(args.seeds or 20)
    ports = {"small": 1, "large": 4}[args.build]
    failures = []
    for ppm in (float(v) for v in str(args.ppm).split(",")):
        for port in range(ports):
            for trial in range(trials):
                stamps = int(((data[:, 0] == ppm) & (data[:, 1] == port) & (data[:, 2] == trial)).sum())
                if stamps < least:
                    failures.append(f"{ppm:.1f} ppm, port {port}, trial {trial}: {stamps} timestamps, "
                                    f"at least {least} wanted")
    if not met:
        failures.append(f"bias or RMS above its target of {BIAS_TARGET} or {RMS_TARGET} symbols")
    for failure in failures:
        print(f"range: check failed: {failure}")
    if not failures:
        print(f"range: limits met: every port and trial has at least {least} of {frames} frames stamped, "
              f"and every bias and RMS figure meets its target")
    return not failures


def interval(count, total, level=0.95):
    """Clopper-Pearson interval of a rate."""
    from scipy.stats import beta
    low = 0.0 if count == 0 else float(beta.ppf((1 - level) / 2, count, total - count + 1))
    high = 1.0 if count == total else float(beta.ppf(1 - (1 - level) / 2, count + 1, total - count))
    return low, high


def binomial_bound(total, rate, alpha):
    """Smallest count c with P(X > c) <= alpha for X ~ Binomial(total, rate)."""
    from scipy.stats import binom
    count = 0
    while binom.sf(count, total, rate) > alpha:
        count += 1
    return count


def report_gaps(directories, args):
    """Merged outcome of every gapped position judged, one line per gap in each part's gaps.txt."""
    fields = ("port", "frame", "cut_before", "cut_after", "opened", "discard", "decided_at_gap", "unconf",
              "earlier_delivered", "window", "noise_ok", "full_match", "agree_early", "agree_nominal", "agree_late",
              "found")
    rows, judged, lost, false_grid, complete = [], 0, 0, 0, True
    for directory in directories:
        summary = lines([directory], "tb_top: gap noise: ")
        counted = [re.search(r"(\d+) gaps judged at [\d.]+ dB, (\d+) lost the lock, (\d+) in a lock not shown", line)
                   for line in summary]
        counted = [match for match in counted if match]
        if not counted or not (directory / "gaps.txt").exists():
            print(f"gaps: no result from {directory}")
            complete = False
            continue
        judged += int(counted[0].group(1))
        lost += int(counted[0].group(2))
        false_grid += int(counted[0].group(3))
        for line in open(directory / "gaps.txt"):
            values = line.split()
            if len(values) != len(fields):
                print(f"gaps: unparsed line in {directory / 'gaps.txt'}: {line.strip()}")
                complete = False
                continue
            rows.append(dict(zip(fields, (float(v) if "." in v else int(v) for v in values))))
    if len(rows) != judged:
        print(f"gaps: {len(rows)} gap lines for {judged} gaps judged")
        complete = False
    total = len(rows)
    if total == 0:
        print("gaps: no gap judged")
        return False

    def share(name, count):
        low, high = interval(count, total)
        print(f"gaps: {name:58s} {count:6d}   {count / total:.2e}   95% interval {low:.2e} to {high:.2e}")

    opened = [r for r in rows if r["opened"]]
    lock = [r for r in rows if r["found"] and not r["full_match"]]
    print(f"gaps: BPSK at {args.ebn0 or 4} dB, {total} gapped header positions judged in lock, {lost} more lost "
          f"the lock there and {false_grid} came before a good packet showed the lock after a loss, cut "
          f"{min(r['cut_before'] for r in rows):.1f} to {max(r['cut_before'] for r in rows):.1f} "
          f"symbols before the reference point to {min(r['cut_after'] for r in rows):.1f} to "
          f"{max(r['cut_after'] for r in rows):.1f} after it")
    share("data frames opened by noise", len(opened))
    for window, name in enumerate(("early", "nominal", "late")):
        share(f"  stamped at the {name} window", sum(1 for r in opened if r["window"] == window))
    share("  with SYN_OK", sum(1 for r in opened if r["noise_ok"]))
    share("  where no window could match a header in full", sum(1 for r in opened if not r["full_match"]))
    share("frames before the gap discarded there", sum(1 for r in rows if r["discard"]))
    share("frames before the gap confirmed there without a data header",
          sum(1 for r in rows if r["decided_at_gap"] and not r["opened"] and not r["unconf"]))
    share("positions whose noise could match a header in full", sum(1 for r in rows if r["full_match"]))
    share("  with a header found there", sum(1 for r in rows if r["full_match"] and r["found"]))
    share("headers found at the lock threshold (no full match possible)", len(lock))
    off_slot = [r for r in lock if r["opened"] and r["window"] in (0, 2)]
    met = True
    for name, count, rate in (("frames opened off the slot", len(off_slot), GAP_LOCK_RATE),
                              ("headers at the slot or unplaced", len(lock) - len(off_slot), GAP_SLOT_RATE)):
        bound = binomial_bound(total, rate, GAP_ALPHA)
        print(f"gaps: {count} {name} at the lock threshold in {total} positions against the specification's "
              f"{rate:.1e}, where Binomial({total}, {rate:.1e}) exceeds {bound} with probability at most "
              f"{GAP_ALPHA:.0e}: {'met' if count <= bound else 'exceeded'}")
        met = met and count <= bound
    if args.check and not met:
        return False
    return complete


def report_throughput(directories, args):
    found = lines(directories, "throughput:")
    for line in found:
        print(line)
    return len(found) > 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=("acq", "fer", "range", "throughput", "gaps"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--k", default="")
    parser.add_argument("--mod", default="OQPSK")
    parser.add_argument("--ebn0", default="")
    parser.add_argument("--ppm", default="0")
    parser.add_argument("--delay", default="-1")
    parser.add_argument("--foff", default="0")
    parser.add_argument("--phase", default="-1")
    parser.add_argument("--seeds", default="")
    parser.add_argument("--frames", default="")
    parser.add_argument("--gaps", default="", help="gaps: gapped header positions in all (default 20000)")
    parser.add_argument("--gain", default="", help="channel gain ahead of the converters (default: signal and noise at -12 dBFS RMS per rail)")
    parser.add_argument("--check", action="store_true", help="range: fail on a missed target, a frame "
                        "that does not decode after the first good one, or too few timestamps; gaps: fail when "
                        "the lock-threshold count exceeds its bound")
    parser.add_argument("--rx-late", default="", help="enable the receive half this many samples after the "
                        "first frame reaches the converter, rather than before the first launch")
    parser.add_argument("--dry-run", action="store_true", help="print the commands of the first "
                        "simulations, as make -n does, and run none of them")
    args = parser.parse_args()
    if args.test == "fer" and args.ebn0 and ":" not in args.ebn0 and "," in args.ebn0:
        sys.exit("sim_run: give the FER points as start:step:stop or as one value")

    parts = plan(args)
    print(f"sim_run: {args.test}, build {args.build}, {len(parts)} simulations, {args.jobs} at a time", flush=True)
    failed = []
    directories = []

    def run(jobs):
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for index, code, directory in pool.map(lambda job: run_part(args, *job), jobs):
                directories.append(directory)
                if code != 0:
                    failed.append(index)

    run(list(enumerate(parts)))
    if args.dry_run:
        sys.exit(1 if failed else 0)

    # FER points that lost frames to acquisition get more links, once, up to the frames asked for
    if args.test == "fer":
        target = int(args.frames or 1000)
        counted = {}
        for directory in directories:
            if (directory / "fer.txt").exists():
                for ebn0, _, frames in fer_table.read_rows(directory / "fer.txt"):
                    counted[ebn0] = counted.get(ebn0, 0) + frames
        extra = []
        for ebn0, frames in sorted(counted.items()):
            if frames < target:
                more = target - frames
                for _, count in split(more, max(1, -(-more // FER_CHUNK))):
                    extra.append([p for p in parts[0] if not p.startswith(("+ebn0=", "+frames="))]
                                 + [f"+ebn0={ebn0}", f"+frames={count}"])
        if extra:
            print(f"sim_run: {len(extra)} more simulations for points below {target} counted frames", flush=True)
            first = len(parts)
            parts.extend(extra)
            run([(first + i, plusargs) for i, plusargs in enumerate(extra)])
    print(f"sim_run: simulator seeds {args.seed * 1000} to {args.seed * 1000 + len(parts) - 1}")
    reporters = {"acq": report_acq, "fer": report_fer, "range": report_range, "throughput": report_throughput,
                 "gaps": report_gaps}
    complete = reporters[args.test](directories, args)
    for index in failed:
        log = pathlib.Path(args.out) / f"part{index:03d}" / "make.log"
        print(f"sim_run: simulation {index} failed ({' '.join(parts[index])}), log in {log}")
        print("".join(open(log).readlines()[-15:]))
        # The first errors go last, where a regression's summary shows them
        errors = [line for line in open(log) if line.startswith("ERROR")]
        print(f"sim_run: first errors of simulation {index}:\n" + "".join(errors[:8]))
    if failed or not complete:
        sys.exit(f"sim_run: {args.test} run failed: {len(failed)} of {len(parts)} simulations failed"
                 + ("" if complete else ", and the results are incomplete or miss a checked limit"))


if __name__ == "__main__":
    main()
