#!/usr/bin/env python3
"""Rail SNR at the symbol instants after the floating-point phase loop, against an ideal derotation,
for a few loop bandwidths and AGC gears (OQPSK, no carrier offset, ideal timing)."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402

SETTLED = 20000
PHASE = 0.6
# Gains of a loop bandwidth of 1 % of the symbol rate (QPSK at 6 dB), scaled down from there
WIDE_KP = 0x2AA6
WIDE_KI = 0x6A43


def rail_snr_db(y, reference, quadrature_delay):
    """SNR of the rails at the best of the four sampling phases of the noise-free reference."""
    length = min(len(y), len(reference))
    index = np.arange(SETTLED, length - 8)
    phase = max(range(4), key=lambda p: np.abs(reference[index[index % 4 == p]].real).mean())
    strobes = index[index % 4 == phase]
    quadrature = strobes + quadrature_delay
    rails = np.concatenate([y[strobes].real * np.sign(reference[strobes].real),
                            y[quadrature].imag * np.sign(reference[quadrature].imag)])
    return 10 * np.log10(rails.mean() ** 2 / rails.var())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ebn0", type=float, default=4.15)
    parser.add_argument("--frames", type=int, default=150)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()

    mod = cvt_model.OQPSK
    rng = np.random.default_rng(args.seed)
    payloads = rng.integers(0, 2, (args.frames, cvt_model.INFO_BITS), dtype=np.uint8)
    tx, _ = cvt_chain.transmit_stream(payloads, mod)
    rx = cvt_chain.add_awgn(tx * np.exp(1j * PHASE), args.ebn0, 0, rng)
    level = 0.25 / np.sqrt(cvt_chain.rail_energy(0) / cvt_chain.SAMPLES_PER_SYMBOL)
    reference = cvt_chain.design_matched_filter(tx * level)
    fronts = {"AGC mu": cvt_chain.design_matched_filter(cvt_chain.agc(rx * level)),
              "AGC mu/8": cvt_chain.design_matched_filter(cvt_chain.agc(rx * level, mu=0.1 / 8))}
    ideal = rail_snr_db(fronts["AGC mu"] * np.exp(-1j * PHASE), reference, 2)
    kp, ki = cvt_chain.gain_code(WIDE_KP), cvt_chain.gain_code(WIDE_KI)
    print(f"OQPSK {args.ebn0} dB, {args.frames} frames: ideal derotation after the AGC (mu) {ideal:.3f} dB")
    print(f"{'loop bandwidth':>16} {'AGC':>9} {'phase RMS':>10} {'rail SNR loss':>14}")
    for width, scale in (("1 %", 1), ("0.5 %", 2), ("0.25 %", 4)):
        for name, x in fronts.items():
            loop = cvt_chain.PhaseLoop(mod, kp / scale, ki / scale ** 2)
            y = loop.run(x)
            turn = np.angle(np.mean(y[SETTLED:] / x[SETTLED:]))
            y = y * np.exp(1j * (np.pi / 2) * np.round((-turn - PHASE) / (np.pi / 2)))
            error = np.angle(y[SETTLED:] / x[SETTLED:] * np.exp(1j * PHASE))
            rms = np.degrees(np.sqrt(np.mean(error ** 2)))
            print(f"{width:>16} {name:>9} {rms:9.1f}° {ideal - rail_snr_db(y, reference, 2):13.2f} dB")


if __name__ == "__main__":
    main()
