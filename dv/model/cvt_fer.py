"""Frame error rate with ideal synchronization, for the bit-exact and the floating-point decoders."""

import numpy as np

import cvt_decoder
import cvt_demap
import cvt_model

CODE_RATE = cvt_model.INFO_BITS / cvt_model.FRAME_BITS
LLR_STEP = 0.5


def parse_range(text):
    """Eb/N0 points from "a", "a,b,c" or "start:step:stop" (stop included)."""
    if ":" in text:
        start, step, stop = (float(v) for v in text.split(":"))
        count = int(round((stop - start) / step)) + 1
        return [round(start + i * step, 6) for i in range(count)]
    return [float(v) for v in text.split(",")]


def noise_sigma(ebn0_db):
    """Noise standard deviation per rail for unit-amplitude rails.

    Eb is the energy per information bit, so each coded bit (one rail of one symbol)
    carries Eb * 175 / 256 and the header is not counted.
    """
    ec_n0 = 10 ** (ebn0_db / 10) * CODE_RATE
    return np.sqrt(1 / (2 * ec_n0))


def channel_llr(payloads, ebn0_db, rng, mod=cvt_model.QPSK):
    """Exact LLRs of the coded bits after an AWGN channel with ideal synchronization."""
    coded = cvt_model.encode_generator_batch(payloads)
    bits = cvt_model.whiten(coded)
    sigma = noise_sigma(ebn0_db)
    symbols = np.array([cvt_model.payload_symbols(b, mod) for b in bits])
    noise = sigma * (rng.standard_normal(symbols.shape) + (1j * rng.standard_normal(symbols.shape)
                                                            if mod != cvt_model.BPSK else 0))
    received = symbols + noise
    if mod == cvt_model.BPSK:
        rails = received.real
    else:
        rails = np.empty((len(payloads), cvt_model.FRAME_BITS))
        rails[:, 0::2] = received.real
        rails[:, 1::2] = received.imag
    return cvt_model.dewhiten_llr(2 * rails / sigma ** 2)


def demapped_llr(payloads, ebn0_db, rng, mod=cvt_model.QPSK, state=None, amplitude=None):
    """LLR codes through the bit-exact demapper, rails at the nominal amplitude, ideal synchronization.

    The demapper state carries over from frame to frame, as in a port that receives the frames back to back.
    """
    if state is None:
        state = cvt_demap.Demapper()
    if amplitude is None:
        amplitude = cvt_demap.A_NOM[mod]
    sigma = noise_sigma(ebn0_db)
    codes = []
    for payload in payloads:
        symbols = cvt_model.payload_symbols(cvt_model.frame_bits(payload), mod)
        noisy = symbols + sigma * (rng.standard_normal(len(symbols)) + 1j * rng.standard_normal(len(symbols)))
        i_values = np.clip(np.round(noisy.real * amplitude), -32768, 32767).astype(np.int64)
        q_values = np.clip(np.round(noisy.imag * amplitude), -32768, 32767).astype(np.int64)
        llr, state = cvt_demap.demap(i_values, None if mod == cvt_model.BPSK else q_values, mod, state)
        codes.append(llr)
    return np.array(codes), state


def quantize_llr(llr, step=LLR_STEP):
    """7-bit codes of real LLRs, round half away from zero, saturated to -63..63."""
    scaled = np.asarray(llr) / step
    return np.clip(np.sign(scaled) * np.floor(np.abs(scaled) + 0.5), -63, 63).astype(np.int64)


def fer_point(ebn0_db, frames, max_iter, k, rng, batch=500, decoders=("fixed", "minsum", "bp"),
              quantizer=quantize_llr, source="exact", mod=cvt_model.QPSK):
    """Frame errors per decoder at one Eb/N0; a frame is in error when any payload bit differs.

    With source "exact" the fixed-point decoder gets the exact LLRs quantized in steps of 0.5 and the
    floating-point decoders the exact LLRs. With source "demap" every decoder gets the demapper's codes.
    Each coded bit rides on one rail, so BPSK and QPSK give the same exact LLRs in distribution.
    """
    demapper = None
    errors = {name: 0 for name in decoders}
    iterations = {name: 0 for name in decoders}
    done = 0
    while done < frames:
        count = min(batch, frames - done)
        payloads = rng.integers(0, 2, (count, cvt_model.INFO_BITS), dtype=np.uint8)
        if source == "demap":
            codes, demapper = demapped_llr(payloads, ebn0_db, rng, mod, state=demapper)
            llr = codes / 2.0
        else:
            llr = channel_llr(payloads, ebn0_db, rng, mod)
            codes = quantizer(llr)
        for name in decoders:
            if name == "fixed":
                bits, its, _ = cvt_decoder.decode_batch(codes, max_iter, True, k)
            else:
                bits, its, _ = cvt_decoder.decode_float_batch(llr, max_iter, True, name)
            errors[name] += int((bits != payloads).any(axis=1).sum())
            iterations[name] += int(its.sum())
        done += count
    return {name: {"errors": errors[name], "frames": frames, "fer": errors[name] / frames,
                   "mean_iterations": iterations[name] / frames} for name in decoders}


def fer_bound(errors, frames, z=1.96):
    """Wilson interval of a frame error rate."""
    if frames == 0:
        return 0.0, 1.0
    p = errors / frames
    denominator = 1 + z * z / frames
    centre = (p + z * z / (2 * frames)) / denominator
    half = z * np.sqrt(p * (1 - p) / frames + z * z / (4 * frames * frames)) / denominator
    return max(0.0, centre - half), min(1.0, centre + half)


def crossing(points, target=1e-2):
    """Eb/N0 from which the FER stays below target, interpolated in log FER between the last point at
    or above target and the next one. None when the last point is still at or above target, or when
    the first point is already below it."""
    above = [i for i, (_, fer) in enumerate(points) if fer >= target]
    if not above or above[-1] == len(points) - 1:
        return None
    (x0, f0), (x1, f1) = points[above[-1]], points[above[-1] + 1]
    if f1 <= 0:
        return x1
    return x0 + (np.log(target) - np.log(f0)) / (np.log(f1) - np.log(f0)) * (x1 - x0)
