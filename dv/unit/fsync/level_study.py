#!/usr/bin/env python3
"""Signal level of a header window against the waiting frame's payload, on signal and on noise.

Each trial sends one slot to settle the AGC, a data frame, and then either the next header (signal)
or nothing (a cut right after the frame's last payload symbol). The model's AGC and matched filter
run at four samples per symbol and the symbols are read at their true instants. A header passes
when the mean rail magnitude of its 13 symbols (the I rail alone for BPSK) reaches the ratio times
the frame's payload mean. We print the signal fail rate and the noise pass rate for each ratio.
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
CHUNK = 5000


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


def trials(mod, ebn0_db, cut, count, rng):
    """Header window mean and payload mean of count trials."""
    slot = cvt_model.frame_length_symbols(mod)
    bpsk = mod == cvt_model.BPSK
    rows = []
    reference = None
    for _ in range(count):
        bits = rng.integers(0, 2, (3 * slot, 2))
        symbols = (1.0 - 2.0 * bits[:, 0]) + (0j if bpsk else 1j * (1.0 - 2.0 * bits[:, 1]))
        symbols[2 * slot:3 * slot] = 0
        symbols[0:13] = cvt_model.header_symbols(mod)
        symbols[slot:slot + 13] = cvt_model.header_symbols(mod)
        if not cut:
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
    index = int(round(reference)) + MF_DELAY + SPS * np.arange(3 * slot)
    values = filtered[:, index]
    magnitude = np.abs(values.real) + (0.0 if bpsk else np.abs(values.imag))
    payload_mean = magnitude[:, slot + 13:2 * slot].mean(axis=1)
    window_mean = magnitude[:, 2 * slot:2 * slot + 13].mean(axis=1)
    return window_mean, payload_mean


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--ratios", default="0.5625,0.625,0.6875,0.75")
    parser.add_argument("--modulations", default="QPSK,BPSK")
    parser.add_argument("--ebn0", default="4,8", help="Eb/N0 values (dB)")
    parser.add_argument("--cases", default="signal,noise")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    ratios = [float(r) for r in args.ratios.split(",")]
    print(f"{'modulation':10s} {'Eb/N0':>5s} {'case':6s} {'mean ratio':>10s} " +
          " ".join(f"{'r=' + str(r):>14s}" for r in ratios))
    for name in args.modulations.split(","):
        mod = {"QPSK": cvt_model.QPSK, "BPSK": cvt_model.BPSK}[name]
        for ebn0 in (float(v) for v in args.ebn0.split(",")):
            for cut in (case == "noise" for case in args.cases.split(",")):
                parts = [trials(mod, ebn0, cut, min(CHUNK, args.trials - done), rng)
                         for done in range(0, args.trials, CHUNK)]
                window = np.concatenate([part[0] for part in parts])
                payload = np.concatenate([part[1] for part in parts])
                ratio = window / payload
                rates = []
                for r in ratios:
                    passed = int(np.sum(ratio >= r))
                    hits = args.trials - passed if not cut else passed
                    rates.append(f"{hits:6d} {hits / args.trials:7.1e}")
                label = "noise" if cut else "signal"
                print(f"{name:10s} {ebn0:5.1f} {label:6s} {np.mean(ratio):10.3f} " + " ".join(rates), flush=True)


if __name__ == "__main__":
    main()
