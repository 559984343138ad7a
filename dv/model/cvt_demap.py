"""Bit-exact demapper: noise estimator, per-frame LLR scale, de-whitening and EVM sums."""

import numpy as np

import cvt_model

A_NOM = {cvt_model.BPSK: 16170, cvt_model.QPSK: 11180, cvt_model.OQPSK: 11180}
AMP_RESET = 11180 << 8
VAR_RESET = 5590 ** 2
RAIL_MAX = 32767
LLR_MAX = 63


def clamp(value, low, high):
    return max(low, min(high, value))


def reciprocal_table():
    """T[j] = round(2^18 / (129 + 2j)), the reciprocal at the midpoint of each interval."""
    return [(2 ** 19 + (129 + 2 * j)) // (2 * (129 + 2 * j)) for j in range(64)]


RECIPROCAL = reciprocal_table()


def _rail(value):
    value = int(value)
    if not -32768 <= value <= 32767:
        raise ValueError(f"rail value {value} is not 16-bit signed")
    return value


def _rails(i_values, q_values, mod):
    """Rail values of a frame's payload in LLR order."""
    i_values = [_rail(v) for v in i_values]
    if mod == cvt_model.BPSK:
        return i_values
    q_values = [_rail(v) for v in q_values]
    rails = []
    for i_value, q_value in zip(i_values, q_values, strict=True):
        rails += [i_value, q_value]
    return rails


class Demapper:
    """One port's demapper state, carried from frame to frame."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.amp_reg = AMP_RESET
        self.var_reg = VAR_RESET

    def update(self, y):
        m = min(abs(y), RAIL_MAX)
        e = m - (self.amp_reg >> 8)
        d = clamp(e >> 4, -2048, 2047)
        amp_next = self.amp_reg + (((m << 8) - self.amp_reg) >> 8)
        var_next = self.var_reg + ((((d * d) << 8) - self.var_reg) >> 8)
        self.amp_reg, self.var_reg = amp_next, var_next

    def scale(self):
        """(S, k) taken at the data header from the estimator state."""
        v = max(self.var_reg, 1)
        p = v.bit_length() - 1
        j = ((v << 6) >> p) & 63
        a16 = self.amp_reg >> 8
        product = RECIPROCAL[j] * a16
        q = max(product.bit_length() - 1, 10)
        mantissa = product >> (q - 10)
        shift = clamp(19 + p - q, 0, 31)
        return mantissa, shift

    @staticmethod
    def code(y, mantissa, shift):
        x = y * mantissa
        r = x if shift == 0 else (x + (1 << (shift - 1))) >> shift
        return clamp(r, -LLR_MAX, LLR_MAX)

    def frame(self, i_values, q_values, mod):
        """LLRs (256 codes, de-whitened) of one data frame's payload rail values.

        BPSK takes 256 I values (Q ignored, may be None), QPSK and OQPSK 128 of each.
        """
        rails = _rails(i_values, q_values, mod)
        if len(rails) != cvt_model.FRAME_BITS:
            raise ValueError(f"a frame has 256 rail values, got {len(rails)}")
        mantissa, shift = self.scale()
        codes = []
        for y in rails:
            codes.append(self.code(y, mantissa, shift))
            self.update(y)
        whitening = cvt_model.whitening_sequence()
        return np.array([-c if w else c for c, w in zip(codes, whitening)], dtype=np.int64)

    def abort(self, i_values, q_values, mod):
        """Rail values of an aborted frame still update the estimator."""
        for y in _rails(i_values, q_values, mod):
            self.update(y)


def demap(i_values, q_values, mod, state=None):
    """LLR codes of one frame; state is a Demapper carried across frames (a fresh one if None)."""
    if state is None:
        state = Demapper()
    return state.frame(i_values, q_values, mod), state


def evm_sums(i_values, q_values, mod):
    """(frame_evm_err, frame_evm_ref) over every symbol of the frame, header included."""
    nominal = A_NOM[mod]
    error = 0
    reference = 0
    for n, i_value in enumerate(i_values):
        rails = [(_rail(i_value), True)]
        q_value = _rail(q_values[n]) if q_values is not None else 0
        rails.append((q_value, mod != cvt_model.BPSK))
        for y, ideal_nonzero in rails:
            m = min(abs(y), RAIL_MAX)
            if ideal_nonzero:
                d = clamp((m - nominal) >> 4, -2048, 2047)
                reference += (nominal >> 4) ** 2
            else:
                d = m >> 4
            error += d * d
    if error >= 2 ** 32 or reference >= 2 ** 32:
        raise OverflowError("EVM sum exceeds 32 bits")
    return error, reference
