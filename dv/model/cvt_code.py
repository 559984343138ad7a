"""EG(2,2^4) LDPC(255,175) code: parity-check rows, column table and encoder masks."""

import numpy as np
import galois

N = 255
K = 175
ROWS = 80
ROW_WEIGHT = 16

GF256 = galois.GF(2**8)
GF2 = galois.GF(2)


def line_columns():
    """Columns of the line {1 + b*alpha : b in GF(16)} as powers of alpha, sorted."""
    alpha = GF256.primitive_element
    subfield = [GF256(0)] + [alpha ** (17 * k) for k in range(15)]
    points = [GF256(1) + b * alpha for b in subfield]
    columns = sorted(int(np.log(p)) for p in points)
    assert len(set(columns)) == ROW_WEIGHT
    return columns


COLUMNS = line_columns()


def row_columns(row):
    """Columns of cyclic row `row`, in table order."""
    return [(c + row) % N for c in COLUMNS]


def full_h():
    """All 255 cyclic rows as a 255 x 255 GF(2) matrix."""
    h = np.zeros((N, N), dtype=np.uint8)
    for r in range(N):
        h[r, row_columns(r)] = 1
    return GF2(h)


def reduced_h():
    """The 80 consecutive rows used by the decoder."""
    return full_h()[:ROWS]


def dual_diagonal_masks():
    """Information masks B_j of the dual-diagonal form Hd = D * A^-1 * H'.

    A is H' restricted to the parity columns 175..254 and D has ones on its
    diagonal and first subdiagonal, so p_j = p_(j-1) ^ xor(d[B_j]).
    """
    hr = reduced_h()
    a = hr[:, K:]
    d = GF2(np.eye(ROWS, dtype=np.uint8))
    for j in range(1, ROWS):
        d[j, j - 1] = 1
    hd = d @ np.linalg.inv(a) @ hr
    assert np.array_equal(hd[:, K:], d)
    return np.array(hd[:, :K], dtype=np.uint8)


def encode_masks(info, masks=None):
    """The recursion of the shared parity generator, one parity bit per row."""
    if masks is None:
        masks = dual_diagonal_masks()
    parity = np.zeros(ROWS, dtype=np.uint8)
    previous = 0
    for j in range(ROWS):
        previous ^= int(np.bitwise_and(masks[j], info).sum() & 1)
        parity[j] = previous
    return np.concatenate([np.asarray(info, dtype=np.uint8), parity, [0]]).astype(np.uint8)


def syndrome(bits, h=None):
    """Syndrome of a 255- or 256-bit word under H (full H unless given)."""
    if h is None:
        h = full_h()
    word = GF2(np.asarray(bits[:N], dtype=np.uint8))
    return np.array(h @ word, dtype=np.uint8)
