#!/usr/bin/env python3
"""Self-test of the code, encoder, whitening, header and packet models."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from selftest import SelfTest  # noqa: E402

import cvt_code  # noqa: E402
import cvt_model  # noqa: E402

selftest = SelfTest("model_code", quiet=True)
check = selftest.check


# Ranks
h = cvt_code.full_h()
check(np.linalg.matrix_rank(h) == 80, "full H must have rank 80")
check(np.linalg.matrix_rank(cvt_code.reduced_h()) == 80, "rows 0..79 must have rank 80")
check(cvt_code.COLUMNS == [0, 9, 25, 32, 46, 74, 129, 130, 141, 149, 201, 207, 211, 237, 240, 242],
      "column table differs from the interface specification")

# Row overlap: two rows share at most one column
rows = [set(cvt_code.row_columns(r)) for r in range(cvt_code.N)]
check(max(len(rows[0] & rows[r]) for r in range(1, cvt_code.N)) == 1, "rows must share at most one column")

# Mask-table encoder against the generator matrix
rng = np.random.default_rng(int(sys.argv[1]) if len(sys.argv) > 1 else 7)
masks = cvt_code.dual_diagonal_masks()
payloads = [np.zeros(175, dtype=np.uint8), np.ones(175, dtype=np.uint8),
            np.arange(175, dtype=np.uint8) & 1, 1 - (np.arange(175, dtype=np.uint8) & 1)]
for position in (0, 1, 31, 32, 100, 173, 174):
    single = np.zeros(175, dtype=np.uint8)
    single[position] = 1
    payloads += [single, 1 - single]
payloads += list(rng.integers(0, 2, (300, 175), dtype=np.uint8))
payloads += list((rng.random((100, 175)) < 0.05).astype(np.uint8))

batch = cvt_model.encode_generator_batch(np.array(payloads))
mismatches = 0
for payload, by_generator in zip(payloads, batch):
    by_masks = cvt_code.encode_masks(payload, masks)
    mismatches += int(not np.array_equal(by_masks, by_generator))
    mismatches += int(not np.array_equal(cvt_model.encode_generator(payload), by_generator))
check(mismatches == 0, f"{mismatches} encoder mismatches between mask table and generator matrix")
check(all(np.array_equal(c[:175], p) and c[255] == 0 for p, c in zip(payloads, batch)),
      "codeword layout must be data, parity, zero")

# Zero syndrome under all 255 rows
syndromes = np.array(h @ cvt_code.GF2(batch[:, :255].T), dtype=np.uint8)
check(not syndromes.any(), "a codeword has a nonzero syndrome under the full H")

# A single flipped bit is seen by exactly 16 rows
flipped = batch[5].copy()
flipped[17] ^= 1
check(int(cvt_code.syndrome(flipped).sum()) == 16, "one bit error must hit 16 of the 255 rows")

# Whitening
w = cvt_model.whitening_sequence()
check(w[:9].all() and len(w) == 256, "whitening starts with nine ones")
check(all(w[k] == w[k - 4] ^ w[k - 9] for k in range(9, 256)), "whitening recursion")
state = [1] * 9
sequence = []
for _ in range(600):
    sequence.append(state[0])
    state = state[1:] + [state[5] ^ state[0]]
check(np.array_equal(w, sequence[:256]), "whitening equals the PN9 register x^9 + x^5 + 1")
check(sequence[:89] == sequence[511:600], "PN9 period is 511")
check(np.array_equal(cvt_model.whiten(cvt_model.whiten(batch[7])), batch[7]), "whitening is an involution")

# Idle header against the Barker code
idle = cvt_model.IDLE_HEADER
check(np.array_equal(idle, [1, -1, 1, -1, 1, 1, -1, -1, 1, 1, 1, 1, 1]), "idle header symbols")
for polarity in (1, -1):
    worst = np.abs(cvt_model.barker_correlation(polarity * idle)).max()
    check(worst <= 5, f"idle header correlates {worst} of 13 with polarity {polarity}")
check(cvt_model.barker_correlation(cvt_model.BARKER).max() == 13, "Barker autocorrelation peak")
check(np.abs(cvt_model.barker_correlation(cvt_model.BARKER))[:12].max() == 1, "Barker sidelobes")

# Frame symbols
for mod, length in ((cvt_model.BPSK, 269), (cvt_model.QPSK, 141), (cvt_model.OQPSK, 141)):
    symbols = cvt_model.frame_symbols(payloads[20], mod)
    check(len(symbols) == length, f"frame length of mode {mod}")
    check(cvt_model.slot_samples(mod, 3) == length * 32, f"slot length of mode {mod}")
idle_symbols = cvt_model.frame_symbols(mod=cvt_model.QPSK, idle=True)
check(np.array_equal(idle_symbols[13:].real, 1 - 2.0 * w[0::2]), "idle payload carries the whitening")

# Packets
words = cvt_model.tx_packet(0x123456789A, payloads[30])
check(words[0] == 0x3456789A and words[1] == 0x12, "launch words")
check(words[7] & cvt_model.PAD_MASK == 0, "padding zero")
launch, payload = cvt_model.parse_tx_packet(words)
check(launch == 0x123456789A and np.array_equal(payload, payloads[30]), "transmit packet round trip")
check(cvt_model.parse_tx_packet(words[:-1]) is None, "short packet is malformed")
check(cvt_model.parse_tx_packet(words[:7] + [words[7] | 0x8000]) is None, "nonzero padding is malformed")
ones = cvt_model.payload_words(np.ones(175, dtype=np.uint8))
check(ones == [0xFFFFFFFF] * 5 + [0x7FFF], "all-ones payload words")
rx = cvt_model.rx_packet(2, 1, 16, True, False, 0xBEEF, (5 << 16) | 0x1234, 77, 99, payloads[31])
fields = cvt_model.parse_rx_packet(rx)
check(rx[0] == 2 | (1 << 2) | (16 << 4) | (1 << 9) | (0xBEEF << 16), "status word layout")
check(fields["stamp"] == (5 << 16) | 0x1234 and fields["iterations"] == 16 and fields["sequence"] == 0xBEEF,
      "decoded packet round trip")
check(np.array_equal(fields["payload"], payloads[31]), "decoded payload round trip")
flagged = cvt_model.rx_packet(2, 1, 16, True, False, 0xBEEF, 0, 77, 99, payloads[31], unconf=True, drift=True)
fields = cvt_model.parse_rx_packet(flagged)
check(flagged[0] == rx[0] | (1 << 11) | (1 << 12), "UNCONF and TDRIFT bits")
check(fields["unconf"] and fields["drift"] and fields["reserved"] == 0, "UNCONF and TDRIFT round trip")

# Waveform reference point on a lone impulse
for log2f in range(5):
    samples, reference = cvt_model.shape_symbols(np.array([1 + 1j]), cvt_model.OQPSK, log2f)
    check(int(np.argmax(samples.real)) == reference, f"in-phase peak at the reference index, F = {1 << log2f}")
    check(int(np.argmax(samples.imag)) == reference + 2 * (1 << log2f), f"OQPSK quadrature peak half a symbol late, F = {1 << log2f}")

# Modulator filters: lone-symbol peak of 1,400 codes on the reference sample, worst case 1,989
for log2f in range(5):
    samples, reference = cvt_model.shape_symbols(np.array([1 + 1j]), cvt_model.OQPSK, log2f,
                                                 [cvt_model.design_halfband()] * log2f,
                                                 cvt_model.shaping_taps() / cvt_model.DAC_SHIFT)
    check(int(np.argmax(samples.real)) == reference and abs(samples.real.max() - 1400) < 1e-9,
          f"design filters: peak {samples.real.max():.1f} at {int(np.argmax(samples.real))}, reference {reference}")
    check(reference == 16 * (1 << log2f) + 5 * ((1 << log2f) - 1), f"reference index at F = {1 << log2f}")
    phases = 4 << log2f
    worst = max(np.abs(samples.real[p::phases]).sum() for p in range(phases))
    check(abs(worst - 1988.625) < 1e-6, f"largest DAC value {worst:.3f} at F = {1 << log2f}")
waveform, reference = cvt_model.tx_waveform(payloads[40], cvt_model.QPSK, 2)
check(len(waveform) > 141 * 16 and np.abs(waveform.real).max() <= 1989, "frame waveform within the DAC range")

selftest.finish()
