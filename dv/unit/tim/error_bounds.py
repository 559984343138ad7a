#!/usr/bin/env python3
"""Decision-error bounds of the timing tests from the receiver's implementation-loss budget."""

import math

from scipy.stats import norm, poisson

CODE_RATE = 175.0 / 256.0
# The receiver may lose 0.3 dB against the floating-point model (FER target), and a
# correct design should fail a case with a probability of at most 1e-3.
LOSS_DB = 0.3
FALSE_FAIL = 1e-3

# name, Eb/N0 per information bit, symbols checked, rails
CASES = (
    ("tim_lock, tim_oqpsk (12 dB, 3,516 symbols)", 12.0, 3516, 2),
    ("tim_lock BPSK (12 dB)", 12.0, 3516, 1),
    ("tim_reset (12 dB, 1,516 symbols)", 12.0, 1516, 2),
    ("tim_stamp (8 dB, 5,018 symbols)", 8.0, 5018, 2),
    ("tim_acquire (6 dB, 1,888 symbols)", 6.0, 1888, 2),
)


def main():
    for name, ebn0_db, symbols, rails in CASES:
        # Each rail decision carries one coded bit, of energy Eb * 175/256
        ecn0 = 10 ** ((ebn0_db - LOSS_DB) / 10) * CODE_RATE
        rate = norm.sf(math.sqrt(2 * ecn0))
        mean = rate * symbols * rails
        bound = int(poisson.isf(FALSE_FAIL, mean))
        print("%-45s raw error rate %.2e, mean %.2f errors, bound %d" % (name, rate, mean, bound))


if __name__ == "__main__":
    main()
