#!/usr/bin/env python3
"""Frame synchronizer of the model on clean symbol streams: failure count, wait after a loss, held rotation."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from selftest import SelfTest  # noqa: E402

import cvt_chain  # noqa: E402
import cvt_model  # noqa: E402

selftest = SelfTest("model_fsync")
check = selftest.check


rng = np.random.default_rng(int(sys.argv[1]) if len(sys.argv) > 1 else 7)
SLOT = cvt_model.frame_length_symbols(cvt_model.QPSK)


def stream(frames, header_q_errors=None, inverted_from=None, inverted=()):
    """Clean QPSK frames as timing-loop symbols; header_q_errors maps a frame to the header symbols whose
    Q rail is inverted, and from frame inverted_from on the whole signal is turned by 180 degrees."""
    symbols = []
    for f in range(frames):
        values = cvt_model.frame_symbols(rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8), cvt_model.QPSK)
        values = np.array(values, dtype=complex) * 0.34
        if (inverted_from is not None and f >= inverted_from) or f in inverted:
            values = -values
        for k in (header_q_errors or {}).get(f, ()):
            values[k] = complex(values[k].real, -values[k].imag)
        symbols.extend((z.real, z.imag, 0.0, 0.0) for z in values)
    return symbols


def frame_of(frame):
    return (frame["n"] - 12) // SLOT


# Failure count: a good frame clears it, so three failures, a success and three more keep lock,
# and the fourth failure in a row returns to search
bad = {5, 6, 7, 9, 10, 11, 14, 15, 16, 17}
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(stream(30), lambda frame: frame_of(frame) not in bad)
indices = [frame_of(f) for f in delivered]
check(sync.losses == 1 and sync.loss_symbols and (sync.loss_symbols[0] - 13) // SLOT == 18,
      f"one loss, at the next header after the fourth failure in a row (frame 17 closed at header 18): "
      f"losses {sync.losses}, at symbol {sync.loss_symbols}")
check(indices[:indices.index(17) + 1] == list(range(indices[0], 18)) and indices[0] == 4,
      f"frames 4 to 17 delivered in order before the loss: {indices[:15]}")

# No lock within 512 symbols of the loss
spans = sync.lock_spans
check(len(spans) == 2 and spans[1][0] >= sync.loss_symbols[0] + 511,
      f"lock again no earlier than 511 symbols after the loss: spans {spans}, loss {sync.loss_symbols}")
check(all(frame_of(f) != 17 + k for f in delivered for k in range(1, 4)),
      "the next three slots after the loss deliver nothing")

# Held rotation: in lock a header whose Q rail correlates at -5 (best metric 18 at 270 degrees) is
# not taken at another rotation, because the best metric is below the search threshold and the held
# metric is zero. The slot counts as missing, and lock holds.
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(stream(14, {8: range(9)}), lambda frame: True)
indices = [frame_of(f) for f in delivered]
check(8 not in indices and 9 in indices and sync.losses == 0,
      f"header with Q at -5 is missing, lock holds: delivered {indices}, losses {sync.losses}")
check(all(f["rotation"] == 0 for f in delivered), "rotation held at 0 degrees")

# A header inverted on the Q rail alone (best metric 26 at 270 degrees) changes the rotation
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(stream(14, {8: range(13)}), lambda frame: True)
rotations = {frame_of(f): f["rotation"] for f in delivered}
check(rotations.get(8) == 3 and rotations.get(9) == 0,
      f"header at 270 degrees with metric 26 taken at 270 degrees, next at 0: {rotations}")

# A header at the lock threshold under the held rotation: I clean, Q with 4 errors (C = 5)
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(stream(14, {8: range(4)}), lambda frame: True)
check(8 in [frame_of(f) for f in delivered], "header with held metric 18 found at the nominal position")

# The same header with no signal present must reach the search threshold, so it is missing and lock holds
symbols = stream(14, {8: range(4)})
present = np.ones(len(symbols), dtype=bool)
present[8 * SLOT - 40:8 * SLOT + 14] = False
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(symbols, lambda frame: True, present=present)
indices = [frame_of(f) for f in delivered]
check(8 not in indices and 9 in indices and sync.losses == 0,
      f"header with held metric 18 and no signal present is missing, lock holds: delivered {indices}")

# A 180 degree slip just before header 8: the frame waiting for that header is discarded, because
# its payload could be a complemented codeword, and lock holds at the new rotation
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(stream(14, inverted_from=8), lambda frame: True)
rotations = {frame_of(f): f["rotation"] for f in delivered}
check(7 not in rotations and rotations.get(8) == 2 and rotations.get(6) == 0 and sync.discards == 1
      and sync.losses == 0, f"frame 7 discarded at the half turn, 8 on at 180 degrees: {rotations}, "
      f"discards {sync.discards}, losses {sync.losses}")

# Headers after frame 7 whose carrier turns by 180 degrees just after its header (turned) or inside the
# next header (not turned). rewrite(header) gives the header of frame 8 as received.
def slip_stream(frames, turned, rewrite):
    symbols = []
    for f in range(frames):
        values = cvt_model.frame_symbols(rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8), cvt_model.QPSK)
        values = np.array(values, dtype=complex) * 0.34
        if f > 7:
            values = -values
        if f == 7 and turned:
            values[13:] = -values[13:]
        if f == 8:
            values[:13] = rewrite(-values[:13])
        symbols.extend((z.real, z.imag, 0.0, 0.0) for z in values)
    return symbols


def held_at_lock_threshold(header):
    header = header.copy()
    header[:4] = header[:4].conjugate()
    return header


def split_after(k, scale):
    return lambda header: np.concatenate([header[:k], -header[k:]]) * scale


# A data header on noise at the held rotation and the lock threshold counts as missing for the slipped
# frame 7. It starts frame 8, so frame 7 is decoded unconfirmed at once, and frame 8 is discarded at the
# half turn of header 9. At three quarters of the signal's level the header passes a test of its mean
# magnitude, but its correlation with the header still falls short.
for scale in (0.5, 0.75):
    sync = cvt_chain.FrameSync(cvt_model.QPSK)
    delivered = sync.run(slip_stream(14, True, lambda header: scale * held_at_lock_threshold(header)),
                         lambda frame: True)
    confirmed = {frame_of(f): not f["unconfirmed"] for f in delivered}
    check(confirmed.get(7) is False and 8 not in confirmed and [frame_of(f) for f in sync.discarded] == [8],
          f"header on noise at {scale}: frame 7 unconfirmed, 8 discarded: confirmed {confirmed}, "
          f"discarded {[frame_of(f) for f in sync.discarded]}")

# A slip at symbol 10 of header 8 leaves it at the lock threshold at the held rotation, and its
# correlation falls short. Frame 7 is decoded unconfirmed when header 8 starts frame 8, which is
# slipped and discarded at header 9.
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(slip_stream(14, False, split_after(10, 1.0)), lambda frame: True)
confirmed = {frame_of(f): not f["unconfirmed"] for f in delivered}
check(confirmed.get(7) is False and 8 not in confirmed and [frame_of(f) for f in sync.discarded] == [8],
      f"slip inside header 8: frame 7 unconfirmed, 8 discarded: confirmed {confirmed}, "
      f"discarded {[frame_of(f) for f in sync.discarded]}")

# A split header with signal shows that frame 7 kept its rotation, so the half turn at header 9 closes it
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(slip_stream(14, False, split_after(5, 1.0)), lambda frame: True)
confirmed = {frame_of(f): not f["unconfirmed"] for f in delivered}
check(confirmed.get(7) is True and 8 not in confirmed and sync.discards == 0 and confirmed.get(9) is True,
      f"split header: frame 7 confirmed at the half turn after it: {confirmed}, discards {sync.discards}")

# The same split on noise after the slipped frame 7 shows nothing, and header 9 discards frame 7
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(slip_stream(14, True, split_after(5, 0.5)), lambda frame: True)
check(7 not in [frame_of(f) for f in delivered] and [frame_of(f) for f in sync.discarded] == [7],
      f"split on noise: frame 7 discarded, discarded {[frame_of(f) for f in sync.discarded]}")

# Discards count as failures: the signal turning by half a turn at each of headers 8 to 11 discards
# frames 7 to 10, and the fourth discard in a row returns to search
sync = cvt_chain.FrameSync(cvt_model.QPSK)
delivered = sync.run(stream(16, inverted=(8, 10)), lambda frame: True)
check(sync.discards == 4 and sync.losses == 1 and (sync.loss_symbols[0] - 13) // SLOT == 11,
      f"four discards in a row return to search at header 11: discards {sync.discards}, losses {sync.losses} "
      f"at {sync.loss_symbols}")

# BPSK in a data stream. Errors at header symbols 0 and 2, with +1 just before the header, lift the
# idle header one symbol early to 18, which must not be taken ahead of the data header at 18 in its
# slot. Three errors at symbols 1, 3 and 4 leave the data header at 14, the lock threshold of a header
# of the last header's kind.
BPSK_SLOT = cvt_model.frame_length_symbols(cvt_model.BPSK)


def bpsk_stream(frames, flips):
    symbols = []
    for f in range(frames):
        payload = rng.integers(0, 2, cvt_model.INFO_BITS, dtype=np.uint8)
        values = np.array(cvt_model.frame_symbols(payload, cvt_model.BPSK), dtype=complex).real * 0.5
        if f + 1 in flips:
            values[-1] = 0.5
        for k in flips.get(f, ()):
            values[k] = -values[k]
        symbols.extend((v, 0.0, 0.0, 0.0) for v in values)
    return symbols


for flips in ((0, 2), (1, 3, 4)):
    sync = cvt_chain.FrameSync(cvt_model.BPSK)
    delivered = sync.run(bpsk_stream(14, {8: flips}), lambda frame: True)
    starts = [frame["n"] - 12 for frame in delivered]
    check(8 * BPSK_SLOT in starts and all(start % BPSK_SLOT == 0 for start in starts) and sync.losses == 0,
          f"BPSK header with errors at {flips} taken in its slot: frame starts {starts}")

# Held loops: the fixed wait ends 512 symbols after the start and no earlier than 192 symbols after the
# first acquisition block, and the lock also waits for settled loops
symbols = stream(14)
everywhere = np.ones(len(symbols), dtype=bool)
for acquire_starts, settled_from, earliest in (((), 0, 511), ((450,), 0, 641), ((), 700, 700)):
    settled = np.arange(len(symbols)) >= settled_from
    sync = cvt_chain.FrameSync(cvt_model.QPSK)
    sync.run(symbols, lambda frame: True, present=everywhere, settled=settled, acquire_starts=acquire_starts)
    first = sync.lock_spans[0][0] if sync.lock_spans else -1
    check(earliest <= first < earliest + SLOT and not sync.restart_requests,
          f"first block at {acquire_starts}, settled from {settled_from}: lock at {first}, "
          f"not before {earliest}")

# Out of lock, a signal after 16 symbols without one restarts the loops while the coarse word is held,
# and the fixed wait starts again
for silent, holding, restarted in ((100, True, True), (15, True, False), (100, False, False)):
    present = np.ones(len(symbols), dtype=bool)
    present[300 - silent:300] = False
    sync = cvt_chain.FrameSync(cvt_model.QPSK)
    sync.run(symbols, lambda frame: True, present=present, settled=everywhere,
             holding=np.full(len(symbols), holding))
    first = sync.lock_spans[0][0] if sync.lock_spans else -1
    check(sync.restart_requests == ([300] if restarted else []) and first >= (811 if restarted else 511),
          f"{silent} symbols without a signal, word held {holding}: restarts {sync.restart_requests}, "
          f"lock at {first}")

# In lock the same gap restarts nothing
present = np.ones(len(symbols), dtype=bool)
present[1100:1200] = False
sync = cvt_chain.FrameSync(cvt_model.QPSK)
sync.run(symbols, lambda frame: True, present=present, settled=everywhere, holding=everywhere)
check(not sync.restart_requests and sync.losses == 0 and len(sync.lock_spans) == 1,
      f"a gap in lock: restarts {sync.restart_requests}, losses {sync.losses}")

# Repeated frames whose payload carries five or six exact header copies, more windows than the search
# has places. The receive half starts at every fourth symbol of the slot, the report's place just after
# a header included, and the first good frame must be decided early enough to leave by 12 slots after
# the first true header (the deciding header's reference point at most 11 slots after it, the packet
# within a slot of that header's end). Every later frame must decode.
REPEATED = [
    ("six QPSK copies", cvt_model.QPSK, [0xda12ed3f, 0xe4ffb9ed, 0x399275e6, 0x06975b4c, 0x28e17d5b, 0x0000356d],
     [2, 16, 30, 44, 58, 72]),
    ("five OQPSK copies", cvt_model.OQPSK, [0x96de21fd, 0xecffb9ed, 0xf55275e6, 0x06939780, 0xa2897d5b, 0x000054f7],
     [2, 16, 30, 44, 58]),
    ("six BPSK copies", cvt_model.BPSK, [0xdd0347f1, 0x27c7d6ef, 0x5d521fd0, 0x60376e86, 0x8b2e323e, 0x00004da7],
     [4, 35, 71, 112, 147, 160]),
]


def repeated_stream(symbols, frames, start):
    values = np.tile(np.asarray(symbols, dtype=complex), frames)[start:] * 0.34
    return [(z.real, z.imag, 0.0, 0.0) for z in values]


for name, mod, words, copies in REPEATED:
    payload = cvt_model.words_payload(words)
    frame = cvt_model.frame_symbols(payload, mod)
    slot = len(frame)
    rails = 1 if mod == cvt_model.BPSK else 2
    carried = []
    for first in copies:
        window = frame[13 + first:26 + first]
        for reference in (cvt_model.BARKER, cvt_model.IDLE_HEADER):
            agree = np.sum(np.sign(window.real) == reference) + (rails - 1) * np.sum(np.sign(window.imag) == reference)
            if agree == 13 * rails:
                carried.append(first)
    check(carried == copies, f"{name}: the model's frame carries header copies at payload symbols {carried}")
    codeword = cvt_model.frame_bits(payload)
    misses = []
    for start in list(range(13, slot, 4)) + [14]:
        sync = cvt_chain.FrameSync(mod)

        def good(frame):
            rails_found = frame["rails"]
            hard = ((rails_found.real < 0) if mod == cvt_model.BPSK else
                    np.column_stack([rails_found.real < 0, rails_found.imag < 0]).ravel())
            return np.array_equal(hard.astype(np.uint8)[:255], codeword[:255])

        delivered = sync.run(repeated_stream(frame, 24, start), good)
        first_true = slot - start
        results = [(f["n"], good(f)) for f in delivered]
        first_good = next((k for k, (_, ok) in enumerate(results) if ok), None)
        in_time = first_good is not None and results[first_good][0] + slot - 12 <= first_true + 11 * slot
        later = first_good is not None and all(ok for _, ok in results[first_good:]) and all(
            results[k + 1][0] - results[k][0] == slot for k in range(first_good, len(results) - 1))
        if not (in_time and later):
            after = None if first_good is None else round((results[first_good][0] - first_true) / slot, 2)
            misses.append((start, after, sync.losses))
    check(not misses, f"{name}: first good frame decided within 11 slots of the first true header and every later "
          f"frame good, from every fourth start in the slot: misses (start, header slots after, losses) {misses[:8]}")

# One OQPSK copy and a true payload that fails the hard decisions once, as a few percent do at 10 dB: the
# symbol of code bit 254 is inverted in one frame. The true header keeps the codeword of its earlier
# payloads, so the copy is never verified, wherever the receive half starts.
words = [0x893ba534, 0x55fc4d8a, 0x511e46ea, 0x2e90a94f, 0xd41c1b60, 0x00006679]
payload = cvt_model.words_payload(words)
frame = cvt_model.frame_symbols(payload, cvt_model.OQPSK)
codeword = cvt_model.frame_bits(payload)
misses = []
for start in range(13, SLOT, 2):
    for spoiled in range(1, 6):
        values = np.tile(np.asarray(frame, dtype=complex), 24)
        bit_254 = spoiled * SLOT + 13 + 127
        values[bit_254] = complex(-values[bit_254].real, values[bit_254].imag)
        symbols = [(z.real, z.imag, 0.0, 0.0) for z in values[start:] * 0.34]

        def good(frame):
            hard = np.column_stack([frame["rails"].real < 0, frame["rails"].imag < 0]).ravel()
            return np.array_equal(hard.astype(np.uint8)[:255], codeword[:255])

        sync = cvt_chain.FrameSync(cvt_model.OQPSK)
        results = [(f["n"], good(f)) for f in sync.run(symbols, good)]
        first_good = next((k for k, (_, ok) in enumerate(results) if ok), None)
        in_time = first_good is not None and results[first_good][0] + SLOT - 12 <= SLOT - start + 11 * SLOT
        if not in_time or sync.losses:
            misses.append((start, spoiled, sync.losses))
check(not misses, f"one OQPSK copy, one true payload spoiled: no false lock and the first good frame in time "
      f"from every second start: misses (start, spoiled frame, losses) {misses[:8]}")

selftest.finish()
