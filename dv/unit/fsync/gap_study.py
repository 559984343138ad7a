#!/usr/bin/env python3
"""BPSK header positions in lock under three silence rules, on noise in a short gap and on a stream.

The presence measure reads a signal throughout, as it does in a gap shorter than its own delay. Each
position is judged as cvt_fsync judges it: the early, nominal and late windows in turn, the first header
taken wins, with the lock thresholds of the last header's kind or the search threshold where the rule
finds the position silent. The rules are "presence" (the measure alone, so never silent here), "shifted"
(a window above SIGNAL_WINDOW_BPSK is silent one symbol off the slot) and "window" (such a window is
silent at every position). Noise comes from the model's AGC and matched filter as in window_study.py.
Stream headers resample symbols of the model's BPSK channel at each Eb/N0 (independent symbols with the
model's amplitude and noise), with the data header after a data header at its slot or one symbol off.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tim"))
sys.path.insert(0, os.path.join(HERE, "..", "cfc"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import cvt_model  # noqa: E402
import presence_study  # noqa: E402
import sync_channel as ch  # noqa: E402
import window_study  # noqa: E402

SIGNAL_WINDOW_BPSK = 5.5e6
SEARCH = 26
# (nominal, one symbol off) lock thresholds for the last header's own kind and the other kind
OWN = (14, 18)
OTHER = (18, SEARCH)
RULES = ("presence", "shifted", "window")
REFERENCES = {"data": np.array(cvt_model.BARKER, dtype=float), "idle": np.array(cvt_model.IDLE_HEADER, dtype=float)}
POSITIONS = ("early", "nominal", "late")


def deviations(symbols):
    """EVM terms of each symbol in the RTL's units, as window_study.window_sums adds them."""
    return ((np.abs(symbols.real) - window_study.AMPLITUDE_BPSK) / 16) ** 2 + (np.abs(symbols.imag) / 16) ** 2


def judge(signs, terms, rule, last_kind):
    """Position (0 early, 1 nominal, 2 late, -1 none) and kind taken for each row of 15 symbols.

    signs holds the decided I signs at the held rotation, terms the EVM terms. The early window is
    symbols 0 to 12, the nominal one 1 to 13 and the late one 2 to 14.
    """
    rows = len(signs)
    position = np.full(rows, -1)
    kind_taken = np.full(rows, "", dtype=object)
    for p in range(3):
        window = signs[:, p:p + 13]
        correlation = {kind: window @ reference for kind, reference in REFERENCES.items()}
        held = {kind: np.maximum(2 * c, 0) for kind, c in correlation.items()}
        best = {kind: 2 * np.abs(c) for kind, c in correlation.items()}
        quiet = terms[:, p:p + 13].sum(axis=1) >= SIGNAL_WINDOW_BPSK
        silent = {"presence": np.zeros(rows, dtype=bool), "shifted": quiet & (p != 1), "window": quiet}[rule]
        for kind, other in (("data", "idle"), ("idle", "data")):
            lock = (OWN if kind == last_kind else OTHER)[0 if p == 1 else 1]
            threshold = np.where(silent, SEARCH, lock)
            over = best[kind] > best[other]
            kept = over & (held[kind] >= threshold)
            new = over & (best[kind] >= SEARCH) & (best[kind] > held[kind])
            hit = (position < 0) & (kept | new)
            position = np.where(hit, p, position)
            kind_taken = np.where(hit, kind, kind_taken)
    return position, kind_taken


def noise_rates(symbols, seed):
    """Share of positions on noise alone at which each rule takes a header, below and at the search threshold."""
    noise = presence_study.full_scale(presence_study.noise_alone(symbols * ch.SPS + 400, seed)) * 32768
    strobes = noise[200::ch.SPS][:symbols]
    signs = np.where(strobes.real >= 0, 1.0, -1.0)
    terms = deviations(strobes)
    rows = np.arange(len(strobes) - 14)[:, None] + np.arange(15)[None, :]
    signs, terms = signs[rows], terms[rows]
    print(f"noise alone, {len(rows)} positions (overlapping windows of {symbols} strobes, seed {seed}), "
          f"rail deviation {np.std(strobes.real):.0f} and {np.std(strobes.imag):.0f}")
    quiet = [np.mean(terms[:, p:p + 13].sum(axis=1) < SIGNAL_WINDOW_BPSK) for p in range(3)]
    print(f"  windows below the bound: {quiet[0]:.2e}")
    for last_kind in ("data", "idle"):
        for rule in RULES:
            position, kind = judge(signs, terms, rule, last_kind)
            taken = position >= 0
            # A header at the search threshold holds every symbol of its kind
            perfect = np.zeros(len(signs), dtype=bool)
            for p in range(3):
                for name, reference in REFERENCES.items():
                    c = signs[:, p:p + 13] @ reference
                    perfect |= (position == p) & (kind == name) & (np.abs(c) == 13)
            lock = taken & ~perfect
            low, high = wilson(int(lock.sum()), len(signs))
            per_position = " ".join(f"{POSITIONS[p]} {np.sum(lock & (position == p))}" for p in range(3))
            print(f"  last header {last_kind}, rule {rule:8s}: lock threshold {lock.mean():.2e} "
                  f"({lock.sum()}, 95 % {low:.2e} to {high:.2e}; {per_position}), "
                  f"search threshold {perfect.mean():.2e}")


def wilson(hits, total, z=1.96):
    p = hits / total
    centre = (p + z * z / (2 * total)) / (1 + z * z / total)
    half = z * np.sqrt(p * (1 - p) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return centre - half, centre + half


def aligned_strobes(ebn0, symbols, seed):
    """Strobes of the model's BPSK channel turned so that a correct decision has I > 0."""
    channel = ch.channel("bpsk", symbols, ebn0, 0.0, 0.0, 0.0, 0.0, 0.0, seed, quantize=False)
    wave = presence_study.full_scale(channel) * 32768
    # Strobes at the phase of the largest mean |I|, as in window_study.py
    phase = int(np.argmax([np.mean(np.abs(wave[1000 + k:-1000:ch.SPS].real)) for k in range(ch.SPS)]))
    strobes = wave[1000 + phase:-1000:ch.SPS]
    sent = channel["symbols"].real
    # The strobes start at an unknown symbol of the stream; the lag with the best agreement is the one
    lags = range(200, 300)
    agreement = [np.mean(np.sign(strobes[:5000].real) == sent[lag:lag + 5000]) for lag in lags]
    lag = lags[int(np.argmax(agreement))]
    count = min(len(strobes), len(sent) - lag)
    return strobes[:count] * sent[lag:lag + count]


def stream_rates(ebn0, trials, symbols, seed):
    """Header lost and missed for a data header after a data header, at its slot or one symbol off."""
    pool = aligned_strobes(ebn0, symbols, seed)
    rng = np.random.default_rng(seed)
    print(f"BPSK at {ebn0} dB, {trials} headers per case from {len(pool)} strobes of the model's channel, "
          f"symbol errors {np.mean(pool.real < 0):.2e}")
    for offset, name in ((0, "at its slot"), (-1, "one symbol early"), (1, "one symbol late")):
        outcomes = {}
        for start in range(0, trials, 200000):
            rows = min(200000, trials - start)
            sent = rng.choice((-1.0, 1.0), size=(rows, 15))
            sent[:, 1 + offset:14 + offset] = REFERENCES["data"]
            drawn = pool[rng.integers(0, len(pool), size=(rows, 15))]
            received = sent * drawn.real + 1j * drawn.imag
            signs = np.where(received.real >= 0, 1.0, -1.0)
            terms = deviations(received)
            for rule in RULES:
                position, kind = judge(signs, terms, rule, "data")
                good = (position == 1 + offset) & (kind == "data")
                missed = position < 0
                total = outcomes.setdefault(rule, [0, 0, None])
                total[0] += int(np.sum(~good))
                total[1] += int(np.sum(missed))
                total[2] = good if total[2] is None else np.concatenate([total[2], good])
        for rule in RULES:
            lost, missed, good = outcomes[rule]
            changed = int(np.sum(outcomes["presence"][2] != good))
            print(f"  header {name:17s} rule {rule:8s}: lost {lost / trials:.2e} ({lost})  "
                  f"missed {missed / trials:.2e} ({missed})  outcome changed from presence in {changed}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--noise-symbols", type=int, default=1000000)
    parser.add_argument("--trials", type=int, default=2000000)
    parser.add_argument("--channel-symbols", type=int, default=200000)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[4.0, 8.0])
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    noise_rates(args.noise_symbols, args.seed)
    for ebn0 in args.ebn0:
        stream_rates(ebn0, args.trials, args.channel_symbols, args.seed + 1)


if __name__ == "__main__":
    main()
