#!/usr/bin/env python3
"""Exact BPSK header odds in lock under the old and the kind-dependent thresholds.

Every pattern of symbol errors over the 13 header symbols and the payload
symbol on either side is enumerated, with independent decisions wrong at
p = Q(sqrt(2 R Eb/N0)). Each position in lock is judged as the frame
synchronizer does (early, nominal, late, the first header found wins).
"""

import argparse
import itertools
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import cvt_model  # noqa: E402

RATE = 175 / 256
SEARCH = 26

# (nominal, shifted) thresholds for the last header's own kind and the other kind
RULES = {
    "old": {"own": (18, 18), "other": (18, 18)},
    "new": {"own": (14, 18), "other": (18, SEARCH)},
}
REFERENCES = {"data": np.array(cvt_model.BARKER), "idle": np.array(cvt_model.IDLE_HEADER)}


def symbol_error(ebn0_db):
    return 0.5 * math.erfc(math.sqrt(RATE * 10 ** (ebn0_db / 10)))


def take(windows, rule, last_kind, shifted):
    """Kind taken at one position for each row of windows (13 signs, held rotation 0): 'data', 'idle' or ''."""
    correlation = {kind: windows @ reference for kind, reference in REFERENCES.items()}
    best = {kind: 2 * np.abs(c) for kind, c in correlation.items()}
    held = {kind: np.maximum(2 * c, 0) for kind, c in correlation.items()}
    result = np.full(len(windows), "", dtype=object)
    for kind, other in (("data", "idle"), ("idle", "data")):
        threshold = rule["own" if kind == last_kind else "other"][1 if shifted else 0]
        kept = (held[kind] >= threshold) & (held[kind] > best[other])
        new = (best[kind] >= SEARCH) & (best[kind] > held[kind]) & (best[kind] > best[other])
        result = np.where((result == "") & (kept | new), kind, result)
    return result


def outcomes(rule, true_kind, last_kind, offset, p):
    """Probabilities of (position, kind) taken when a true_kind header sits offset symbols after nominal.

    The 15 symbols are the one before the nominal window, the window and the one after it. Payload
    and noise symbols are random, header symbols are wrong with probability p. A true_kind of None
    stands for noise alone.
    """
    length = 15
    header_start = 1 + offset
    signs = np.array(list(itertools.product((1, -1), repeat=length)))
    expected = np.ones(length)
    weight = np.ones(len(signs))
    header = np.zeros(length, dtype=bool)
    if true_kind is not None:
        header[header_start:header_start + 13] = True
        expected[header_start:header_start + 13] = REFERENCES[true_kind]
    for k in range(length):
        if header[k]:
            weight *= np.where(signs[:, k] == 1, 1 - p, p)
        else:
            weight *= 0.5
    values = signs * expected
    result = {}
    decided = np.zeros(len(signs), dtype=bool)
    for name, start in (("early", 0), ("nominal", 1), ("late", 2)):
        taken = take(values[:, start:start + 13], rule, last_kind, name != "nominal")
        for kind in ("data", "idle"):
            hit = (taken == kind) & ~decided
            result[(name, kind)] = float(weight[hit].sum())
        decided |= taken != ""
    result["missed"] = float(weight[~decided].sum())
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ebn0", type=float, nargs="+", default=[4.0, 8.0])
    args = parser.parse_args()
    cases = (
        ("data after data", "data", "data", 0, ("nominal", "data")),
        ("idle after idle", "idle", "idle", 0, ("nominal", "idle")),
        ("closing idle after data", "idle", "data", 0, ("nominal", "idle")),
        ("data after idle", "data", "idle", 0, ("nominal", "data")),
        ("data after data, one late", "data", "data", 1, ("late", "data")),
        ("data after data, one early", "data", "data", -1, ("early", "data")),
    )
    for ebn0 in args.ebn0:
        p = symbol_error(ebn0)
        print(f"BPSK at {ebn0} dB, symbol error {p:.3e}")
        for name, true_kind, last_kind, offset, good in cases:
            for label, rule in RULES.items():
                result = outcomes(rule, true_kind, last_kind, offset, p)
                wrong = 1 - result[good] - result["missed"]
                print(f"  {name:28s} {label}: lost {1 - result[good]:.2e}  missed {result['missed']:.2e}  "
                      f"taken wrong {wrong:.2e}")
    for label, rule in RULES.items():
        for last_kind in ("data", "idle"):
            result = outcomes(rule, None, last_kind, 0, 0.5)
            nominal = result[("nominal", "data")] + result[("nominal", "idle")]
            print(f"noise, last header {last_kind}, {label}: nominal {nominal:.2e}  "
                  f"any position {1 - result['missed']:.2e}")


if __name__ == "__main__":
    main()
