#!/usr/bin/env python3
"""Rerun the trials of an acquisition run through the floating-point model and compare them frame by frame.
The model runs its earlier loops (loops "tracking"), on which the verification plan's comparison was made."""

import argparse
import concurrent.futures
import pathlib
import re
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import cvt_chain  # noqa: E402
import cvt_demap  # noqa: E402
import cvt_model  # noqa: E402

MODES = {"BPSK": cvt_model.BPSK, "QPSK": cvt_model.QPSK, "OQPSK": cvt_model.OQPSK}
DATA_FRAMES = 12
SLOTS = 16

TRIAL = re.compile(r"acq: trial (?P<trial>\d+): (?P<mod>\w+), Eb/N0 (?P<ebn0>[-\d.]+) dB, offset (?P<foff>[-\d.]+), "
                   r"(?P<ppm>[-\d.]+) ppm, delay (?P<delay>[\d.]+) samples, phase (?P<phase>[\d.]+) degrees, "
                   r"(?:gain [\d.]+, )?launch (?P<lead>-?\d+) after enable at (?P<launch>\d+): (?P<outcome>.*) \(packets (?P<packets>\d+), "
                   r"RX_FRAMES (?P<rx>\d+), DEC_FRAMES (?P<dec>\d+), DEC_SYNFAIL (?P<synfail>\d+), RX_LOSS (?P<loss>\d+), "
                   r"lock state (?P<lock>\d)(?:, clipped \d+)?\)")


def first_good(outcome):
    match = re.search(r"frame (\d+)", outcome)
    return int(match.group(1)) if match else -1


def read_run(run_directory):
    """Trials of every part of a run with the packets of each trial, in trial order."""
    trials = []
    for log in sorted(pathlib.Path(run_directory).glob("part*/sim_acq/sim.log")):
        packets = [line.split() for line in open(log.parent / "rx_packets.txt") if line.strip()]
        used = 0
        for line in open(log):
            match = TRIAL.match(line)
            if not match:
                continue
            trial = {k: match.group(k) for k in TRIAL.groupindex}
            count = int(trial["packets"])
            trial["packet_words"] = [[int(w, 16) for w in p[1:]] for p in packets[used:used + count]]
            used += count
            trials.append(trial)
    return sorted(trials, key=lambda t: int(t["trial"]))


def rtl_frames(trial):
    mod = MODES[trial["mod"]]
    slot = cvt_model.slot_samples(mod, 0)
    arrival = int(trial["launch"]) + float(trial["delay"])
    frames = []
    for words in trial["packet_words"]:
        packet = cvt_model.parse_rx_packet(words)
        stamp = packet["stamp"] / 65536
        index = int(round((stamp - arrival) / slot))
        error = (stamp - arrival - index * slot) / cvt_model.SAMPLES_PER_SYMBOL
        evm = 10 * np.log10(max(packet["evm_error"], 1) / packet["evm_reference"])
        frames.append({"frame": index, "good": packet["syn_ok"], "error": error, "evm": evm,
                       "iterations": packet["iterations"]})
    return frames


def model_trial(job):
    trial, seed, k, rule, detector, settle = job
    rng = np.random.default_rng(seed)
    mod = MODES[trial["mod"]]
    reference = cvt_model.shape_symbols(np.ones(1), mod, 0)[1]
    delay = int(trial["lead"]) + float(trial["delay"]) - reference
    result = cvt_chain.link(SLOTS, mod, float(trial["ebn0"]), rng, delay=delay, offset=float(trial["foff"]),
                            phase=np.deg2rad(float(trial["phase"])), decode_k=k, sync="search",
                            idle=tuple(range(DATA_FRAMES, SLOTS)), restart_rule=rule,
                            step_detector=detector, settle_on_step=settle, loops="tracking")
    slot = cvt_model.slot_samples(mod, 0)
    level = cvt_demap.A_NOM[mod] / 32768
    frames = []
    for frame in result["delivered"]:
        rails = frame["rails"]
        values = np.concatenate([rails.real, rails.imag]) if mod != cvt_model.BPSK else rails.real
        evm = 10 * np.log10(np.sum((np.abs(values) - level) ** 2) / (len(values) * level ** 2))
        index = frame.get("frame", -1)
        error = (frame["stamp"] - result["truth"][index]) / cvt_model.SAMPLES_PER_SYMBOL if index >= 0 else np.nan
        if index < 0:
            index = int(round((frame["stamp"] - result["truth"][0]) / slot))
        frames.append({"frame": index, "good": frame.get("good", False), "error": error, "evm": evm})
    needed = cvt_chain.first_good_delivered(result)
    words = result["cfc_words"] * cvt_model.SAMPLES_PER_SYMBOL
    return {"first": needed if needed <= DATA_FRAMES else -1, "frames": frames, "losses": result["losses"],
            "synfail": result["synfail"], "restarts": list(result["restarts"]),
            "words": words, "arrival": delay + reference}


def describe(frames):
    return " ".join(f"{f['frame'] + 1}{'+' if f['good'] else '-'}({f['evm']:.1f}dB,{f['error']:+.3f})"
                    for f in frames if f["frame"] < DATA_FRAMES)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="output folder of make sim TEST=acq (the one holding part000, part001, ...)")
    parser.add_argument("--k", type=int, default=6)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=0, help="only the first so many trials")
    parser.add_argument("--detail", default="", help="file for the frame-by-frame listing")
    parser.add_argument("--step-detector", choices=("average", "gain"), default="average",
                        help="the AGC's documented signal step, or a fall of the block-averaged AGC gain")
    parser.add_argument("--settle-on-step", action="store_true",
                        help="a signal step also starts frame synchronization's 512-symbol wait")
    parser.add_argument("--restart-rule", choices=("every", "search", "never"), default="search",
                        help="signal steps that restart the loops: every one (the documented design), only "
                             "those out of lock, or none")
    args = parser.parse_args()

    trials = read_run(args.run)
    if args.trials:
        trials = trials[:args.trials]
    if not trials:
        sys.exit(f"acq_compare: no trial found in {args.run}")
    jobs = [(trial, args.seed * 100000 + int(trial["trial"]), args.k, args.restart_rule, args.step_detector,
             args.settle_on_step)
            for trial in trials]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        models = list(pool.map(model_trial, jobs))

    table = {(True, True): 0, (True, False): 0, (False, True): 0, (False, False): 0}
    detail = []
    rtl_within = model_within = 0
    for trial, model in zip(trials, models):
        rtl = first_good(trial["outcome"])
        rtl_ok = 0 < rtl <= 8
        model_ok = 0 < model["first"] <= 8
        table[(rtl_ok, model_ok)] += 1
        rtl_within += rtl_ok
        model_within += model_ok
        after = [r for r in model["restarts"] if r > model["arrival"] + 64]
        detail.append(
            f"trial {trial['trial']}: delay {float(trial['delay']):.1f}, phase {float(trial['phase']):.0f}\n"
            f"  design: first good {rtl}, RX_FRAMES {trial['rx']}, DEC_SYNFAIL {trial['synfail']}, RX_LOSS {trial['loss']}, "
            f"lock {trial['lock']}: {describe(rtl_frames(trial))}\n"
            f"  model:  first good {model['first']}, delivered {len(model['frames'])}, synfail {model['synfail']}, "
            f"losses {model['losses']}, restarts at {model['restarts']} (signal at {model['arrival']:.0f}"
            f"{', ' + str(len(after)) + ' later' if after else ''}), "
            f"W after blocks 4/8/12 {', '.join(f'{100 * w:.2f}%' for w in model['words'][[3, 7, 11]] if len(model['words']) > 11)}: "
            f"{describe(model['frames'])}")
    if args.detail:
        pathlib.Path(args.detail).write_text("\n".join(detail) + "\n")
    count = len(trials)
    print(f"acq_compare: {count} trials of {args.run}, restarts on {args.restart_rule} signal step ({args.step_detector}{', wait after a step' if args.settle_on_step else ''}), frame entries are frame+/-(EVM, timestamp error in symbols)")
    print(f"acq_compare: design {rtl_within} of {count} within eight frames ({100 * rtl_within / count:.1f}%), "
          f"model of the documented design {model_within} ({100 * model_within / count:.1f}%), target 95%")
    print(f"acq_compare: both within eight {table[(True, True)]}, design only {table[(True, False)]}, "
          f"model only {table[(False, True)]}, neither {table[(False, False)]}")
    restarted = sum(1 for m in models if any(r > m["arrival"] + 64 for r in m["restarts"]))
    print(f"acq_compare: model trials with a signal step restart after the signal had settled: {restarted}")


if __name__ == "__main__":
    main()
