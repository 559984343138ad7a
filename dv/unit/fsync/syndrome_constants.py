#!/usr/bin/env python3
"""Generator polynomial of the cyclic code and the remainder of the whitening, as the search's syndrome uses them."""

import argparse
import os
import re
import sys

import galois
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import cvt_model  # noqa: E402

GF2 = galois.GF(2)
RTL = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "rx", "cvt_fsync_search.v")


def polynomial(bits):
    """Bit 0 of the frame, the first sent, is the highest power."""
    return galois.Poly(GF2(np.asarray(bits, dtype=np.uint8)))


def constants():
    n = cvt_model.CODE_BITS
    rows = np.array(cvt_model.generator_matrix(), dtype=np.uint8)
    generator = polynomial(rows[0])
    for row in rows[1:]:
        generator = galois.gcd(generator, polynomial(row))
    degree = n - cvt_model.INFO_BITS
    if generator.degree != degree:
        raise RuntimeError(f"generator of degree {generator.degree}, expected {degree}")
    cyclic = np.roll(rows[3], 1)
    if (polynomial(cyclic) % generator) != 0:
        raise RuntimeError("the code is not cyclic")
    if (polynomial(np.ones(n, dtype=np.uint8)) % generator) != 0:
        raise RuntimeError("the complement of a codeword is not a codeword")
    white = cvt_model.whitening_sequence()[:n]
    # The serial division shifts the frame in first bit first and computes c(x) x^80 mod g(x)
    shifted = polynomial(np.concatenate([white, np.zeros(degree, dtype=np.uint8)])) % generator
    low = sum(int(c) << k for k, c in enumerate(generator.coefficients(order="asc")[:degree]))
    white_rem = sum(int(c) << k for k, c in enumerate(shifted.coefficients(degree, order="asc")))
    return degree, low, white_rem


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="compare with the constants of the RTL")
    args = parser.parse_args()
    degree, low, white_rem = constants()
    text = {"GENERATOR": f"{degree}'h{low:020x}", "WHITENING": f"{degree}'h{white_rem:020x}"}
    if not args.check:
        for name, value in text.items():
            print(f"{name} {value}")
        return
    source = open(RTL).read()
    for name, value in text.items():
        found = re.search(rf"localparam \[SYNDROME_W-1:0\] {name} = ([0-9]+'h[0-9a-f_]+);", source)
        if not found or found.group(1).replace("_", "") != value:
            sys.exit(f"syndrome_constants: {name} in the RTL is not {value}")
    print("syndrome_constants: the RTL constants match the code")


if __name__ == "__main__":
    main()
