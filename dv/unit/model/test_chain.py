#!/usr/bin/env python3
"""Self-test of the channel model and the floating-point receive loops."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from selftest import SelfTest  # noqa: E402

import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402

selftest = SelfTest("model_chain")
check = selftest.check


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
    steps = [n for n in cvt_chain.signal_steps(out) if n >= 1000]
    expected = 1 if step_db > 0 else 0
    check(len(steps) == expected and all(2000 <= n < 2100 for n in steps),
          f"AGC {step_db:+.0f} dB step: signal steps at {steps}")

# Signal presence after the AGC and the matched filter: noise alone is seldom taken for a signal, BPSK
# and QPSK at 3.5 dB, the lowest point of the FER runs, are lost less than 1% of the time, and the end
# of a BPSK signal at 10 dB is seen within 128 symbols (the short gap of the interface specification)
# Own random stream, so that the checks below see the same draws as without these
presence_rng = np.random.default_rng(1000 + (int(sys.argv[1]) if len(sys.argv) > 1 else 7))


def matched(mod, ebn0_db, frames, silence=0):
    values = np.concatenate([cvt_model.frame_symbols(presence_rng.integers(0, 2, 175, dtype=np.uint8), mod)
                             for _ in range(frames)])
    wave, _ = cvt_model.shape_symbols(values, mod, 0)
    wave = np.concatenate([wave, np.zeros(silence, dtype=complex)])
    noisy = cvt_chain.add_awgn(wave, ebn0_db, 0, presence_rng) * 0.05
    return cvt_chain.design_matched_filter(cvt_chain.agc(noisy))


noise_present = cvt_chain.presence(matched(cvt_model.QPSK, -60.0, 8)[2000:], cvt_model.QPSK).mean()
check(noise_present < 0.02, f"noise alone present {100 * noise_present:.2f}% of the time")
for mod, ebn0_db in ((cvt_model.BPSK, 3.5), (cvt_model.QPSK, 3.5)):
    absent = 1 - cvt_chain.presence(matched(mod, ebn0_db, 40), mod)[2000:].mean()
    check(absent < 0.01, f"{({cvt_model.BPSK: 'BPSK', cvt_model.QPSK: 'QPSK'})[mod]} at "
          f"{ebn0_db} dB absent {100 * absent:.2f}% of the time")
stream_end = 8 * 269 * 4
present = cvt_chain.presence(matched(cvt_model.BPSK, 10.0, 8, 4000), cvt_model.BPSK)
lost_after = np.argmax(~present[stream_end:]) / 4
check(present[stream_end - 1] and not present[stream_end + 128 * 4], f"BPSK at 10 dB lost {lost_after:.0f} symbols "
      "after its end")

# Coarse loop pulls in +-1% at 6 dB, and with the phase loop's hand-overs the carrier frequency of both
# loops ends within the hand-over limit (about 0.05 % of the symbol rate)
for offset in (0.01, -0.01):
    result = cvt_chain.link(8, cvt_model.QPSK, 6.0, rng, offset=offset)
    held = 4 * result["cfc_words"][-1]
    final = 4 * result["ffc_frequency"][-1]
    check(abs(held - offset) < 0.003 and abs(final - offset) < 0.0005,
          f"coarse loop holds {held:+.4f} for {offset:+.2f}, both loops end at {final:+.5f}")

# Noise-free timestamps after the acquisition gears, through a settled gain and through the AGC loop.
# The AGC loop alone moves the stamps by about -0.0035 symbol.
for frontend, bias_limit in (("ideal", 0.002), ("design", 0.005)):
    errors = []
    for delay in (37.42, 90.1, 151.77):
        result = cvt_chain.link(16, cvt_model.QPSK, 99.0, rng, delay=delay, ppm=-180.0, noise=False,
                                frontend=frontend)
        error = (result["stamps"] - result["truth"])[8:] / 4
        check(not np.isnan(error).any(), f"every header found without noise ({frontend} front end)")
        errors.extend(error)
    bias = np.mean(errors)
    rms = np.sqrt(np.mean(np.square(errors)))
    check(abs(bias) < bias_limit and rms < 0.01,
          f"noise-free timestamp bias {bias:+.4f} and RMS {rms:.4f} symbols ({frontend} front end)")

# Every lock rotation, OQPSK pairing included, decodes and stamps the in-phase rail once settled.
# A wrong rail reads half a symbol off, and single OQPSK stamps at 20 dB scatter by about 0.01 symbol.
for mod, name in ((cvt_model.QPSK, "QPSK"), (cvt_model.OQPSK, "OQPSK"), (cvt_model.BPSK, "BPSK")):
    for quarter in range(4 if mod != cvt_model.BPSK else 2):
        phase = 0.3 + quarter * np.pi / (2 if mod != cvt_model.BPSK else 1)
        result = cvt_chain.link(9, mod, 20.0, rng, delay=50.0, phase=phase, decode_k=2, frontend="ideal")
        error = np.abs(result["stamps"] - result["truth"])[6:] / 4
        check(result["decoded"][1:].all() and error.max() < 0.03,
              f"{name} carrier phase {phase:.2f}: frames decoded {result['decoded'].sum()} of 9, "
              f"largest stamp error {error.max():.4f} symbols")

# Search, verify and lock deliver every frame from the first header after 512 symbols, at every rotation
for mod, name in ((cvt_model.QPSK, "QPSK"), (cvt_model.OQPSK, "OQPSK"), (cvt_model.BPSK, "BPSK")):
    slot = cvt_model.frame_length_symbols(mod)
    for quarter in range(4 if mod != cvt_model.BPSK else 2):
        phase = 0.3 + quarter * np.pi / (2 if mod != cvt_model.BPSK else 1)
        count = 10 if mod != cvt_model.BPSK else 8
        result = cvt_chain.link(count, mod, 20.0, rng, delay=60.0, phase=phase, decode_k=2, frontend="ideal",
                                sync="search")
        frames = [f["frame"] for f in result["delivered"]]
        good = all(f["good"] for f in result["delivered"])
        first = result["delivered"][0]["n"] if frames else -1
        check(len(frames) >= 5 and frames == list(range(frames[0], frames[0] + len(frames))) and good
              and cvt_chain.SETTLE_SYMBOLS <= first + 1 < cvt_chain.SETTLE_SYMBOLS + slot,
              f"{name} carrier phase {phase:.2f}: delivered frames {frames} from symbol {first}, all decoded {good}")

# Idle frames keep the lock and are never delivered
result = cvt_chain.link(11, cvt_model.QPSK, 20.0, rng, delay=60.0, phase=1.0, decode_k=2, frontend="ideal",
                        sync="search", idle=(5, 6, 8))
frames = [f["frame"] for f in result["delivered"]]
check(not set(frames) & {5, 6, 8} and {4, 7, 9} <= set(frames) and all(f["good"] for f in result["delivered"]),
      f"idle frames 5, 6 and 8 skipped, delivered {frames}")

# The closing idle header confirms the last frame of a stream, and without it the last frame is handed
# on unconfirmed at the second missing header
for closing in (True, False):
    result = cvt_chain.link(8, cvt_model.QPSK, 20.0, rng, delay=60.0, phase=1.0, decode_k=2, frontend="ideal",
                            sync="search", closing=closing)
    last = [f for f in result["delivered"] if f["frame"] == 7]
    check(len(last) == 1 and last[0]["good"] and last[0]["unconfirmed"] != closing
          and result["unconfirmed"] == (not closing),
          f"closing header {closing}: last frame delivered {len(last)} times, unconfirmed "
          f"{[f['unconfirmed'] for f in last]}, {result['unconfirmed']} unconfirmed in all")

# Held loops at 20 dB: one acquisition, every frame from the lock decoded, the presence measure on for
# every sent symbol once it has risen and off in the silence after the stream
for mod, name in ((cvt_model.BPSK, "BPSK"), (cvt_model.QPSK, "QPSK")):
    result = cvt_chain.link(10, mod, 20.0, rng, delay=1200.0, phase=0.7, decode_k=2, sync="search", loops="held")
    good = [f["frame"] for f in result["delivered"] if f["good"]]
    first = good[0] if good else 10
    sent = np.flatnonzero(result["true_present"])
    check(len(result["acquired"]) == 1 and not result["returns"] and result["losses"] == 0
          and good == list(range(first, 10)) and first <= 6,
          f"{name} held loops: acquisitions {len(result['acquired'])}, returns {len(result['returns'])}, "
          f"losses {result['losses']}, good frames {good}")
    # noise alone passes the upper threshold about 0.5 % of the time
    silence = result["present"][sent[-1] + 40:].mean()
    check(result["present"][sent[0] + 20:sent[-1] + 1].all() and silence < 0.05 and result["converged"],
          f"{name} presence: on from symbol {sent[0] + 20} to {sent[-1]}, on for {silence:.3f} of the silence")

# Frame close on clean QPSK symbol streams: a waiting frame crosses one missing header
SLOT = cvt_model.frame_length_symbols(cvt_model.QPSK)


def clean_stream(frames, turned_from=None, turn_symbol=0, spoiled=()):
    """Timing-loop symbols of clean QPSK frames. From symbol turn_symbol of frame turned_from on the signal
    is turned by 180 degrees, and the headers of the frames in spoiled have their Q rail inverted in
    symbols 0 to 8 (a held metric of zero, so they are missing)."""
    values = []
    for f in range(frames):
        frame = np.array(cvt_model.frame_symbols(rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8),
                                                 cvt_model.QPSK), dtype=complex) * 0.34
        if f in spoiled:
            frame[:9] = frame[:9].real - 1j * frame[:9].imag
        values.append(frame)
    values = np.concatenate(values)
    if turned_from is not None:
        values[turned_from * SLOT + turn_symbol:] *= -1
    return [(z.real, z.imag, 0.0, 0.0) for z in values]


def closed(stream):
    sync = cvt_chain.FrameSync(cvt_model.QPSK)
    delivered = sync.run(stream, lambda frame: True)
    return sync, {(f["n"] - 12) // SLOT: f.get("unconfirmed", False) for f in delivered}


sync, frames = closed(clean_stream(14, spoiled=(8,)))
check(frames.get(7) is False and 8 not in frames and 9 in frames and sync.losses == 0,
      f"frame 7 waits across missing header 8 and is confirmed at header 9: delivered {frames}")

sync, frames = closed(clean_stream(14, turned_from=9, spoiled=(8,)))
check(7 not in frames and sync.discards == 1 and frames.get(9) is False,
      f"frame 7 discarded at header 9, turned by 180 degrees after missing header 8: delivered {frames}, "
      f"discards {sync.discards}")

sync, frames = closed(clean_stream(14, spoiled=(8, 9)))
check(frames.get(7) is True and sync.unconfirmed == 1 and 10 in frames and sync.losses == 0,
      f"frame 7 handed on unconfirmed at the second missing header: delivered {frames}")

for k in (2, 6, 9):
    sync, frames = closed(clean_stream(14, turned_from=8, turn_symbol=k))
    check(frames.get(7) is False and 8 not in frames and sync.discards == 0 and frames.get(9) is False,
          f"slip at symbol {k} of header 8: the split header confirms frame 7: delivered {frames}, "
          f"discards {sync.discards}")

selftest.finish()
