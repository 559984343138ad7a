#!/usr/bin/env python3
"""Signal test of a header window against the waiting frame's payload, on signal and on noise.

Each trial sends one slot to settle the AGC, a data frame, and then either the next header (signal)
or nothing (a cut right after the frame's last payload symbol, read at the next two header
positions while the AGC raises its gain on the noise). The model's AGC and matched filter run at
four samples per symbol and the symbols are read at their true instants. Two statistics are taken
against the frame's payload mean rail magnitude: the mean rail magnitude of the window ("level"),
and the matched correlation, the rails summed with the signs of the header and divided by the
number of rail values ("match"). Noise headers are counted at the first and second position after
the cut, on their own (the better of the two header kinds) and together with the hard-decision
lock threshold at the held rotation ("match+lock", 14 for either kind), and then also with the
best split sum, in which the signs from some symbol k (1 to 12) on are turned ("split+lock"),
for a test that would also pass a header found at the held rotation on its split. For each we
print the share of trials counted, the mean and spread over them, and the signal fail rate or the
noise pass rate at each ratio.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import cvt_chain  # noqa: E402
import cvt_fer  # noqa: E402
import cvt_model  # noqa: E402

SPS = cvt_model.SAMPLES_PER_SYMBOL
MF_DELAY = 16
CHUNK = 2000
LOCK_THRESHOLD = 14


def agc_batch(samples, mu=0.1, reference=0.5, limit=32767 / 16384, delay=2):
    """The model's AGC run on every row at once, from the gain that settles it on the row's start."""
    start = samples[:, :2000]
    gain = reference / np.mean(cvt_chain.magnitude_estimate(start), axis=1)
    out = np.empty_like(samples)
    steps = [np.zeros(len(samples))] * delay
    for n in range(samples.shape[1]):
        y = gain * samples[:, n]
        y = np.clip(y.real, -limit, limit) + 1j * np.clip(y.imag, -limit, limit)
        out[:, n] = y
        a, b = np.abs(y.real), np.abs(y.imag)
        step = mu * (reference - (np.maximum(a, b) + 0.3125 * np.minimum(a, b)))
        steps.append(np.clip(step, -0.5, 0.5))
        gain = gain * (1 + steps.pop(0))
    return out


def held_metric(window, pattern, bpsk):
    """Hard-decision metric at rotation 0, floored per rail as in the correlators."""
    term_i = np.maximum(np.sum(np.sign(window.real) == pattern, axis=1) * 2 - 13, 0)
    if bpsk:
        return 2 * term_i
    term_q = np.maximum(np.sum(np.sign(window.imag) == pattern, axis=1) * 2 - 13, 0)
    return np.where((term_i >= 5) & (term_q >= 5), term_i + term_q, 0)


def trials(mod, ebn0_db, cut, count, rng):
    """Window statistics over the payload mean of count trials, one row per header position."""
    slot = cvt_model.frame_length_symbols(mod)
    bpsk = mod == cvt_model.BPSK
    rows = []
    reference = None
    for _ in range(count):
        bits = rng.integers(0, 2, (4 * slot, 2))
        symbols = (1.0 - 2.0 * bits[:, 0]) + (0j if bpsk else 1j * (1.0 - 2.0 * bits[:, 1]))
        symbols[0:13] = cvt_model.header_symbols(mod)
        symbols[slot:slot + 13] = cvt_model.header_symbols(mod)
        if cut:
            symbols[2 * slot:] = 0
        else:
            symbols[2 * slot:2 * slot + 13] = cvt_model.header_symbols(mod)
        samples, reference = cvt_model.shape_symbols(symbols, mod, 0)
        rows.append(samples)
    samples = np.array(rows)
    # Noise everywhere, the signal's Eb/N0 per information bit
    n0 = 1.0 / (10 ** (ebn0_db / 10) * cvt_fer.CODE_RATE)
    samples = samples + np.sqrt(n0 / 2) * (rng.standard_normal(samples.shape) + 1j * rng.standard_normal(samples.shape))
    out = agc_batch(samples)
    taps = cvt_model.rrc_taps()
    filtered = np.array([np.convolve(row, taps) for row in out])
    index = int(round(reference)) + MF_DELAY + SPS * np.arange(4 * slot)
    values = filtered[:, index]
    if bpsk:
        values = values.real + 0j
    rails = 1 if bpsk else 2
    magnitude = np.abs(values.real) + np.abs(values.imag)
    payload_mean = magnitude[:, slot + 13:2 * slot].mean(axis=1) / rails
    result = []
    for start in ((2 * slot, 3 * slot) if cut else (2 * slot,)):
        window = values[:, start:start + 13]
        level = magnitude[:, start:start + 13].mean(axis=1) / rails / payload_mean
        # Both kinds for noise, the data header alone for signal
        kinds = (False, True) if cut else (False,)
        match = np.full(count, -np.inf)
        match_locked = np.full(count, -np.inf)
        split_locked = np.full(count, -np.inf)
        for idle in kinds:
            pattern = (cvt_model.IDLE_HEADER if idle else cvt_model.BARKER).astype(np.float64)
            total = np.sum((window.real + window.imag) * pattern, axis=1) / (13 * rails) / payload_mean
            hard = held_metric(window, pattern, bpsk) >= LOCK_THRESHOLD
            match = np.maximum(match, total)
            match_locked = np.maximum(match_locked, np.where(hard, total, -np.inf))
            # Best of the full correlation and every split after symbols 1 to 12
            products = (window.real + window.imag) * pattern / (13 * rails) / payload_mean[:, None]
            prefix = np.cumsum(products, axis=1)
            split = np.maximum(total, np.max(2 * prefix[:, :12] - prefix[:, 12:13], axis=1))
            split_locked = np.maximum(split_locked, np.where(hard, split, -np.inf))
        result.append((level, match, match_locked, split_locked))
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--ratios", default="0.375,0.4375,0.5,0.5625,0.625,0.6875")
    parser.add_argument("--modulations", default="QPSK,BPSK")
    parser.add_argument("--ebn0", default="4,8", help="Eb/N0 values (dB)")
    parser.add_argument("--cases", default="signal,noise")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    ratios = [float(r) for r in args.ratios.split(",")]
    print(f"{'modulation':10s} {'Eb/N0':>5s} {'case':18s} {'share':>6s} {'mean':>6s} {'std':>6s} " +
          " ".join(f"{'r=' + str(r):>14s}" for r in ratios))
    for name in args.modulations.split(","):
        mod = {"QPSK": cvt_model.QPSK, "BPSK": cvt_model.BPSK}[name]
        for ebn0 in (float(v) for v in args.ebn0.split(",")):
            for cut in (case == "noise" for case in args.cases.split(",")):
                parts = [trials(mod, ebn0, cut, min(CHUNK, args.trials - done), rng)
                         for done in range(0, args.trials, CHUNK)]
                for position in range(len(parts[0])):
                    columns = [np.concatenate([part[position][k] for part in parts]) for k in range(4)]
                    labels = ("level", "match") + (("match+lock", "split+lock") if cut else ())
                    for label, ratio in zip(labels, columns):
                        rates = []
                        for r in ratios:
                            passed = int(np.sum(ratio >= r))
                            hits = args.trials - passed if not cut else passed
                            rates.append(f"{hits:6d} {hits / args.trials:7.1e}")
                        case = f"{'noise' + str(position + 1) if cut else 'signal'} {label}"
                        finite = ratio[np.isfinite(ratio)]
                        mean = np.mean(finite) if len(finite) else float("nan")
                        spread = np.std(finite) if len(finite) else float("nan")
                        share = len(finite) / args.trials
                        print(f"{name:10s} {ebn0:5.1f} {case:18s} {share:6.3f} {mean:6.3f} {spread:6.3f} " +
                              " ".join(rates),
                              flush=True)


if __name__ == "__main__":
    main()
