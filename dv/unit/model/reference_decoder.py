"""Frame-at-a-time layered decoder written row by row, to cross-check the batched model."""

import cvt_code


def sat(value, limit):
    return max(-limit, min(limit, value))


def syndrome_ok(posterior):
    for r in range(80):
        parity = 0
        for c in cvt_code.COLUMNS:
            parity ^= int(posterior[(c + r) % 255] < 0)
        if parity:
            return False
    return True


def decode(llr, max_iter, et, k, states=None):
    """With a list as states, appends the posterior and the messages after the load and each iteration."""
    posterior = [int(v) for v in llr[:255]]
    m1s = [0] * 80
    m2s = [0] * 80
    idx = [0] * 80
    sgn = [[0] * 16 for _ in range(80)]

    def r_value(row, j):
        magnitude = m2s[row] if j == idx[row] else m1s[row]
        return -magnitude if sgn[row][j] else magnitude

    def keep():
        if states is not None:
            states.append((list(posterior), list(m1s), list(m2s), list(idx), [list(row) for row in sgn]))

    keep()
    if et and syndrome_ok(posterior):
        return [int(v < 0) for v in posterior[:175]], 0, True

    iterations = max_iter
    for iteration in range(1, max_iter + 1):
        snapshots = [list(posterior)]
        for r in range(80):
            seen = snapshots[max(0, r - k)]
            cols = [(c + r) % 255 for c in cvt_code.COLUMNS]
            r_old = [r_value(r, j) for j in range(16)]
            q = [seen[cols[j]] - r_old[j] for j in range(16)]
            a = [min(abs(v), 63) for v in q]
            low = min(a)
            first = a.index(low)
            second = min(a[j] for j in range(16) if j != first)
            s = 0
            for v in q:
                s ^= int(v < 0)
            m1s[r] = (3 * low) >> 2
            m2s[r] = (3 * second) >> 2
            idx[r] = first
            sgn[r] = [s ^ int(v < 0) for v in q]
            for j in range(16):
                posterior[cols[j]] = sat(posterior[cols[j]] + r_value(r, j) - r_old[j], 255)
            snapshots.append(list(posterior))
        keep()
        if et and syndrome_ok(posterior):
            iterations = iteration
            break
    return [int(v < 0) for v in posterior[:175]], iterations, syndrome_ok(posterior)
