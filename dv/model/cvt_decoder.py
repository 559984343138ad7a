"""Layered min-sum decoder of the LDPC(255,175) code: bit-exact fixed point and floating point."""

import collections

import numpy as np

import cvt_code

N = cvt_code.N
INFO_BITS = cvt_code.K
ROWS = cvt_code.ROWS
WEIGHT = cvt_code.ROW_WEIGHT

BUILD_K = {"small": 2, "large": 6}

LLR_MAX = 63
POSTERIOR_MAX = 255
MAGNITUDE_MAX = 63

COLUMNS = np.array(cvt_code.COLUMNS, dtype=np.int64)
ROW_COLUMNS = (COLUMNS[None, :] + np.arange(ROWS)[:, None]) % N


def _parity_rows():
    h = np.zeros((ROWS, N), dtype=np.int64)
    for r in range(ROWS):
        h[r, ROW_COLUMNS[r]] = 1
    return h


H80 = _parity_rows()


def syndrome_zero(hard):
    """True per frame when the hard decisions (frames x 255) satisfy rows 0..79."""
    return ~((hard.astype(np.int64) @ H80.T) & 1).any(axis=1)


def _check_llr(llr):
    llr = np.asarray(llr)
    if llr.ndim == 1:
        llr = llr[None, :]
    if llr.shape[1] < N:
        raise ValueError(f"need at least {N} LLRs per frame, got {llr.shape[1]}")
    return llr


# Bit-exact decoder

class DecoderState(collections.namedtuple("DecoderState", "posterior min1 min2 index signs")):
    """Posterior (255) and compressed messages of the 80 rows: scaled minima, index and 16 signs."""

    def __new__(cls, posterior, min1, min2, index, signs):
        return super().__new__(cls, np.array(posterior, dtype=np.int64), np.array(min1, dtype=np.int64),
                               np.array(min2, dtype=np.int64), np.array(index, dtype=np.int64),
                               np.array(signs, dtype=bool))


def decode_batch(llr, max_iter, et, k, trace=False):
    """Decode frames of 7-bit LLR codes (frames x 256, index 255 ignored).

    Returns (bits frames x 175, iterations, syndrome ok) as arrays. With trace, a fourth
    item lists per frame its state after the load and after each iteration it ran.
    """
    llr = _check_llr(llr).astype(np.int64)[:, :N]
    if llr.min() < -LLR_MAX or llr.max() > LLR_MAX:
        raise ValueError("LLR codes must lie in -63..63")
    if not 1 <= max_iter <= 16:
        raise ValueError("max_iter must lie in 1..16")
    if k < 0:
        raise ValueError("K must not be negative")
    frames = llr.shape[0]

    posterior = llr.copy()
    min1 = np.zeros((frames, ROWS), dtype=np.int64)
    min2 = np.zeros((frames, ROWS), dtype=np.int64)
    index = np.zeros((frames, ROWS), dtype=np.int64)
    signs = np.zeros((frames, ROWS, WEIGHT), dtype=bool)
    lanes = np.arange(WEIGHT)

    iterations = np.full(frames, max_iter, dtype=np.int64)
    active = np.ones(frames, dtype=bool)
    states = [[] for _ in range(frames)]
    if trace:
        for frame in range(frames):
            states[frame].append(DecoderState(posterior[frame], min1[frame], min2[frame], index[frame],
                                              signs[frame]))
    if et:
        done = syndrome_zero(posterior < 0)
        iterations[done] = 0
        active &= ~done

    for iteration in range(1, max_iter + 1):
        if not active.any():
            break
        rows = np.nonzero(active)[0]
        p = posterior[rows]
        m1 = min1[rows]
        m2 = min2[rows]
        ix = index[rows]
        sg = signs[rows]

        # Snapshots of the posterior after each row; row r reads the one after row r-1-K
        history = collections.deque([p.copy()], maxlen=k + 1)
        for r in range(ROWS):
            columns = ROW_COLUMNS[r]
            read = history[0][:, columns]

            magnitude_old = np.where(lanes[None, :] == ix[:, r:r + 1], m2[:, r:r + 1], m1[:, r:r + 1])
            r_old = np.where(sg[:, r], -magnitude_old, magnitude_old)

            q = read - r_old
            negative = q < 0
            a = np.minimum(np.abs(q), MAGNITUDE_MAX)
            first = np.argmin(a, axis=1)
            low = a[np.arange(len(rows)), first]
            masked = a.copy()
            masked[np.arange(len(rows)), first] = MAGNITUDE_MAX + 1
            second = masked.min(axis=1)
            parity = np.bitwise_xor.reduce(negative, axis=1)

            m1[:, r] = (3 * low) >> 2
            m2[:, r] = (3 * second) >> 2
            ix[:, r] = first
            sg[:, r] = negative ^ parity[:, None]

            magnitude_new = np.where(lanes[None, :] == first[:, None], m2[:, r:r + 1], m1[:, r:r + 1])
            r_new = np.where(sg[:, r], -magnitude_new, magnitude_new)
            p[:, columns] = np.clip(p[:, columns] + r_new - r_old, -POSTERIOR_MAX, POSTERIOR_MAX)
            history.append(p.copy())

        posterior[rows] = p
        min1[rows] = m1
        min2[rows] = m2
        index[rows] = ix
        signs[rows] = sg
        if trace:
            for position, frame in enumerate(rows):
                states[frame].append(DecoderState(p[position], m1[position], m2[position], ix[position],
                                                  sg[position]))

        if et:
            done = syndrome_zero(p < 0)
            iterations[rows[done]] = iteration
            active[rows[done]] = False

    hard = (posterior < 0).astype(np.uint8)
    if trace:
        return hard[:, :INFO_BITS], iterations, syndrome_zero(hard), states
    return hard[:, :INFO_BITS], iterations, syndrome_zero(hard)


def decode(llr256, max_iter, et, k):
    """Decode one frame: (bits175, iterations, syn_ok)."""
    bits, iterations, ok = decode_batch(np.asarray(llr256)[None, :], max_iter, et, k)
    return bits[0], int(iterations[0]), bool(ok[0])


# Floating-point decoder

def _boxplus_rows(q):
    """Sum-product check update of one row for all frames, excluding each edge."""
    t = np.tanh(np.clip(q, -40.0, 40.0) / 2.0)
    t = np.where(np.abs(t) < 1e-12, 1e-12, t)
    product = np.prod(t, axis=1, keepdims=True)
    ratio = np.clip(product / t, -1 + 1e-12, 1 - 1e-12)
    return 2.0 * np.arctanh(ratio)


def decode_float_batch(llr, max_iter, et=True, algorithm="minsum", scale=0.75):
    """Layered decoder in floating point with no staleness, over rows 0..79.

    `algorithm` is "minsum" (scaled by `scale`) or "bp" (sum-product).
    Returns (bits frames x 175, iterations, syndrome ok).
    """
    llr = _check_llr(llr).astype(np.float64)[:, :N]
    frames = llr.shape[0]
    posterior = llr.copy()
    messages = np.zeros((frames, ROWS, WEIGHT))
    iterations = np.full(frames, max_iter, dtype=np.int64)
    active = np.ones(frames, dtype=bool)
    if et:
        done = syndrome_zero(posterior < 0)
        iterations[done] = 0
        active &= ~done

    for iteration in range(1, max_iter + 1):
        if not active.any():
            break
        rows = np.nonzero(active)[0]
        p = posterior[rows]
        m = messages[rows]
        for r in range(ROWS):
            columns = ROW_COLUMNS[r]
            q = p[:, columns] - m[:, r]
            if algorithm == "bp":
                new = _boxplus_rows(q)
            else:
                a = np.abs(q)
                order = np.argsort(a, axis=1)
                low = np.take_along_axis(a, order[:, :1], axis=1)
                second = np.take_along_axis(a, order[:, 1:2], axis=1)
                magnitude = np.where(np.arange(WEIGHT)[None, :] == order[:, :1], second, low)
                sign = np.where(q < 0, -1.0, 1.0)
                new = scale * magnitude * sign * np.prod(sign, axis=1, keepdims=True)
            p[:, columns] = q + new
            m[:, r] = new
        posterior[rows] = p
        messages[rows] = m
        if et:
            done = syndrome_zero(p < 0)
            iterations[rows[done]] = iteration
            active[rows[done]] = False

    hard = (posterior < 0).astype(np.uint8)
    return hard[:, :INFO_BITS], iterations, syndrome_zero(hard)


def decode_float(llr, max_iter, et=True, algorithm="minsum", scale=0.75):
    bits, iterations, ok = decode_float_batch(np.asarray(llr, dtype=np.float64)[None, :], max_iter, et,
                                              algorithm, scale)
    return bits[0], int(iterations[0]), bool(ok[0])
