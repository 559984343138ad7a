"""Transmit-side reference model: generator encoder, whitening, symbols, packets and waveform."""

import functools

import galois
import numpy as np
from scipy import signal

import cvt_code

GF2 = galois.GF(2)

INFO_BITS = cvt_code.K
CODE_BITS = cvt_code.N
FRAME_BITS = 256

BPSK = 0
QPSK = 1
OQPSK = 2

BARKER = np.array([1, 1, 1, 1, 1, -1, -1, 1, 1, -1, 1, -1, 1])
IDLE_HEADER = BARKER * (-1) ** np.arange(13)
HEADER_SYMBOLS = 13

SAMPLES_PER_SYMBOL = 4
RRC_TAPS = 33
RRC_ROLLOFF = 0.35

TX_WORDS = 8
RX_WORDS = 12
PAD_MASK = 0xFFFF8000


# Code

@functools.lru_cache(maxsize=None)
def generator_matrix():
    """Systematic generator matrix (175 x 255) from the null space of the full H."""
    g = cvt_code.full_h().null_space().row_reduce()
    if not np.array_equal(np.array(g[:, :INFO_BITS]), np.eye(INFO_BITS, dtype=g.dtype)):
        raise RuntimeError("null space of H is not systematic on the information columns")
    return g


def encode_generator(info):
    """256 coded bits of 175 information bits: data, 80 parity bits, one zero bit."""
    info = np.asarray(info, dtype=np.uint8)
    if info.shape != (INFO_BITS,) or info.max(initial=0) > 1:
        raise ValueError("need 175 bits")
    codeword = GF2(info) @ generator_matrix()
    return np.concatenate([np.array(codeword, dtype=np.uint8), [0]]).astype(np.uint8)


def encode_generator_batch(info):
    info = np.asarray(info, dtype=np.uint8)
    codewords = np.array(GF2(info) @ generator_matrix(), dtype=np.uint8)
    return np.concatenate([codewords, np.zeros((len(info), 1), dtype=np.uint8)], axis=1)


# Whitening

@functools.lru_cache(maxsize=None)
def _whitening():
    w = np.ones(FRAME_BITS, dtype=np.uint8)
    for k in range(9, FRAME_BITS):
        w[k] = w[k - 4] ^ w[k - 9]
    return w


def whitening_sequence():
    return _whitening().copy()


def whiten(bits):
    """Whitened frame bits b = c XOR w (also undoes it)."""
    bits = np.asarray(bits, dtype=np.uint8)
    return bits ^ _whitening()[:bits.shape[-1]]


def dewhiten_llr(llr):
    """LLRs of the coded bits from LLRs of the whitened bits."""
    llr = np.asarray(llr)
    return np.where(_whitening()[:llr.shape[-1]] == 1, -llr, llr)


# Symbols

def payload_symbols(bits, mod):
    """Complex payload symbols of 256 whitened bits."""
    amplitude = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    if mod == BPSK:
        return amplitude + 0j
    if mod in (QPSK, OQPSK):
        return amplitude[0::2] + 1j * amplitude[1::2]
    raise ValueError(f"bad modulation {mod}")


def header_symbols(mod, idle=False):
    header = (IDLE_HEADER if idle else BARKER).astype(np.float64)
    if mod == BPSK:
        return header + 0j
    if mod in (QPSK, OQPSK):
        return header + 1j * header
    raise ValueError(f"bad modulation {mod}")


def frame_bits(payload):
    """Whitened frame bits of a 175-bit payload."""
    return whiten(encode_generator(payload))


def frame_symbols(payload=None, mod=QPSK, idle=False):
    """All symbols of a data frame (payload given) or an idle frame."""
    if idle:
        bits = whitening_sequence()
    else:
        bits = frame_bits(payload)
    return np.concatenate([header_symbols(mod, idle), payload_symbols(bits, mod)])


def frame_length_symbols(mod):
    return HEADER_SYMBOLS + (FRAME_BITS if mod == BPSK else FRAME_BITS // 2)


def slot_samples(mod, log2f):
    return frame_length_symbols(mod) * SAMPLES_PER_SYMBOL * (1 << log2f)


def barker_correlation(sequence, reference=BARKER):
    """Aperiodic cross-correlation at every lag."""
    return np.correlate(np.asarray(sequence), np.asarray(reference), mode="full")


# Packets

def tx_packet(launch, payload):
    """The eight words of a transmit packet."""
    words = [launch & 0xFFFFFFFF, (launch >> 32) & 0xFFFFFFFF]
    words += payload_words(payload)
    return words


def payload_words(payload):
    payload = np.asarray(payload, dtype=np.uint64)
    if payload.shape != (INFO_BITS,):
        raise ValueError("need 175 bits")
    words = [0] * 6
    for i, bit in enumerate(payload):
        words[i // 32] |= int(bit) << (i % 32)
    return words


def words_payload(words):
    """175 bits from six payload words; raises on nonzero padding."""
    if len(words) != 6:
        raise ValueError("need six payload words")
    if words[5] & PAD_MASK:
        raise ValueError("nonzero padding")
    return np.array([(words[i // 32] >> (i % 32)) & 1 for i in range(INFO_BITS)], dtype=np.uint8)


def parse_tx_packet(words):
    """(launch, payload) of a transmit packet, or None when it would be refused as malformed."""
    if len(words) != TX_WORDS or words[7] & PAD_MASK:
        return None
    return words[0] | (words[1] << 32), words_payload(list(words[2:8]))


def rx_packet(port, mod, iterations, syn_ok, tset, sequence, stamp, evm_error, evm_reference, payload,
              unconf=False, drift=False):
    """The twelve words of a decoded packet; stamp is in samples with 16 fraction bits."""
    status = (port & 3) | ((mod & 3) << 2) | ((iterations & 31) << 4) | (int(syn_ok) << 9)
    status |= (int(tset) << 10) | (int(unconf) << 11) | (int(drift) << 12) | ((sequence & 0xFFFF) << 16)
    words = [status, stamp & 0xFFFF, (stamp >> 16) & 0xFFFFFFFF, (stamp >> 48) & 0xFFFFFFFF,
             evm_error & 0xFFFFFFFF, evm_reference & 0xFFFFFFFF]
    return words + payload_words(payload)


def parse_rx_packet(words):
    if len(words) != RX_WORDS:
        raise ValueError(f"decoded packet of {len(words)} words")
    status = words[0]
    if words[1] >> 16:
        raise ValueError("nonzero upper half of the fraction word")
    return {
        "port": status & 3,
        "mod": (status >> 2) & 3,
        "iterations": (status >> 4) & 31,
        "syn_ok": bool((status >> 9) & 1),
        "tset": bool((status >> 10) & 1),
        "unconf": bool((status >> 11) & 1),
        "drift": bool((status >> 12) & 1),
        "reserved": (status >> 13) & 0x7,
        "sequence": (status >> 16) & 0xFFFF,
        "stamp": words[1] | (words[2] << 16) | (words[3] << 48),
        "evm_error": words[4],
        "evm_reference": words[5],
        "payload": words_payload(list(words[6:12])),
    }


# Transmit waveform

def rrc_taps(taps=RRC_TAPS, sps=SAMPLES_PER_SYMBOL, rolloff=RRC_ROLLOFF):
    """Root-raised-cosine taps normalized to unit energy."""
    t = (np.arange(taps) - (taps - 1) / 2) / sps
    h = np.zeros(taps)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            h[i] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(x) - 1 / (4 * rolloff)) < 1e-12:
            h[i] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                           + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            h[i] = (np.sin(np.pi * x * (1 - rolloff)) + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) / (
                np.pi * x * (1 - (4 * rolloff * x) ** 2))
    return h / np.sqrt(np.sum(h ** 2))


SHAPING_TAPS_HALF = [42, 272, 196, -195, -520, -302, 524, 1336, 1168, -451, -2763, -3857, -1731, 4229, 12426, 19568,
                     22400]
HALFBAND_SIDE = {1: 1215, 3: -224, 5: 33}
DAC_SHIFT = 16


def shaping_taps():
    """The modulator's 33 root-raised-cosine taps, peak 22,400 (symmetric about tap 16)."""
    return np.array(SHAPING_TAPS_HALF + SHAPING_TAPS_HALF[-2::-1], dtype=np.float64)


def design_halfband():
    """The 11-tap halfband of the modulator and front end, as interpolation taps with unity gain per phase."""
    taps = np.zeros(11)
    taps[5] = 2048
    for offset, value in HALFBAND_SIDE.items():
        taps[5 + offset] = taps[5 - offset] = value
    return taps / 2048


@functools.lru_cache(maxsize=None)
def ideal_halfband(taps=95):
    """Stand-in halfband interpolator, a long Kaiser-windowed half-band sinc with unity DC gain per phase."""
    h = signal.firwin(taps, 0.5, window=("kaiser", 8.0))
    return h / h.sum() * 2


def interpolate2(x, taps):
    """Zero-stuff by two and filter; output index 2n + (len-1)/2 carries input n."""
    up = np.zeros(2 * len(x), dtype=complex)
    up[0::2] = x
    return np.convolve(up, taps)


def tx_waveform(frame, mod, log2f, idle=False, filters="design"):
    """Floating-point transmit samples of one frame and the index of its reference point.

    frame is a 175-bit payload or 256 coded bits (whitened here), or None for an idle frame.
    The waveform starts with the first sample at which the first header symbol enters the
    shaping filter. With filters "design" it uses the modulator's taps and is in DAC codes
    (a lone symbol peaks at 1,400); with "ideal" it uses a unit-energy RRC and long halfbands.
    """
    if idle or frame is None:
        symbols = frame_symbols(mod=mod, idle=True)
    else:
        frame = np.asarray(frame, dtype=np.uint8)
        if frame.shape == (INFO_BITS,):
            bits = whiten(encode_generator(frame))
        elif frame.shape == (FRAME_BITS,):
            bits = whiten(frame)
        else:
            raise ValueError("need 175 payload bits or 256 coded bits")
        symbols = np.concatenate([header_symbols(mod), payload_symbols(bits, mod)])
    if filters == "design":
        return shape_symbols(symbols, mod, log2f, [design_halfband()] * log2f, shaping_taps() / DAC_SHIFT)
    return shape_symbols(symbols, mod, log2f)


def shape_symbols(symbols, mod, log2f, halfbands=None, shaping=None):
    """Pulse-shape and interpolate a symbol sequence; returns (samples, index of symbol 0's in-phase peak).

    The defaults are the ideal stand-ins: a unit-energy RRC and 95-tap halfbands.
    """
    sps = SAMPLES_PER_SYMBOL
    i_rail = np.zeros(len(symbols) * sps + 2)
    q_rail = np.zeros(len(symbols) * sps + 2)
    i_rail[0:len(symbols) * sps:sps] = symbols.real
    delay = 2 if mod == OQPSK else 0
    q_rail[delay:delay + len(symbols) * sps:sps] = symbols.imag
    rrc = rrc_taps() if shaping is None else np.asarray(shaping, dtype=np.float64)
    samples = np.convolve(i_rail + 1j * q_rail, rrc)
    reference = (len(rrc) - 1) / 2

    if halfbands is None:
        halfbands = [ideal_halfband()] * log2f
    if len(halfbands) != log2f:
        raise ValueError("one halfband per interpolation stage")
    for taps in halfbands:
        samples = interpolate2(samples, np.asarray(taps, dtype=np.float64))
        reference = 2 * reference + (len(taps) - 1) / 2
    return samples, int(reference)
