#!/usr/bin/env python3
"""Self-test of the channel model and the floating-point receive loops."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402

failures = []
checks = 0


def check(condition, message):
    global checks
    checks += 1
    print(("PASS " if condition else "FAIL ") + message)
    if not condition:
        failures.append(message)


rng = np.random.default_rng(int(sys.argv[1]) if len(sys.argv) > 1 else 7)

# Plant delay and clock error move a pulse peak where the truth says
samples, reference = cvt_model.shape_symbols(np.array([1 + 0j]), cvt_model.QPSK, 0)
pulse = np.concatenate([np.zeros(300), samples, np.zeros(300)])
for delay, ppm in ((37.42, 0.0), (12.75, -180.0), (3.5, 200.0)):
    moved = cvt_chain.plant_delay(pulse, delay, ppm)
    fine = cvt_chain.fractional_resample(moved, np.arange(0, len(moved) - 1, 0.01))
    peak = np.argmax(fine.real) * 0.01
    expected = (300 + reference) / (1 + ppm * 1e-6) + delay
    check(abs(peak - expected) < 0.02, f"pulse peak at {peak:.3f}, expected {expected:.3f} (delay {delay}, {ppm} ppm)")

# Channel impairments
x = np.exp(2j * np.pi * 0.01 * np.arange(1000))
check(len(cvt_chain.skip_sample(x, 10)) == 999 and len(cvt_chain.stuff_sample(x, 10)) == 1001, "skip and stuff")
stepped = cvt_chain.power_step(x, 500, 20.0)
check(abs(np.abs(stepped[600]) / np.abs(stepped[400]) - 10) < 1e-9, "20 dB power step")
slipped = cvt_chain.phase_slip(x, 500)
check(abs(slipped[600] + x[600]) < 1e-9 and slipped[400] == x[400], "180 degree slip")
check(np.abs(cvt_chain.compress(100 * x, 1.0)).max() < 1.0, "compression limits the amplitude")
tone = cvt_chain.frequency_offset(np.ones(1000), 0.001, ramp=1e-6)
check(abs(np.angle(tone[500] * np.conj(tone[499])) / (2 * np.pi) - (0.001 + 499.5e-6)) < 1e-9, "Doppler ramp")
noisy = cvt_chain.add_awgn(np.zeros(200000, dtype=complex), 3.0, 0, rng)
expected_variance = 1 / (10 ** 0.3 * 175 / 256)
check(abs(np.var(noisy) / expected_variance - 1) < 0.02, "noise power for the Eb/N0 convention")
check(cvt_chain.gain_code(0x2666) == 1638 * 2.0 ** -14, "gain code")

# AGC holds the magnitude estimate at 0.5 and recovers from 20 dB steps within 200 samples
symbols = np.concatenate([cvt_model.frame_symbols(rng.integers(0, 2, 175, dtype=np.uint8), cvt_model.QPSK)
                          for _ in range(8)])
signal, _ = cvt_model.shape_symbols(symbols, cvt_model.QPSK, 0)
signal = cvt_chain.add_awgn(signal, 10.0, 0, rng) * 0.05
settled = cvt_chain.agc(signal)
level = np.mean(cvt_chain.magnitude_estimate(settled[1000:2000]))
check(abs(level / 0.5 - 1) < 0.05, f"AGC level {level:.3f} within 5% of 0.5")
for step_db in (20.0, -20.0):
    out = cvt_chain.agc(cvt_chain.power_step(signal, 2000, step_db))
    windows = [np.mean(cvt_chain.magnitude_estimate(out[n:n + 128])) for n in (2200, 2600, 3000)]
    worst = max(abs(20 * np.log10(w / level)) for w in windows)
    check(worst < 1.0, f"AGC {step_db:+.0f} dB step: within {worst:.2f} dB after 200 samples")

# Coarse loop pulls in +-1% at 6 dB
for offset in (0.01, -0.01):
    result = cvt_chain.link(8, cvt_model.QPSK, 6.0, rng, offset=offset)
    settled = 4 * np.mean(result["cfc_words"][-4:])
    check(abs(settled - offset) < 0.003, f"coarse loop settles at {settled:+.4f} for {offset:+.2f}")

# Noise-free timestamps
result = cvt_chain.link(12, cvt_model.QPSK, 99.0, rng, delay=37.42, ppm=-180.0, noise=False)
stats = cvt_chain.timestamp_statistics(result, skip=6)
check(stats["found"] == stats["frames"], "every header found without noise")
check(abs(stats["bias"]) < 0.005 and stats["rms"] < 0.01,
      f"noise-free timestamp bias {stats['bias']:+.4f} and RMS {stats['rms']:.4f} symbols")

# Every lock rotation, OQPSK pairing included, decodes and stamps the in-phase rail once settled
for mod, name in ((cvt_model.QPSK, "QPSK"), (cvt_model.OQPSK, "OQPSK"), (cvt_model.BPSK, "BPSK")):
    for quarter in range(4 if mod != cvt_model.BPSK else 2):
        phase = 0.3 + quarter * np.pi / (2 if mod != cvt_model.BPSK else 1)
        result = cvt_chain.link(9, mod, 20.0, rng, delay=50.0, phase=phase, decode_k=2, frontend="ideal")
        error = np.abs(result["stamps"] - result["truth"])[6:] / 4
        check(result["decoded"][1:].all() and error.max() < 0.02,
              f"{name} carrier phase {phase:.2f}: frames decoded {result['decoded'].sum()} of 9, "
              f"largest stamp error {error.max():.4f} symbols")

# Search, verify and lock deliver every frame from the second or third on, at every rotation
for mod, name in ((cvt_model.QPSK, "QPSK"), (cvt_model.OQPSK, "OQPSK"), (cvt_model.BPSK, "BPSK")):
    for quarter in range(4 if mod != cvt_model.BPSK else 2):
        phase = 0.3 + quarter * np.pi / (2 if mod != cvt_model.BPSK else 1)
        result = cvt_chain.link(7, mod, 20.0, rng, delay=60.0, phase=phase, decode_k=2, frontend="ideal",
                                sync="search")
        frames = [f["frame"] for f in result["delivered"]]
        good = all(f["good"] for f in result["delivered"])
        check(len(frames) >= 5 and frames == list(range(frames[0], 7)) and good
              and cvt_chain.first_good_delivered(result) <= 3,
              f"{name} carrier phase {phase:.2f}: delivered frames {frames}, all decoded {good}")

# Idle frames keep the lock and are never delivered
result = cvt_chain.link(9, cvt_model.QPSK, 20.0, rng, delay=60.0, phase=1.0, decode_k=2, frontend="ideal",
                        sync="search", idle=(3, 4, 6))
frames = [f["frame"] for f in result["delivered"]]
check(not set(frames) & {3, 4, 6} and {2, 5, 7} <= set(frames) and all(f["good"] for f in result["delivered"]),
      f"idle frames 3, 4 and 6 skipped, delivered {frames}")

print(f"model_chain: {checks} checks, {len(failures)} failures")
sys.exit(1 if failures else 0)
