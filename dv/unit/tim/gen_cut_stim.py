#!/usr/bin/env python3
"""Matched-filter stimulus with the signal cut for a while and the noise left on."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cfc"))
import sync_channel as ch  # noqa: E402


def cut_channel(mod, nsym, ebn0_db, foff, phase_deg, delay, ppm, seed, cut_start, cut_symbols):
    """The channel of sync_channel with the transmitted wave zeroed over the cut.

    The cut spans true times cut_start to cut_start + cut_symbols, in symbols.
    The AGC is modelled by one static gain for the signal and one for the
    noise of the cut, each holding the mean magnitude estimate at its
    reference, as the real AGC does once it has followed the step.
    """
    rng = np.random.default_rng(seed)
    sym, n, t, wave = ch.pulses(mod, nsym, delay, ppm, rng)
    nsamp = len(n)
    sps = ch.SPS
    tsym = t / sps
    inside = (tsym >= cut_start) & (tsym < cut_start + cut_symbols)
    tx = wave * ~inside
    rx = tx * np.exp(1j * (2 * np.pi * foff * tsym + np.deg2rad(phase_deg)))
    sigma2 = 10 ** (-ebn0_db / 10) / ch.INFO_RATE
    rx = rx + np.sqrt(sigma2 / 2) * (rng.standard_normal(nsamp) + 1j * rng.standard_normal(nsamp))

    # AGC gain of each part
    outside = ~inside
    outside[:200] = False
    gain = np.where(inside,
                    ch.AGC_REFERENCE / np.mean(ch.magnitude_estimate(rx[inside])),
                    ch.AGC_REFERENCE / np.mean(ch.magnitude_estimate(rx[outside])))
    mf = np.convolve(rx * gain * ch.FRONT_END_SCALE, ch.matched_taps())[:nsamp]
    out_i = np.clip(np.round(mf.real), -32768, 32767).astype(int)
    out_q = np.clip(np.round(mf.imag), -32768, 32767).astype(int)
    return dict(i=out_i, q=out_q, tag=n - ch.SPAN * sps, symbols=sym)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for stim.hex and params.json")
    parser.add_argument("--mod", default="qpsk", choices=("bpsk", "qpsk", "oqpsk"))
    parser.add_argument("--symbols", type=int, default=4000)
    parser.add_argument("--ebn0", type=float, default=20.0)
    parser.add_argument("--foff", type=float, default=None,
                        help="cycles per symbol; drawn within +-1 %% from the seed when absent")
    parser.add_argument("--ppm", type=float, default=None,
                        help="drawn within +-200 from the seed when absent")
    parser.add_argument("--log2f", type=int, default=0)
    parser.add_argument("--cut-start", type=float, default=1500.0, help="symbols")
    parser.add_argument("--cut-symbols", type=float, default=440.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed + 1000)
    delay = float(rng.uniform(0.0, 4.0))
    phase = float(rng.uniform(0.0, 360.0))
    foff = args.foff if args.foff is not None else float(rng.uniform(-0.01, 0.01))
    ppm = args.ppm if args.ppm is not None else float(rng.uniform(-200.0, 200.0))
    wave = cut_channel(args.mod, args.symbols, args.ebn0, foff, phase, delay, ppm, args.seed,
                       args.cut_start, args.cut_symbols)
    wave["tag"] = wave["tag"] * (1 << args.log2f)
    os.makedirs(args.out, exist_ok=True)
    ch.write_stimulus(os.path.join(args.out, "stim.hex"), wave)
    params = dict(mod=args.mod, symbols=args.symbols, ebn0=args.ebn0, foff=foff, phase=phase,
                  ramp=0.0, delay=delay, ppm=ppm, log2f=args.log2f, seed=args.seed,
                  samples=len(wave["i"]), cut_start=args.cut_start, cut_symbols=args.cut_symbols,
                  tag_offset=int(wave["tag"][0]),
                  sym_i=[int(v) for v in wave["symbols"].real],
                  sym_q=[int(v) for v in wave["symbols"].imag])
    with open(os.path.join(args.out, "params.json"), "w") as f:
        json.dump(params, f)


if __name__ == "__main__":
    main()
